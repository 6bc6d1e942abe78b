Index estimator
~~~~~~~~~~~~~~~

``lpt_index_est`` keeps the value of every index as an exact sum of weight
times price. It has two lanes, one for each cash feed. Lane 0 takes
``slot_i[0]`` (port 0) and lane 1 takes ``slot_i[1]`` (port 1), and a
constituent belongs to the lane of its primary venue. Each lane has its own
slot records, prices and weights. The two lanes share the accumulators.

Every index *k* below ``NumIndices`` has two accumulators, one for weight bank
A and one for weight bank B. Both are updated by every price change, so each
always equals the full sum for its bank, and a swap at rebalance only changes
which one is active.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``slot_i[l]``
     - in
     - ``slot_t``
     - lookup result of lane *l*
   * - ``index_o[k]``
     - out
     - ``acc_cs_t``
     - active accumulator of index *k* in carry-save form, from a register
   * - ``index_upd_o[k]``
     - out
     - 1
     - a feed update has reached index *k* in this cycle
   * - ``lane_trig_o[l]``
     - out
     - ``trig_frame_t``
     - frame ID and time stamp of the feed update of lane *l* in this cycle
   * - ``init_done_o``
     - out
     - 1
     - every table has been cleared after reset
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x7

Tables
^^^^^^

.. list-table:: Tables of one lane
   :header-rows: 1

   * - Table
     - Rows
     - Row contents
   * - slot record
     - 4,096, by slot
     - constituent flag, price row, memberships 0 to 3
   * - price
     - ``NumIndices`` x ``NumConstituents``, by price row
     - 32-bit signed price in ticks, 16-bit reload tag, 64-bit sequence
       number, 8-bit load count, fresh flag
   * - weight of index *k*
     - ``NumConstituents``, by member row
     - bank A and bank B weight, signed Q16.16

A membership holds a valid bit, an index and a member row. The weight of
membership *j* in bank *b* is the bank *b* weight in row ``row`` of the weight
table of index ``index``. The member rows of one index are numbered separately
in each lane.

A record is a constituent when its flag is set. The value of accumulator
(*k*, *b*) is defined as the sum, over both lanes and over every constituent
record with a valid membership in index *k*, of that membership's bank *b*
weight times the price in the record's price row. The sum is taken in 80-bit
two's complement and wraps. The weights have 16 fractional bits, so the
accumulator has 16 fractional bits.

Pipeline
^^^^^^^^

Each lane is an 8-stage pipeline that takes one operation per cycle. An
operation is a feed update or a host operation. The entry cycle *e* of an
operation is the cycle in which it is in stage 0. Every operation takes the
stages below at the same offsets, and the operations of one lane act on the
tables in the order of their entry cycles.

.. list-table:: Stages from the entry cycle *e*
   :header-rows: 1

   * - Cycle
     - Action
   * - *e*
     - slot record read, or written by a record write
   * - *e* + 2
     - price row and weight rows read
   * - *e* + 3
     - fill and reload decided, price row and fresh flag written, epoch
       incremented and fresh flags cleared, weight merged, read-back values
       taken
   * - *e* + 4, *e* + 5
     - products formed in two stages
   * - *e* + 6
     - products added into the accumulators
   * - *e* + 7
     - accumulators hold the update
   * - *e* + 8
     - ``index_o``, ``index_upd_o`` and ``lane_trig_o`` show the update

An operation in cycle *e* + 3 sees the price row and weights as left by every
earlier operation of its lane, whatever their distance. Forwarding inside the
lane gives the newest value when two operations on one row follow each other.
The value seen is the row as the earlier operation left it, with every field
as written, or as it stood when the earlier operation wrote nothing (a refused
fill, a skipped reload, an operation on a record that is not a constituent).

Feed updates
^^^^^^^^^^^^

A feed update enters lane *l* in cycle *s* when ``slot_i[l].valid`` and
``slot_i[l].hit`` are both set. Feed updates never wait, so *e* = *s*, and a
trigger in cycle *t* enters in *t* + 10 and is seen by the decision unit in
*t* + 18. A result without ``hit`` is ignored.

If the record is not a constituent, the update changes nothing and raises no
output. Otherwise, with *p_old* the price of its price row:

- the price row takes the new price ``slot_i.price``, the sequence number
  ``slot_i.seq`` and the load count ``slot_i.load_count``, its tag takes the
  lane's current epoch and its fresh flag is set;
- for every valid membership *j* in index *k*, and for each bank *b*, the
  product (``slot_i.price`` - *p_old*) x weight(*j*, *b*) is added to
  accumulator (*k*, *b*). The price change is a 33-bit signed value, the
  product is sign-extended to 80 bits, and the addition wraps at 80 bits.

