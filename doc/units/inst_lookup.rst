Instrument lookup
~~~~~~~~~~~~~~~~~

``lpt_inst_lookup`` maps the instrument ID of a cash trigger record to one of
the 4,096 instrument slots of its lane. There are two instances, one for each
cash feed port (``Lane`` 0 for port 0, ``Lane`` 1 for port 1). Each instance
has its own table of two banks. Each bank holds 1,024 buckets of 4 ways, and
every record reads one bucket in each bank in the same cycle, so a hit and a
miss take the same 3 cycles.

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
     - trigger record of the lane's feed decoder
   * - ``slot_o``
     - out
     - ``slot_t``
     - lookup result, from a register
   * - ``init_done_o``
     - out
     - 1
     - both banks have been cleared after reset
   * - ``event_o``
     - out
     - ``event_t``
     - table error event, from a register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x6, instance ``Lane``

Table
^^^^^

A bucket is 180 bits wide and holds ways 0 to 3, way *w* in bits
45 *w* + 44 to 45 *w*. Each way is one entry.

.. list-table:: Entry of a way
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 44
     - ``valid``
     - the entry is in use
   * - 43:12
     - ``id``
     - instrument ID
   * - 11:0
     - ``slot``
     - instrument slot returned on a hit

The host places every entry. Cuckoo placement runs in host software, which
needs the two hash functions below.

Hash functions
^^^^^^^^^^^^^^

Bank *b* (0 or 1) selects bucket *h_b(id)* with the seed register ``SEED<b>``.
All arithmetic is on 32-bit unsigned words, ``rotl(x, n)`` rotates left by *n*
bits, ``>>`` is a logical right shift and ``^`` is exclusive or.

.. code-block:: c

   a      = id ^ seed_b;
   m      = a + rotl(a, R_b);          /* modulo 2^32 */
   c      = m ^ (m >> S_b);
   bucket = (c ^ (c >> 10) ^ (c >> 20) ^ (c >> 30)) & 0x3ff;

.. list-table:: Hash constants
   :header-rows: 1

   * - Bank
     - R_b
     - S_b
   * - 0
     - 11
     - 16
   * - 1
     - 19
     - 13

The hash is computed in the cycle in which the record is on ``trig_i``, with
the seed register value of that cycle.

.. list-table:: Worked examples
   :header-rows: 1

   * - Bank
     - ID
     - Seed
     - a
     - m
     - c
     - Bucket
   * - 0
     - 0x12345678
     - 0x9E3779B9
     - 0x8C032FC1
     - 0xA5813C21
     - 0xA58199A0
     - 0x39C (924)
   * - 1
     - 0x12345678
     - 0x7F4A7C15
     - 0x6D7E2A6D
     - 0xC0E9965E
     - 0xC0EF9112
     - 0x2FB (763)
   * - 0
     - 0x00000001
     - 0x00000000
     - 0x00000001
     - 0x00000801
     - 0x00000801
     - 0x003 (3)
   * - 1
     - 0x00000001
     - 0x00000000
     - 0x00000001
     - 0x00080001
     - 0x00080041
     - 0x241 (577)

Lookup
^^^^^^

A record is looked up when ``trig_i.valid`` is set and ``trig_i.kind`` is
``KindCash``. A record of any other kind, or a cycle without a record, gives
``slot_o.valid`` low three cycles later. A record on ``trig_i`` in cycle *r*
reads both buckets in cycle *r* + 1 and its result is on ``slot_o`` in cycle
*r* + 3. The lookup accepts a record in every cycle.

The eight ways are searched in a fixed order: bank 0 ways 0 to 3, then bank 1
ways 0 to 3. A way matches when its ``valid`` bit is set and its ``id`` equals
``trig_i.inst_id``. The first matching way in that order gives the result.

.. list-table:: Result on ``slot_o`` in cycle *r* + 3
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1 for a looked-up record
   * - ``hit``
     - 1 when at least one way matched
   * - ``slot``
     - ``slot`` of the first matching way, 0 on a miss
   * - ``price``, ``frame_id``, ``channel``, ``stamp``, ``fill``, ``seq``,
       ``load_count``
     - copied from the record

A miss gives ``hit`` low and increments ``MISSES``. The index estimator ignores
a result without ``hit``. A fill record is looked up, counted and checked for
table errors like a live one, so its result leaves in cycle *r* + 3 with
``fill`` set.

When two or more ways match, the first one is still taken, ``TABLE_ERRORS`` is
incremented, and ``event_o`` carries one event in cycle *r* + 3.

.. list-table:: Table error event
   :header-rows: 1

   * - Field
     - Value
   * - ``code``
     - ``EvTableError`` (0x21)
   * - ``source``
     - ``EvSrcLookup`` + ``Lane`` (6 or 7)
   * - ``data[47:44]``
     - 0
   * - ``data[43:32]``
     - the slot taken
   * - ``data[31:0]``
     - the instrument ID

Host access to buckets
^^^^^^^^^^^^^^^^^^^^^^

The host writes and reads whole buckets through eight staging registers,
``WAY<w>_ID`` and ``WAY<w>_SLOT``. A write of ``BUCKET_WRITE`` writes the
staging registers into the bucket named by its ``bank`` and ``bucket`` fields.
A write of ``BUCKET_READ`` loads the staging registers from that bucket, so a
bucket can be read, changed in one way and written back.

Both commands use the table RAM in a cycle in which it serves no lookup. The
register bus is held until the command is applied. For a command first
presented on ``reg_req_i`` in cycle *q*, the acknowledge cycle *w* is the first
cycle at or after *q* + 1 whose previous cycle had no looked-up record on
``trig_i``. The RAM is written (or read) in cycle *w*.

- A record on ``trig_i`` in cycle *w* or later sees the new bucket.
- A record on ``trig_i`` in cycle *w* - 2 or earlier sees the old bucket.
- No looked-up record is on ``trig_i`` in cycle *w* - 1.

After ``BUCKET_READ`` the staging registers hold the bucket from cycle *w* + 2
on, which is before the next register request can arrive.

A seed register written with acknowledge cycle *a* is used by records on
``trig_i`` in cycle *a* + 1 and later. Every bucket placed with the old seed is
then in the wrong place, so the host writes new seeds only while the lane's
feed is stopped, and then rewrites both banks.

Reset and initialization
^^^^^^^^^^^^^^^^^^^^^^^^

Reset clears the seeds, the staging registers and the counters. After reset
the unit writes zero to all 1,024 buckets of both banks, one bucket per bank
in each of 1,024 cycles, and then sets ``init_done_o`` and ``STATUS.init_done``.
While the banks are being cleared, a cash record gives ``slot_o.valid`` low and
is not counted, and ``BUCKET_WRITE`` and ``BUCKET_READ`` wait. The other
registers answer at once.

Registers
^^^^^^^^^

Every register answers one cycle after its request, apart from the two bucket
commands. A register write takes effect at the edge that ends its acknowledge
cycle. Byte strobes apply to RW fields. A write to a read-only register is
acknowledged and ignored, and a read of a command register returns 0. An
access to an offset that is not in the table is acknowledged with ``err``. The
counters are 32 bits wide and wrap.

.. csv-table:: Instrument lookup registers
   :file: ../regs/lookup.csv
   :header-rows: 1
