Decision
~~~~~~~~

``lpt_decision`` computes the fair value of every contract from its index and
basis, compares it with the book and sends at most one order request per cycle
to the risk gate. It samples every input in the decision cycle *d* = *t* + 18,
puts the order request on ``order_req_o`` in cycle *d* + 7 (*t* + 25) and the
filter observation on ``obs_o`` in cycle *d* + 6 (*t* + 24). The pipeline has
no stall, so each decision cycle is handled alone and in order.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``index_i[k]``
     - in
     - ``acc_cs_t``
     - active accumulator of index *k* in carry-save form
   * - ``index_upd_i[k]``
     - in
     - 1
     - index *k* was updated by a live record of this cycle
   * - ``lane_trig_i[p]``
     - in
     - ``trig_frame_t``
     - trigger frame of cash lane *p* (port *p*) in this cycle
   * - ``book_i[c]``
     - in
     - ``book_t``
     - book of contract *c*
   * - ``book_upd_i[c]``
     - in
     - 1
     - the book of contract *c* was updated by a live record of this cycle
   * - ``fut_trig_i``
     - in
     - ``trig_frame_t``
     - trigger frame of the futures record of this cycle
   * - ``basis_i[c]``
     - in
     - 64 bits
     - basis snapshot of contract *c*, signed Q48.16
   * - ``index_block_i[k]``
     - in
     - 8 bits
     - trading on index *k* is blocked by a cash channel fault or open fill
       range
   * - ``fut_block_i[c]``
     - in
     - 8 bits
     - trading on contract *c* is blocked by a futures channel fault or open
       fill range
   * - ``halt_i``
     - in
     - 1
     - trading halt from the risk gate
   * - ``vsb_i[p]``
     - in
     - ``vsb_t``
     - verdict scoreboard of port *p*
   * - ``obs_o``
     - out
     - ``obs_t``
     - filter observation, valid for one cycle
   * - ``order_req_o``
     - out
     - ``order_req_t``
     - order request, valid for one cycle
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0xA

Every input is taken from cycle *d* only. A contract *c* below
``NumContracts`` is handled by its own lane of the pipeline. Contracts at or
above ``NumContracts`` do not exist, and their inputs are ignored.

Numeric formats
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - index value *I*
     - signed 80 bits, Q64.16 index units
   * - shifted index *X*
     - signed 48 bits
   * - ratio
     - signed 32 bits, Q8.24
   * - index term *T*
     - signed 56 bits, Q40.16 futures ticks
   * - basis *B*, fair value *F*, thresholds, hysteresis
     - signed 64 bits, Q48.16 futures ticks
   * - prices, aggressiveness
     - signed 32 bits, ticks
   * - sizes, clip size
     - unsigned 32 bits
   * - cooldown
     - unsigned 32 bits, cycles

Below, ``>>>`` is an arithmetic right shift (a floor division by a power of
two), ``sat_n(v)`` clamps *v* to the range of a signed *n*-bit number, and
every other operation is on unbounded integers.

Fair value
^^^^^^^^^^

Contract *c* follows index *k* = ``INDEX.index`` with right shift *s* =
``INDEX.shift`` (0 to 63) and ratio *R* = ``RATIO``. In cycle *d*:

- *I* = (``index_i[k].sum`` + ``index_i[k].carry``) mod 2^80, read as a signed
  80-bit number, or zero when *k* is not below ``NumIndices``,
- *X* = sat_48(*I* >>> *s*),
- *T* = (*X* x *R*) >>> 24, which is exact in 56 bits,
- *B* = ``basis_i[c]`` as a signed number,
- *F* = sat_64(*T* + *B*).

The buy edge is *E*\ :sub:`buy` = *F* - ``ask_px`` x 2^16 and the sell edge is
*E*\ :sub:`sell` = ``bid_px`` x 2^16 - *F*, both exact (they never saturate).

Evaluation
^^^^^^^^^^