The update touches index *k* when its record is a constituent with a valid
membership in *k*, whether or not the price changed. In cycle *s* + 8,
``index_upd_o[k]`` is set for every index touched by a live feed update
(``slot_i.fill`` clear) of either lane, and ``lane_trig_o[l]`` is valid with
the record's ``frame_id`` and ``stamp`` when the live update of lane *l*
touched any index. Otherwise every field
of ``lane_trig_o[l]`` is zero. A constituent record
with no valid membership writes its price row and raises no output. Both lanes
can touch the same index in one cycle, and both products are added in that
cycle.

Fill records
^^^^^^^^^^^^

A feed update with ``slot_i.fill`` set is a fill record. The feed decoder
sends it for a message that fills a gap of its channel, so it can be older
than the price already in the row. A fill record of a constituent is
applied when it is newer than its price row, which is the case when

- the row's load count differs from ``slot_i.load_count``, or
- ``slot_i.seq`` lies after the row's sequence number, in the order of the
  feed decoder's sequence numbers.

An applied fill writes the row and changes the accumulators exactly as a live
record does, in the same cycles, and sets the row's fresh flag, so a later
reload of the row is skipped. A fill that is not newer is refused. It writes
nothing, so the price, number, load count, tag and fresh flag of the row
are kept, and it adds nothing to any accumulator. The check is made in cycle
*e* + 3 against the row as the earlier operations of the lane left it.

A fill record is never a trigger. It raises no ``index_upd_o`` bit and no
``lane_trig_o``, whether it is applied or refused, while a live record of the
other lane in the same cycle raises its outputs as usual. A fill record of a
record that is not a constituent changes nothing and is counted neither as
applied nor as refused.

The load count goes up by one on every sequence load of the channel, so a
number stored before the last load is taken as older whatever its value. The
count is 8 bits wide and wraps. A row that was not written while its channel
was loaded a multiple of 256 times has the load count of the current load
again, and a fill of that row is then decided by the number alone. Every
instrument of a lane's rows must be published on one channel, because numbers
of different channels are not comparable.

Accumulator output
^^^^^^^^^^^^^^^^^^

``index_o[k]`` in cycle *n* holds the active accumulator of index *k* after
every operation with entry cycle *n* - 8 or earlier, as a carry-save pair. Its
value is ``sum + carry`` modulo 2^80, and the split between the two words is
not specified. ``index_o[k]`` is zero for *k* at or above ``NumIndices``.

Bank A is active for every index after reset. ``ACTIVE`` bit *k* is set while
bank B is active for index *k*.

Host operations
^^^^^^^^^^^^^^^

The host changes the tables through operations that enter a lane in a cycle
without a feed update, so feed updates never wait. The host first writes the
staging registers and then the command register of the operation. The register
bus is held until the operation enters its lane.

For a command first presented on ``reg_req_i`` in cycle *q*, the operation is
offered to its lane from cycle *q* + 1. It enters in the first cycle *e* at or
after *q* + 1 in which ``slot_i`` of that lane carries no feed update (``valid``
and ``hit`` both set) and, for a weight write, the write buffer condition below
holds. The command is acknowledged in cycle *e* + 1, except a slot read, which
is acknowledged in *e* + 5 when its results are in place. The command register
fields and the staging registers are read in cycle *q*.

.. list-table:: Lane operations
   :header-rows: 1

   * - Command
     - Staging
     - Action
   * - ``CMD_PRICE``
     - ``STG_SLOT``, ``STG_VALUE``, ``STG_SEQ_LO``, ``STG_SEQ_HI``,
       ``STG_LOAD_COUNT``
     - price write of the slot's price row, like a feed update
   * - ``CMD_PRICE`` with ``reload``
     - ``STG_SLOT``, ``STG_VALUE``, ``STG_SEQ_LO``, ``STG_SEQ_HI``,
       ``STG_LOAD_COUNT``
     - price write skipped if the feed has written the row since the lane's
       last epoch increment
   * - ``CMD_WEIGHT``
     - ``STG_SLOT``, ``STG_VALUE``
     - weight write of bank ``bank`` for the slot's membership in ``index``
   * - ``CMD_RECORD``
     - ``STG_SLOT``, ``STG_RECORD``, ``STG_MEMBER0`` to ``STG_MEMBER3``
     - slot record write
   * - ``CMD_READ``
     - ``STG_SLOT``
     - slot read into the ``RD_*`` registers
   * - ``CMD_EPOCH``
     - none
     - increments the lane's reload epoch

Price write
  The operation acts like a feed update of the slot with price ``STG_VALUE``
  and changes the accumulators in the same way, but raises no
  ``index_upd_o`` or ``lane_trig_o``. A record that is not a constituent
  changes nothing. The row takes the sequence number ``STG_SEQ_HI`` and
  ``STG_SEQ_LO`` and the load count ``STG_LOAD_COUNT``, against which later
  fill records are checked. The row's tag is set to the epoch minus one
  (modulo 2^16) and its fresh flag is cleared, so the row counts as not
  written by the feed in this epoch.

