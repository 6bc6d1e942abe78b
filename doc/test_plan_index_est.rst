Instrument lookup and index estimator
-------------------------------------

The two cash lanes have a testbench of their own in ``dv/index_est``. Two
``lpt_inst_lookup`` instances (``Lane`` 0 and 1) feed one ``lpt_index_est``,
connected as in ``lpt_top``. The testbench drives trigger records into the
lookups and drives the register bus of all three units. It observes
``slot_o``, ``event_o``, ``index_o``, ``index_upd_o``, ``lane_trig_o`` and
``init_done_o`` in every cycle. The build is chosen by the defines
``ESTTB_INDICES`` and ``ESTTB_CONSTITUENTS``, which set the ``Cfg`` parameter
of the units.

Expected values come from a reference model in C (``est_ref.c``), reached
through DPI-C and written from the unit specifications. It holds the hash
functions, a host-side cuckoo placement, the bucket contents as written
through the registers, the slot records, price rows with their reload tags,
sequence numbers and load counts, both weight banks, the epochs and the exact 80-bit accumulators of both banks
of every index. After every operation the model recomputes each accumulator
from its prices and weights, and the run fails if the incremental value
differs from the recomputation. The model orders sequence numbers modulo
2^64, so a fill is newer than its row when the load counts differ or when its
number lies 1 to 2^63 after the row's.

Checks
~~~~~~

The monitor applies each lane operation at its entry cycle, in entry order,
and checks the following in every cycle.

.. list-table::
   :header-rows: 1

   * - Signal or register
     - Check
   * - ``slot_o``
     - valid, hit, slot and copied fields three cycles after the record,
       first matching way in bank and way order
   * - ``event_o``
     - table error event for two or more matching ways
   * - ``index_o``
     - ``sum + carry`` equals the accumulator of the bank shown, after every
       operation with entry cycle eight or more cycles earlier, zero above
       ``NumIndices``
   * - ``index_upd_o``, ``lane_trig_o``
     - indices touched by live feed updates that entered eight cycles
       earlier, frame ID and time stamp of each lane's update, nothing for a
       fill record
   * - host operation entry
     - the first cycle at or after the request plus one without a feed update
       in the lane, derived from the acknowledge cycle
   * - weight write entry
     - the write buffer rule, with the buffer drained in the first cycle
       without a read of its index in stage 2
   * - swap and accumulator read
     - the cycle at which they act, seven cycles after the last host
       operation or one after the request, and the bank shown from two cycles
       after the swap
   * - bucket commands
     - acknowledge in the first cycle whose previous cycle had no looked-up
       record, and lookups before and after it
   * - ``RD_*``, ``ACC_*``, counters and ``STATUS``
     - read back and compared with the model

Configurations
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - ``NumIndices``
     - ``NumConstituents``
   * - default
     - 4
     - 512
   * - reduced
     - 1
     - 64
   * - small
     - 1
     - 32
   * - large
     - 8
     - 1,024

Tests
~~~~~

``make test-index-est`` runs every line of ``dv/index_est/tests.txt``, which
names the test, the configuration, the seed and, for some runs, a unit whose
registers start from random values. ``INDEX_EST_ONLY`` selects tests by name.
Every test ends with the counters and an accumulator read of every index. The
``reset`` test runs once more with the lookup and twice with the estimator
started from random register values.