Contract *c* is evaluated in cycle *d* when either holds:

- ``index_upd_i[k]`` is set and at least one ``lane_trig_i[p].valid`` is set,
- ``book_upd_i[c]`` is set and ``fut_trig_i.valid`` is set.

A contract that is not evaluated neither fires nor re-arms.

A fill record is never a trigger. The estimator raises ``index_upd_i`` and
``lane_trig_i``, and the book raises ``book_upd_i`` and ``fut_trig_i``, only
for live records, so a fill record starts no evaluation and no observation,
also in a cycle in which it changed an index or a book. A contract evaluated
in cycle *d* because of a live record uses ``index_i`` and ``book_i`` as they
stand in *d*, with every earlier fill record applied.

Contract *c* is blocked in cycle *d* when any of these holds:

- ``ENABLE`` of the contract is clear,
- *k* is not below ``NumIndices``,
- ``index_block_i[k]`` or ``fut_block_i[c]`` is set,
- ``halt_i`` is set,
- ``book_i[c].bid_sz`` or ``book_i[c].ask_sz`` is zero (one-sided book),
- ``book_i[c].bid_px`` >= ``book_i[c].ask_px`` (crossed book).

Fire and re-arm
^^^^^^^^^^^^^^^

Each contract has an armed flag per side and a cooldown counter. In decision
cycle *d*, an evaluated contract *c*:

- qualifies to buy when its buy flag is armed, *E*\ :sub:`buy` >= ``BUY_THR``,
  it is not blocked and its cooldown counter is zero,
- qualifies to sell when its sell flag is armed, *E*\ :sub:`sell` >=
  ``SELL_THR``, it is not blocked and its cooldown counter is zero,
- re-arms its buy flag when *E*\ :sub:`buy` < ``BUY_THR`` - ``HYST``,
- re-arms its sell flag when *E*\ :sub:`sell` < ``SELL_THR`` - ``HYST``.

A contract that qualifies on both sides takes the buy. Of all qualifying
contracts only the lowest-numbered fires. It sends one order request, clears
the armed flag of the side that fired and loads its cooldown counter with
``COOLDOWN``. Qualifying contracts that do not fire keep their flags and do
not load their counters. Re-arming is independent of blocks, of the cooldown
and of the arbitration. When a side fires and meets its re-arm condition in
the same decision (possible only with a negative ``HYST``), its flag ends
clear.

The cooldown counter of a contract decrements by one every cycle while it is
nonzero. After a fire in decision cycle *d*, the contract does not qualify in
decision cycles *d* + 1 to *d* + ``COOLDOWN``, and can qualify again from
*d* + ``COOLDOWN`` + 1. ``COOLDOWN`` = 0 adds no hold-off. A write to
``COOLDOWN`` does not change a running counter.

Both flags are armed after reset and by every write of 1 to ``ENABLE``.

Order request
^^^^^^^^^^^^^

The order request of a fire in cycle *d* is on ``order_req_o`` in cycle *d* +
7 with ``valid`` set. In every other cycle ``order_req_o.valid`` is clear.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``contract``
     - *c*
   * - ``side``
     - ``SideBuy`` or ``SideSell``
   * - ``price``
     - buy: sat_32(``ask_px`` + ``AGGR``), sell: sat_32(``bid_px`` - ``AGGR``)
   * - ``qty``
     - buy: min(``CLIP``, ``ask_sz``), sell: min(``CLIP``, ``bid_sz``)
   * - ``trig[0]``, ``trig[1]``
     - ``lane_trig_i[0]``, ``lane_trig_i[1]`` of cycle *d*, as they are
   * - ``trig[2]``
     - ``fut_trig_i`` of cycle *d*, as it is
   * - ``trig_port``
     - the lowest *p* with ``trig[p].valid`` set
   * - ``index``
     - *k*
   * - ``index_term``
     - sat_48(*T*)
   * - ``basis``
     - *B*
   * - ``fair``
     - *F*
   * - ``book``
     - ``book_i[c]`` of cycle *d*