Reload price write
  The row's fresh flag is read in cycle *e* + 3. If the record is a
  constituent and the flag is set, the feed has written the row since the
  lane's last epoch increment, and the operation changes nothing and
  increments ``SKIPS<l>``. Otherwise it writes the price, sequence number
  and load count and updates the accumulators like a price write, and leaves
  the tag and the flag unchanged.

Weight write
  The operation finds the record's valid membership *j* in index
  ``CMD_WEIGHT.index``. If the record is not a constituent or has no such
  membership, nothing changes and ``STATUS.weight_miss<l>`` is set, so that
  it reads as set from cycle *e* + 4.
  Otherwise the weight of bank ``bank`` in the membership's row becomes
  ``STG_VALUE``, the other bank's weight is kept, and
  (``STG_VALUE`` - *w_old*) x *p* is added to accumulator (``index``,
  ``bank``), where *w_old* is the old weight (33-bit signed difference) and
  *p* is the price of the record's price row in cycle *e* + 3.

Record write
  The record of ``STG_SLOT`` is replaced in cycle *e*. Operations of the lane
  that enter in *e* + 1 or later read the new record. The accumulators do not
  change.

Slot read
  ``RD_RECORD`` and ``RD_MEMBER<j>`` take the record read in cycle *e*.
  ``RD_PRICE``, ``RD_TAG``, ``RD_SEQ_LO``, ``RD_SEQ_HI`` and ``RD_LOAD_COUNT``
  take the price row, and ``RD_WEIGHT_A<j>`` and
  ``RD_WEIGHT_B<j>`` the weights of each valid membership, as seen in cycle
  *e* + 3. The weights of a membership without its valid bit read 0. The
  price row is read whether or not the record is a constituent.

Epoch increment
  The lane's 16-bit epoch increments (and wraps) at the end of cycle *e* + 3,
  and every fresh flag of the lane is cleared at the same edge. Operations
  that enter in *e* + 1 or later see the new epoch and the cleared flags.

Two commands work on the whole estimator. Each waits until no earlier host
operation of either lane is between stages 1 and 6, which is the first cycle
*a* at or after *q* + 1 in which every earlier host operation has been added
into the accumulators.

.. list-table:: Estimator operations
   :header-rows: 1

   * - Command
     - Action
   * - ``CMD_SWAP``
     - flips the active bank of every index *k* below ``NumIndices`` whose
       ``mask`` bit is set
   * - ``CMD_ACC``
     - reads both accumulators of ``index`` into ``ACC_A_*`` and ``ACC_B_*``

A swap changes ``ACTIVE`` at the end of cycle *a* and is acknowledged in
*a* + 1. ``index_o`` shows the new bank from cycle *a* + 2 on, the swap cycle.
An update that reaches ``index_o`` in the swap cycle is in both accumulators,
so ``index_o`` in that cycle is the new bank including that update. A swap
never delays a feed update.

An accumulator read takes both accumulators of the index as they are in cycle
*a*, which is the value ``index_o`` would show in cycle *a* + 1 for either
bank. It is acknowledged in *a* + 4 with the values resolved to 80 bits in the
``ACC_*`` registers.

Write buffer
^^^^^^^^^^^^

The weight tables have one port. A weight write merges the new weight in cycle
*e* + 3 and places the row in its lane's one-entry write buffer. The buffer is
written into the table in the first cycle in which the lane reads no row of
that index's table (in stage 2), and every read of the row meanwhile takes the
buffer's value. An operation in stage 2 reads the weight table of index *k*
when its record has a valid membership in *k*. Feed updates, price writes,
reload writes, weight writes and slot reads read the weight tables, whether or
not the record is a constituent.

A weight write can enter lane *l* in cycle *e* only when the lane's write
buffer is empty in *e* and no other weight write of the lane is in stages 1 to
3. Other operations do not wait for the buffer. Record writes go to the slot
record table in their own entry cycle, which has no feed update, and price rows
are written through the second port of the price table, so neither needs a
buffer.

Command bounds
^^^^^^^^^^^^^^

The feed decoder keeps the price fields of consecutive messages at least 11
bytes apart, so no four consecutive payload beats each end a price. It sends a
record two cycles after the valid beat that follows its price beat, and the
lookup adds a fixed latency, so a lane receives at most three feed updates in
any four consecutive cycles. Every fourth cycle at the latest is free for a host operation, or for
the write buffer to drain. The register interface presents a request at least
three cycles after the acknowledge of the one before. Under any feed traffic
with these properties, a command first presented in cycle *q* is acknowledged
no later than the cycle below.