.. list-table::
   :header-rows: 1

   * - Test
     - Configurations
     - Stimulus
   * - ``smoke``
     - all four
     - hash examples of the specification, register reset values, a small
       table and light traffic, slot reads
   * - ``full_rate``
     - all four
     - a record every cycle on both lanes for 8,000 cycles, with repeated
       constituents, then with misses and records of other kinds
   * - ``same_index``
     - default, reduced, large
     - both lanes on one index in one cycle, with extreme prices and weights,
       then random traffic on shared indices
   * - ``pipeline_distance``
     - default, small
     - the same row at every distance from 1 to 12, and every host operation
       (including record writes that remove a membership or clear the
       constituent flag) in a one-cycle hole with updates of its own row 1 to
       8 cycles before and after it, two weight writes that meet the write
       buffer
   * - ``swap``
     - default, reduced, large
     - swaps of random masks under full-rate traffic, and rebalances of the
       inactive bank followed by a swap
   * - ``reload``
     - default, small
     - reload epoch rule, snapshot reloads of every row under traffic
   * - ``epoch_wrap``
     - default
     - a plain and a feed write, then 65,535 and 65,536 epoch increments
       with a reload of both rows after each: no reload is skipped, and the
       accumulators match the reference
   * - ``weight_bound``
     - default
     - feed updates on every constituent of one index in both lanes in the
       densest pattern the decoder allows (at most three in any four cycles,
       at random phases), and weight writes, price writes and slot reads
       presented three cycles after the previous acknowledge: each is
       acknowledged within the bound of the index estimator section
   * - ``weights``
     - default, large
     - weight writes in either bank under traffic, writes that find no
       membership, clearing of ``weight_miss``
   * - ``records``
     - default, reduced, large
     - record writes in the safe order under traffic: membership added and
       removed, price row moved, constituent flag cleared and set
   * - ``acc_read``
     - default
     - accumulator reads under traffic and between swaps, upper words
       latched by the low word across a later read command
   * - ``lookup``
     - default
     - misses, records of other kinds, an ID in two ways, bucket reads, bucket
       rewrites under traffic and new seeds
   * - ``dr8``
     - default, large
     - 4,096 instruments placed in the lane 0 table and each looked up twice
   * - ``errors``
     - all four
     - refused commands, unmapped offsets, writes to read-only registers,
       command reads and staging field widths
   * - ``reset``
     - default, reduced, large
     - reset in mid-traffic with host operations in flight, register reads in
       the first cycle after reset, records during the clearing, the
       ``init_done_o`` cycles and zero tables afterwards
   * - ``random``
     - all four
     - random traffic with every host operation and bucket rewrites
   * - ``fills``
     - all four
     - fill records applied and refused by number (equal, lower, higher,
       above 2^63, in each half of the number) and by load count, price and
       reload writes with a number followed by older and newer fills, fills
       1 to 4 cycles after a live record, an applied fill and a refused fill,
       a refused fill followed 1 to 3 cycles later by a price, reload or
       weight write or a slot read of the row, a price write followed 1 to 3
       cycles later by an older, equal or newer fill, and fills and live
       records of one index in the same cycle from the two lanes
   * - ``fill_random``
     - default, reduced, large
     - full-rate traffic with half of the records fills around the live
       numbers of each lane and occasional load count changes, swaps over
       fills, then every host operation with price writes whose numbers lie
       near the live ones
   * - ``fill_wrap``
     - default, reduced
     - in each lane, fills of one row once the lane is quiet, the row's
       number set by a live record or by the fill before: 1 after 2^64 - 4
       and 0 after 2^64 - 1 are applied, 2^64 - 6 after 1, 2^64 - 1 after 0
       and 2^64 - 2 after 2 are refused
   * - ``fill_wrap_forward``
     - default, reduced
     - the first four cases of ``fill_wrap``, each with the fill in the
       cycle after a live record, so that stage 3 decides it against the
       record ahead
   * - ``fill_half``
     - default, reduced
     - numbers 2^63 apart, each of which lies after the other, so the fill
       is applied in either order, and numbers 2^63 - 1 and 2^63 + 1 apart,
       where the fill is applied only when it lies 2^63 - 1 after the row,
       against the row as read and against the record ahead

After each fill, ``fill_wrap``, ``fill_wrap_forward`` and ``fill_half``
check the reference's outcome, read ``FILLS_APPLIED`` and ``FILLS_REFUSED``
of the lane and the row's ``RD_PRICE``, ``RD_SEQ_LO`` and ``RD_SEQ_HI``
against the test's own account of the row, and check from the lane's stage 3
whether the fill was decided against the record ahead.

Review cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - DR-8
     - ``dr8`` in the default and large configurations
   * - SR-3
     - ``reload``, with ``epoch_wrap`` for the wrap of the epoch
   * - CR-6
     - ``epoch_wrap``
   * - CR-7
     - ``weight_bound``
   * - AB-2
     - ``fills`` (refused fill followed by a host write of the row)

Limits
~~~~~~

A feed hit during the estimator clearing cannot be seen at the ports, because
every slot record is zero then, so the rule that ``slot_i`` is ignored is not
checked. The testbench accepts a weight write whose buffer drains either in
the merge cycle or in the cycle after it, because the specification does not
fix which.

Futures book
------------

``lpt_fut_book`` of the default build has a testbench of its own in
``dv/fut_book``. It drives trigger records and the clear inputs, drives the
register bus and compares ``book_o``, ``book_upd_o`` and ``fut_trig_o`` with a
reference book in the testbench after every edge. The reference delays each
record by the book's pipeline, applies the clears, and decides fills by the
same rule as the estimator's reference, with numbers modulo 2^64.
``make test-fut-book`` runs seeds 1 to 3 (``FUT_BOOK_SEEDS``) of 20,000
cycles (``FUT_BOOK_CYCLES``) each, and each run ends with the counters read
back and compared with the reference.

Every run starts with directed fill cases, each on a side that a host clear
has just emptied. A live record sets the side's number, and a fill of the
same side follows either once the side is written or in the next cycle, so
that the book compares it with the record ahead. Each case checks the side's
price in ``book_o`` and the change of ``FILLS_APPLIED`` and ``FILLS_REFUSED``,
and that the book compared the fill with the record ahead only when it
followed in the next cycle.

.. list-table::
   :header-rows: 1

   * - Side's number
     - Fill's number
     - Outcome
   * - 2^64 - 4
     - 1
     - applied, from the side and from the record ahead
   * - 1
     - 2^64 - 6
     - refused, from the side and from the record ahead
   * - 2^64 - 1
     - 0
     - applied
   * - 1
     - 2^63 + 1
     - applied
   * - 2^63 + 1
     - 1
     - applied, from the side and from the record ahead
   * - 1
     - 2^63 + 2
     - refused, from the side and from the record ahead

The random part then sends a record in eight cycles of ten on four
contracts, with misses, bad sides, cash records, fills, load count changes,
clears on the input and host clears. Numbers take their upper word from 0,
1, 2, 2^31 - 1, 2^31 and 2^32 - 1 and their lower word near 0 or 2^32, so that
the halves of the compare carry and numbers lie across 2^64 - 1 and 2^63
apart. The random part alone must apply and refuse fills, drop a record by a
clear, decide a fill after a record of the same side in the cycle before, and
decide fills that the integer order of the numbers would decide otherwise, or
the run fails.