Every valid trigger frame of cycle *d* is carried, so the order depends on the
trigger frames of its own decision cycle and on no other. ``qty`` can be zero
(``CLIP`` zero), which the risk gate refuses.

Observations
^^^^^^^^^^^^

An observation of contract *c* is taken in cycle *d* when all of these hold:

- ``book_upd_i[c]`` and ``fut_trig_i.valid`` are set,
- the book ``book_i[c]`` is two-sided and not crossed,
- *k* is below ``NumIndices``,
- ``index_block_i[k]`` and ``fut_block_i[c]`` are clear.

``index_block_i`` and ``fut_block_i`` are the decoders' ``inhibit_o``, which
holds the mask of every channel that has a fault or an open fill range. An
open range therefore blocks both the fires and the observations of the
contracts on its channel exactly as a fault does, from the same decision
cycle, and the block lifts in the decision cycle in which ``inhibit_o`` drops.

``ENABLE``, ``halt_i`` and the cooldown do not matter. ``obs_o`` is valid in
cycle *d* + 6 with ``contract`` *c*, ``value`` = (``bid_px`` + ``ask_px``) x
2^15 - *T* (exact, signed Q48.16), the ``frame_id`` and ``stamp`` of
``fut_trig_i`` of cycle *d*, and ``wait_set`` entry *p* equal to
``vsb_i[p].pending`` of cycle *d* for each port *p*. The filter holds the
observation until these frames have good verdicts. At most one book changes
per cycle, so there is at most one observation per cycle. In every other cycle
``obs_o.valid`` is clear.

Register writes
^^^^^^^^^^^^^^^

A write acknowledged in cycle *w* applies to every decision of cycle *w* + 1
and later and to none before, for every register of the unit. The unit
achieves this by delaying each field's write to the pipeline stage that reads
it. A read is acknowledged only after every earlier write has been applied, so
it returns the value that decisions after the write use.

The 64-bit registers are written low word first. A write of the low word goes
to the unit's one staging register, which the 64-bit registers of every
contract share, and the write of the high word writes both halves at once. A
read of the low word returns the low half and latches the high half, which the
read of the high word returns.

A write of 1 to ``ENABLE`` arms both flags of the contract after the decision
of cycle *w*, even if that decision fired.

Registers
^^^^^^^^^

Contract *c* uses the block at 0x200 + 0x40 x *c*. An access to a contract
block at or above ``NumContracts``, or to any offset not listed, answers with
``err``. Writes to read-only registers are acknowledged and ignored, and the
write strobes are ignored. Counters are 32 bits and wrap, and count their
events two cycles after the decision stage that has them. The status registers
show the flags and cooldown counters after the decisions of cycles up to *v* -
8, where *v* is the read's acknowledge cycle.

.. csv-table:: Decision registers
   :file: ../regs/decision.csv
   :header-rows: 1

Counters
^^^^^^^^

``FIRES`` counts order requests and ``OBSERVATIONS`` counts observations.
``SUPPRESSED`` adds, per decision cycle, the number of evaluated contracts with
an armed side whose edge reaches its threshold but that are blocked or in
cooldown. ``ARB_LOST`` adds, per decision cycle, the number of qualifying
contracts that did not fire because a lower-numbered one did.

Input assumptions
^^^^^^^^^^^^^^^^^

The unit relies on three properties of its inputs, which its assertions check:
at most one bit of ``book_upd_i`` is set in a cycle, ``book_upd_i`` comes with
``fut_trig_i.valid``, and ``index_upd_i`` comes with at least one valid
``lane_trig_i``.

Reset
^^^^^

Reset clears every register to its reset value, arms every flag, clears the
cooldown counters and the counters, and drops every decision in flight. The
first decision after reset is that of the first cycle after reset ends.