.. list-table::
   :header-rows: 1

   * - Command
     - Acknowledged by
   * - ``CMD_PRICE``, ``CMD_RECORD``, ``CMD_EPOCH``
     - *q* + 5
   * - ``CMD_WEIGHT``
     - *q* + 7
   * - ``CMD_READ``
     - *q* + 9
   * - ``CMD_SWAP``
     - *q* + 4
   * - ``CMD_ACC``
     - *q* + 7

A weight write waits longest when the weight write before it entered four
cycles ahead of *q* and its buffer drains in the last free cycle of the next
four, or when the command before it took the only free cycle in which the
buffer could have drained. Feed updates in every cycle, which the decoder
cannot produce, hold every lane operation.

Safe order of table changes
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The accumulators stay exact only if record writes never add or remove a
nonzero weight. The host follows these rules:

- To add a constituent or a membership, write the record first, with the new
  membership's weights zero in both banks, then write its weights.
- To remove a membership, write its weights to zero in both banks first, then
  write the record without it.
- Change a record's price row or constituent flag only while every one of its
  memberships has zero weight in both banks.
- In one lane, no two constituent records with a nonzero weight share a price
  row, and no two memberships of one index share a member row.

Weights are zero after reset and after a removal that follows these rules, so
a row is ready for the next constituent that takes it. A rebalance writes the
new weights into the inactive bank and then swaps.

Reload epoch
^^^^^^^^^^^^

After a sequence gap the host reloads prices without overwriting newer feed
prices. It increments the epoch of the lane with ``CMD_EPOCH`` and then sends a
reload price write for every row. Every feed update after the increment sets
the fresh flag of its row, so a reload of that row is skipped. The decision is
taken in cycle *e* + 3 of the reload, so a feed update that enters in the same
or any earlier cycle than the reload is always seen.

The fresh flags are registers beside the price table, one per price row, and
an increment clears all of a lane's flags in one cycle. A set flag therefore
means exactly that the feed has written the row since the lane's last
increment, whatever the number of increments, and a reload of a row that the
feed has not written since is never skipped. The 16-bit epoch and the row tags
wrap at 65,536 and only serve to read back (``EPOCH<l>``, ``RD_TAG``). They take
no part in the decision.

Reset and initialization
^^^^^^^^^^^^^^^^^^^^^^^^

Reset sets both accumulators of every index to zero, makes bank A active, sets
both epochs to 0 and clears the fresh flags, counters, flags and staging
registers. After
reset the unit writes every slot record to zero, every price row to price 0,
tag 0xFFFF, sequence number 0 and load count 0, and every weight row to zero, in max(4,096, ``NumIndices`` x
``NumConstituents``) cycles, and then sets ``init_done_o`` and
``STATUS.init_done``. Prices and weights are then zero, so the accumulators
are exact. While the tables are being cleared, ``slot_i`` is ignored and
commands wait. The other registers answer at once.

Errors
^^^^^^

A command with an invalid field is acknowledged with ``err`` one cycle after
its request and does nothing:

- ``CMD_RECORD`` with ``STG_RECORD.price_row`` at or above ``NumIndices`` x
  ``NumConstituents``, a valid membership with an index at or above
  ``NumIndices`` or a row at or above ``NumConstituents``, or two valid
  memberships with the same index;
- ``CMD_WEIGHT`` or ``CMD_ACC`` with an index at or above ``NumIndices``.

A weight write that finds no membership sets ``STATUS.weight_miss<l>``. A host
that breaks the safe order corrupts the accumulators, and nothing detects it.

Registers
^^^^^^^^^

Plain registers answer one cycle after their request, and a write takes effect
at the edge that ends its acknowledge cycle. Byte strobes apply to RW fields.
A W1P or W1C bit acts only when the strobe of its byte is set. A write to a
read-only register is acknowledged and ignored, and a read of a command
register returns 0. An access to an offset that is not in the table is
acknowledged with ``err``. Counters are 32 bits wide and wrap. ``HOST_OPS``
counts every command that is acknowledged without ``err``, and a read in the
cycle after its acknowledge includes it. ``SKIPS<l>``, ``FILLS_APPLIED<l>``
and ``FILLS_REFUSED<l>`` include their operation from cycle *e* + 4.
``UPDATES<l>`` counts the feed updates of lane *l* that raise
``lane_trig_o[l]`` and the applied fill records of the lane that touch an
index, each from cycle *e* + 9. Refused fills are not counted there.

The ``ACC_*`` registers change only at the end of an accumulator read. A read
of ``ACC_A_LO`` or ``ACC_B_LO`` also latches the upper words of that bank,
which the reads of ``ACC_A_MID``, ``ACC_A_HI``, ``ACC_B_MID`` and ``ACC_B_HI``
return.

.. csv-table:: Index estimator registers
   :file: ../regs/estimator.csv
   :header-rows: 1
