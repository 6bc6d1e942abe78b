Futures book
~~~~~~~~~~~~

``lpt_fut_book`` keeps the top of book of up to ``NumContracts`` futures
contracts. It takes the trigger records of the futures decoder (port 2), maps
each record's instrument ID to a contract through an 8-entry contract table,
and writes the record's side of that contract's book. The book changes a fixed
11 cycles after the record, which is the same offset from the trigger as the
index accumulators, so the decision unit sees both in cycle *t* + 18.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``trig_i``
     - in
     - ``trig_t``
     - trigger record of the futures decoder
   * - ``clear_i``
     - in
     - 8 bits
     - bit *c* empties both sides of contract *c*, aligned with ``trig_i``
   * - ``book_o[c]``
     - out
     - ``book_t``
     - bid and ask price and size of contract *c*, from a register
   * - ``book_upd_o[c]``
     - out
     - 1
     - pulses in the cycle in which a record has changed ``book_o[c]``
   * - ``fut_trig_o``
     - out
     - ``trig_frame_t``
     - frame ID and time stamp of the record, valid with ``book_upd_o``
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x8

Records
^^^^^^^

A record is taken when ``trig_i.valid`` is set and ``trig_i.kind`` is
``KindFutures``. Other records are ignored. The record's ``inst_id`` is
compared with every contract table entry whose valid bit is set, using the
table contents of the record's cycle *r*. The lowest-numbered matching contract
*c* below ``NumContracts`` is taken. A record that matches no entry is a miss.
Contract table entries at or above ``NumContracts`` do not exist.

The side byte selects the half of the book.

.. list-table::
   :header-rows: 1

   * - ``side``
     - Half
   * - 0 (buy)
     - bid (``bid_px``, ``bid_sz``)
   * - 1 (sell)
     - ask (``ask_px``, ``ask_sz``)
   * - 2 to 255
     - none, the record is dropped and counted as a bad side

A matched record with a valid side writes its half of ``book_o[c]``. A record
with a nonzero size writes its price and size. A record with size zero empties
the half, which sets both its price and its size to zero. The other half keeps
its value.

Timing
^^^^^^

A record in cycle *r* (the decoder output, *t* + 7) changes ``book_o[c]`` at
the edge that ends cycle *r* + 10, so the new book is on ``book_o`` from cycle
*r* + 11 (*t* + 18). For a live record, ``book_upd_o[c]`` is high for one
cycle in cycle *r* + 11 and ``fut_trig_o`` carries ``valid`` set, the record's
``frame_id`` and its ``stamp``. ``fut_trig_o.valid`` is high exactly when one
bit of ``book_upd_o`` is high. A record that is ignored, missed, dropped or
overridden by a clear gives no pulse, nor does a fill record (below), and
``fut_trig_o`` is then all zero. At most one record arrives
per cycle, so at most one bit of ``book_upd_o`` is set in a cycle.

Records of consecutive cycles are applied in order, one per cycle, and each
sees the book left by the one before. A table write acknowledged in cycle *w*
applies to records of cycles *w* + 1 and later.

Fill records
^^^^^^^^^^^^

Each side of each contract keeps the sequence number (``seq``, 64 bits) and
the load count (``load_count``, 8 bits) of the record that last wrote it, and
a known bit. A live record (``fill`` clear) writes its side as above, stores
its number and load count and sets the known bit.

A fill record (``fill`` set) is matched, checked and timed like a live record,
but it writes its side only when it is newer than the side. It is newer when
any of these holds:

* the side's known bit is clear,
* its load count differs from the stored one,
* its ``seq`` lies after the stored number, in the order of the feed
  decoder's sequence numbers.

A newer fill record writes the side and stores its number and load count
exactly as a live record does, and ``book_o[c]`` changes at the same edge.
It is counted in ``UPDATES`` and ``FILLS_APPLIED``. A fill record that is not
newer is refused. It changes no field of the book and nothing that the side
keeps, and it is counted in ``FILLS_REFUSED``.

A fill record is never a trigger. It gives no ``book_upd_o`` pulse, and
``fut_trig_o`` stays all zero in its cycle *r* + 11, whether it is applied or
refused, so the decision unit neither evaluates the contract nor takes a
filter observation on it. A later live record of the contract evaluates it
on the book that the fill left.

A load count that differs counts as newer in either direction, because the
decoder moves the count on every sequence load of the channel and a number
stored before the load cannot be compared with one after it. Every side of
every contract takes records from the one futures channel that publishes its
instrument, which the feed decoder's programming rules require.

The comparison of the record with the side uses the side as it stands after
every earlier record and clear, also when the record of the cycle before
wrote the same side.

Clears
^^^^^^

Bit *c* of ``clear_i`` in cycle *r* empties both halves of contract *c* (all
four fields zero) at the edge that ends cycle *r* + 10, the same edge as a
record of cycle *r*. The ``CLEAR`` register of a contract does the same at the
edge that ends its acknowledge cycle. A clear does not pulse ``book_upd_o``. A clear also clears the known bit of
both sides, so the next fill record of either side is applied whatever its
number.

When a clear (from ``clear_i`` or from the register) and a record for the same
contract reach the book at the same edge, the clear wins. The record is then
dropped, counted in ``CLEAR_DROPS``, and gives no ``book_upd_o`` pulse. A
fill record dropped this way is counted in neither ``FILLS_APPLIED`` nor
``FILLS_REFUSED``.

Book states
^^^^^^^^^^^

A half is empty when its size is zero. The book of a contract is two-sided when
``bid_sz`` and ``ask_sz`` are both nonzero, and crossed when it is two-sided
and ``bid_px`` >= ``ask_px`` (prices compared as signed). The book unit keeps
every record as it comes and does not check these states. The decision unit
blocks trading on a one-sided or crossed book.

Reset
^^^^^

Reset clears the contract table (all entries invalid, IDs zero), empties every
book, clears the known bit, number and load count of every side and clears
the counters. A record in flight during reset is lost.

Registers
^^^^^^^^^

Contract *c* uses the block at 0x100 + 0x20 x *c*. Reading ``BID_PX`` returns
the bid price and copies the other three fields of the same book into a shadow,
which ``BID_SZ``, ``ASK_PX`` and ``ASK_SZ`` return, so four reads starting with
``BID_PX`` give one coherent book. An access to a contract block at or above
``NumContracts``, or to any offset not listed, answers with ``err``. Writes to
read-only registers are acknowledged and ignored, and the write strobes are
ignored. Counters are 32 bits and wrap, and each counts its events one cycle
after they happen.

.. csv-table:: Futures book registers
   :file: ../regs/book.csv
   :header-rows: 1

Errors
^^^^^^

A record with an unknown instrument ID or an invalid side byte changes no book
and is counted. Two valid table entries with the same ID are allowed, and the
lower one wins. Writing a new ID to a table entry keeps the contract's book,
so the host clears it through ``CLEAR`` when the contract is reassigned.
