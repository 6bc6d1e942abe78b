Formal verification
===================

Five properties of the trigger and order paths are proved with SymbiYosys:
the fixed lookup latency, the risk limits of every passed order, the inverted
FCS of an order whose trigger frame failed, the order and verdict of the
responses in the risk gate's response queue, and that no traffic on port 2
stops the decoder's response stream or puts a session segment behind one that
awaits its verdict. Each is proved on one unit, with the unit's ports driven
freely except for the assumptions listed under each unit. The last property
is split across four units, and every assumption of one of them is an
assertion proved on another. Two properties of feed lines A and B are
proved in the same way: that a refused fill changes neither its price row
nor an accumulator of the estimator, and that the decoder delivers each
sequence number of a channel once and keeps every open fill range below the
channel's expected number. The risk gate and the order transmitter are
built with ``ReducedCfg`` (two contracts), the response queue with two or
four entries through its parameters, and the lookup has the same size in
every build. The risk gate has the shipped order table of 64 entries and
response queue of 256 entries in ``risk_gate.sby``. Its induction proofs in
``risk_limit.sby`` use ``SmallTableCfg`` and ``FullTableCfg``, which are
``ReducedCfg`` with an order table of two and of 64 entries and a response
queue of two entries and two frame groups.

Yosys reads the design through ``read_slang``. Its proofs take immediate
assertions and clocked assertions of one expression only, and it refuses the
concurrent assertions at the end of each RTL module. Each proof script
therefore reads the unit and its checker module once with
``--ignore-assertions``, which drops those assertions, and then reads the
formal wrapper on its own, so that the wrapper's assertions are kept. The
struct parameter ``Cfg`` and the queue's parameters are set at that first
read with ``-G``, and the wrapper instantiates the unit without parameters.

Every property is written twice:

* as an immediate assertion in the formal wrapper (``dv/formal/*_formal.sv``),
  which instantiates the unit, drives its inputs and holds the assumptions,
* as concurrent SVA in a checker module (``dv/formal/*_props.sv``) that takes
  the unit's ports as inputs (``lpt_risk_resp_props`` also takes the head of
  the response queue inside ``lpt_risk_resp``).

Where a property needs state of its own (register values, the order table, the
verdict of a trigger), that state is built from the ports in the checker
module, and the wrapper uses the checker's outputs, so the proof and the
simulation check the same model.

Checkers in simulation
----------------------

Each checker module is bound into its unit with ``bind`` (``dv/formal/*_bind.sv``),
so every test of a testbench that contains the unit runs the concurrent
assertions on the unit's own signals. ``lpt_risk_gate_props`` also takes the
registers of the unit that its state comparisons read, which its binding
names inside the unit. A checker that follows one order or
response at a time has its selection input tied high, so it takes the next
one as soon as it is free.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Testbenches
   * - ``lpt_inst_lookup_props``
     - ``lpt_inst_lookup``
     - top level, index estimator
   * - ``lpt_risk_gate_props``
     - ``lpt_risk_gate``
     - top level
   * - ``lpt_resp_queue_props``
     - ``lpt_resp_queue``
     - top level
   * - ``lpt_risk_resp_props``
     - ``lpt_risk_resp``
     - top level
   * - ``lpt_order_tx_props``
     - ``lpt_order_tx``
     - top level, order transmitter
   * - ``lpt_order_tx_state_props``
     - ``lpt_order_tx``
     - top level
   * - ``lpt_failover_props``
     - ``lpt_failover``
     - top level, failover unit

The filter has no proved property, and the response stream proof of the
feed decoder has no checker module, so their testbenches bind no checker. With the checkers bound, every test of
``make tb-test`` (all 96 rows of the list at that time), ``make test-order-tx`` (5 runs of 35 tests) and
``make test-index-est`` (45 runs) passed on the design before the host release
by client order ID and the new filter engine. On the current design the
top-level tests ``orders_directed`` (two runs), ``orders_random``,
``orders_dense``, ``review_dr11_allocation``, ``trading_risk_limits``,
``session_done_cancel_reject``, ``session_bad_frames``,
``review_dr6_response_queue``, ``session_open`` and ``kalman_random`` (three
runs), and every run of ``make test-order-tx`` (5 runs of 35 tests) and
``make test-index-est`` (48 runs) were run and passed. The other top-level
tests were not run on it. With the state comparisons and
``a_record_in_table`` added to ``lpt_risk_gate_props``, the top-level
runs of the order, risk, host release and session tests were run and passed
(65 runs: every ``session_`` and ``orders_host_`` row, ``orders_directed``
with both starts, ``orders_random``, ``orders_dense``,
``trading_risk_limits``, ``review_cr2_kill_bound``,
``review_cr5_release_reused_entry``, ``review_dr6_response_queue`` and
``review_dr11_allocation``), and so were the 22 runs of ``make
test-builds``. The other top-level tests were not run with them. With
``a_order_id_counted`` and the order count in ``a_same_counters`` added, the
27 rows ``orders_*``, ``trading_*``, ``session_release_*`` and
``review_cr5_*`` of the test list were run with ``make tb-test`` and passed
(141 s with two jobs), and so did the 22 runs of ``make test-builds``
(199 s). The 27 rows passed again after the last session changes of the
design (130 s). On a copy of the RTL with the test bug
``order_id_skips`` below, both rows of ``orders_directed`` failed on
``p_order_id_counted`` and ``p_same_counters`` of the bound checker.

Results
-------

``make formal`` runs every ``.sby`` file of ``dv/formal`` with all of its
tasks, each in its own folder under ``$(BUILD)/formal``, and fails on any
status other than a pass, including an error, a time-out (``FORMAL_TIMEOUT``,
5,400 s per file) or an unknown result. A bounded proof covers every trace of
the stated number of cycles from reset and nothing beyond it.

The failing cases were run on copies of proof files in a folder of the build,
given to the same rules with ``FORMAL_DIR``. A copy of the lookup proof as an
induction of depth 2 ended undecided (status ``UNKNOWN``), a bounded copy
with the solver's own time limit of 20 s ended with status ``TIMEOUT``, and a
copy of ``risk_limit.sby`` run with ``FORMAL_TIMEOUT=5`` was stopped by
``timeout``. Each run printed a ``FAIL`` line for each of its tasks and make
failed.

The times are the wall-clock times of each task in one run of ``make -j3
formal`` on the sources of this document, which passed every task in 14.5
minutes (870 s) in all, on a machine shared with other jobs under a load of
about 8 to 10 on its 8 cores. The tasks of all files share the three job
slots, and every task of a file starts with the file, so a time includes any
wait for a free slot. ``risk_gate``, ``risk_limit`` and ``order_tx`` start
first. An earlier run, in which the files started in the order of their
names and ``risk_limit`` had a four-entry task in place of
``induct_full_table``, took 17.3 minutes under a load of 10 to 14.

.. list-table::
   :header-rows: 1

   * - Target and task
     - Assertions
     - Size
     - Engine
     - Kind
     - Time
     - Result
   * - ``formal-inst_lookup``
     - ``a_fixed_latency``
     - 4,096 slots, as in every build
     - abc pdr
     - unbounded
     - under 1 s
     - proved
   * - ``formal-risk_gate`` ``checks``
     - ``a_kill_clear``, ``a_halt_clear``, ``a_room``, ``a_qty_nonzero``,
       ``a_size_kept``, ``a_collar_kept``, ``a_record_in_table``
     - ``ReducedCfg``: 2 contracts, 64 order entries, response queue of 256
       entries and 32 frame groups
     - smtbmc bitwuzla
     - bounded, 20 steps
     - 9.2 min
     - no counterexample
   * - ``formal-risk_gate`` ``limit``
     - ``a_limit_kept``, ``a_entry_free``, ``a_record_in_table``
     - ``ReducedCfg``
     - smtbmc bitwuzla
     - bounded, 13 steps
     - 10.2 min
     - no counterexample
   * - ``formal-risk_gate`` ``state``
     - ``a_same_*``, ``a_unused_contract``, ``a_order_id_counted``,
       ``a_record_in_table``
     - ``ReducedCfg``
     - smtbmc bitwuzla
     - bounded, 13 steps
     - 13.6 min
     - no counterexample
   * - ``formal-risk_gate`` ``reach``
     - ``c_order_after_fill`` (cover)
     - ``ReducedCfg``
     - smtbmc bitwuzla
     - bounded, 13 steps
     - 13.6 min
     - reached at step 12
   * - ``formal-risk_limit`` ``induct``
     - every assertion of the risk gate section
     - ``SmallTableCfg``: 2 contracts, 2 order entries, response queue of 2
       entries and 2 frame groups
     - smtbmc bitwuzla
     - k-induction, depth 3
     - 4.7 min
     - proved
   * - ``formal-risk_limit`` ``induct_full_table``
     - every assertion of the risk gate section
     - ``FullTableCfg``: as ``SmallTableCfg`` with 64 order entries
     - smtbmc bitwuzla
     - k-induction, depth 3
     - 11.0 min
     - proved
   * - ``formal-risk_limit`` ``reach``
     - the eleven covers of the small build
     - ``SmallTableCfg``
     - smtbmc bitwuzla
     - bounded, 14 steps
     - 13.2 min
     - each reached, at steps 11 to 13
   * - ``formal-order_tx`` ``proof``
     - ``a_bad_trigger_poisons``, ``a_pending_trigger_poisons``,
       ``a_line_fcs`` and the invariants under Order transmitter
     - the whole transmitter (a queue of 4 orders, 64 entry numbers, 3
       receive ports), 2 contracts
     - smtbmc bitwuzla
     - k-induction, depth 3
     - 4.4 min
     - proved
   * - ``formal-order_tx`` ``reach``
     - ``c_missing_verdict``, ``c_late_bad_behind_host``,
       ``c_late_good_behind_host`` (covers)
     - the same
     - smtbmc yices
     - bounded, 30 steps
     - 5.3 min
     - reached at steps 14, 25 and 25
   * - ``formal-order_tx`` ``reach_long``
     - ``c_late_bad_behind_long_host`` (cover)
     - the same
     - smtbmc yices
     - bounded, 56 steps
     - 7.8 min
     - reached at step 53
   * - ``formal-resp_queue`` ``queue``
     - ``a_no_extra``, ``a_in_order``, ``a_resolved``, ``a_same_verdict``,
       ``a_progress``
     - 2 entries, 2 frame groups, one bit of each stored field
     - abc pdr
     - unbounded
     - 68 s
     - proved
   * - ``formal-resp_queue`` ``queue_wide``
     - the same
     - 4 entries, 4 frame groups, every bit free
     - abc bmc3
     - bounded, 10 steps
     - 40 s
     - no counterexample
   * - ``formal-resp_queue`` ``record``
     - ``a_applied_good``, ``a_record_good``
     - ``lpt_risk_resp`` of the default build, queue outputs free
     - abc pdr
     - unbounded
     - 49 s
     - proved
   * - ``formal-resp_queue`` ``reach``
     - ``c_out_after_full`` (cover)
     - 2 entries, 2 frame groups
     - smtbmc bitwuzla
     - bounded, 12 steps
     - 58 s
     - reached at step 6
   * - ``formal-resp_reach`` ``mac``
     - ``a_scoreboard``, ``a_sof_starts``, ``a_start_has_sof``,
       ``a_frame_opens``, ``a_frame_closes``, ``a_same_frame``,
       ``a_whole_beats``, ``a_verdict_in_time``, ``a_no_early_verdict``,
       ``a_body_pending``, ``a_body_open``, ``a_body_open_next``,
       ``a_no_reuse``
     - the receive MAC as built
     - abc pdr
     - unbounded
     - 39 s
     - proved
   * - ``formal-resp_reach`` ``parser``
     - ``a_beat_delay``, ``a_payload_late``, ``a_one_payload``,
       ``a_header_beat``
     - the header parser of port 2, group table free
     - abc pdr
     - unbounded
     - 26 s
     - proved
   * - ``formal-resp_reach`` ``decoder``
     - ``a_never_stopped``
     - ``lpt_feed_resp`` as built
     - abc pdr
     - unbounded
     - 34 s
     - proved
   * - ``formal-resp_reach`` ``decoder_reach``
     - ``c_held_again`` (cover)
     - the same
     - smtbmc yices
     - bounded, 24 steps
     - 55 s
     - reached at step 21
   * - ``formal-resp_reach`` ``session``
     - ``a_one_segment``
     - ``lpt_tcp_session`` as built
     - abc pdr
     - unbounded
     - 40 s
     - proved
   * - ``formal-resp_reach`` ``session_reach``
     - ``c_second_segment`` (cover)
     - the same
     - smtbmc yices
     - bounded, 24 steps
     - 41 s
     - reached at step 15

The fill proofs were not part of that run. ``make formal-est_fill`` with
``SBY="sby -j 2"`` on commit ``fb8a1e6`` passed every task with the times
below (134 s), and ``make formal-seq_fill`` with ``SBY="sby -j 2"`` passed its four
tasks in 161 s, beside other jobs of the machine.

.. list-table::
   :header-rows: 1

   * - Target and task
     - Assertions
     - Size
     - Engine
     - Kind
     - Time
     - Result
   * - ``formal-seq_fill`` ``prove``
     - ``a_one_record_per_number``, ``a_range_below_expected``,
       ``a_range_in_order``, ``a_range_never_grows`` and the invariants of
       the fill range section
     - tracker and fault unit, 2 channels used, numbers below 32, counts up
       to 3, windows up to 31 cycles
     - smtbmc yices
     - k-induction, depth 8
     - 111 s
     - proved
   * - ``formal-seq_fill`` ``reach``
     - ``c_open``, ``c_filled``, ``c_fill_record``, ``c_expire``,
       ``c_second_gap``, ``c_load_close``, ``c_restore_close``,
       ``c_skipped_bad`` (covers)
     - the same
     - smtbmc yices
     - bounded, 24 steps
     - 35 s
     - each reached, at steps 3 to 10
   * - ``formal-seq_fill`` ``wrap``
     - as ``prove``
     - as ``prove``, with the numbers 2^64 - 16 + *x* modulo 2^64 for *x*
       below 32
     - smtbmc yices
     - k-induction, depth 8
     - 132 s
     - proved
   * - ``formal-seq_fill`` ``wrap_reach``
     - the covers of ``reach`` and the six ``c_wrap_*`` covers of the fill
       range section
     - as ``wrap``
     - smtbmc yices
     - bounded, 24 steps
     - 160 s
     - each reached, at steps 3 to 11
   * - ``formal-est_fill`` ``prove``
     - ``a_refused_writes_nothing``, ``a_refused_adds_nothing``,
       ``a_fill_decided``, ``a_row_as_left``
     - one lane of ``TwoRowCfg``, the 16 numbers from 2^64 - 4 through 0
       to 3 and from 2^63 - 4 to 2^63 + 3, load counts and prices below 4
     - abc pdr
     - unbounded
     - 133 s
     - proved
   * - ``formal-est_fill`` ``wide``
     - the same
     - one lane of ``TwoRowCfg``, every bit free
     - smtbmc bitwuzla
     - bounded, 10 steps
     - 41 s
     - no counterexample
   * - ``formal-est_fill`` ``reach``
     - ``c_refused``, ``c_refused_forward``, ``c_applied_wrap``,
       ``c_applied_wrap_forward``, ``c_refused_wrap``, ``c_applied_half``
       (covers)
     - as ``prove``
     - smtbmc bitwuzla
     - bounded, 12 steps
     - 43 s
     - each reached at step 5

An earlier form of ``wide`` with 14 steps took 8 min 12 s, so it was cut to
10 steps. On the decoder wrapper without its invariants, abc pdr ran the
range assertions and the record assertion as two tasks for 12 minutes each
without a result, and both were stopped (undecided, not a pass). With the
invariants, k-induction by smtbmc yices closes at depth 8.

Outside that run, ``make formal-risk_limit`` took 274 s for ``induct``
(139 s) and ``reach`` side by side, before ``induct_full_table`` was added,
and ``induct_full_table`` took 369 s as a single task on a copy of the
file. After a later change of ``lpt_tcp_session``, the only source of these
proofs that changed since that run, ``make -j2 formal-resp_reach`` passed its
six tasks again in 61 s.

Since the stop of the response stream behind a bad verdict, the ``decoder``
task assumes that no TCP payload start reaches ``lpt_feed_resp`` in the cycle
after a ``done`` or ``start`` on the verdict broadcast. The engine keeps at
least three cycles there (the frame's closing word, then the next frame's
headers), which is argued in the feed decoder section and not proved. Without
the assumption ``a_never_stopped`` fails at step 20, on a stop one cycle after
the verdict. With the assumption, on the sources of commit 5f62ed6, each
task run alone with ``sby``, the ``decoder`` task proved ``a_never_stopped``
in 10 s, the ``decoder_reach`` task reached ``c_held_again`` at step 21 in
28 s, and the ``session`` (4 s), ``session_reach`` (3 s) and ``parser``
(14 s) tasks passed. The ``mac`` task was not rerun. The wrapper ties the
segment header and the session's drop input to zero, so no proof covers a
trimmed segment or a segment dropped by a pointer write.

Instrument lookup
-----------------

A cash record on ``trig_i`` in cycle *r*, taken while ``init_done_o`` is set,
gives ``slot_o.valid`` in cycle *r* + 3, hit or miss, and ``slot_o.valid`` is
never set otherwise. The wrapper keeps the last three cycles of
``trig_i.valid && trig_i.kind == KindCash && init_done_o`` in a shift register
and asserts that ``slot_o.valid`` equals its oldest bit. The shift register is
cleared by the same reset, so a reset between a record and its result
discards the result, as the interface specification states for reset in
mid-traffic. In the checker the same property is two implications,
``cash |-> ##3 slot_o.valid`` and ``slot_o.valid |-> $past(cash, 3)``.

The bank contents play no part in the latency, so the SRAM macro instances
are deleted before the proof and their read data is left free in every
cycle. Reset is free after the first cycle, and ``trig_i`` and the register
bus are free.

The proof is unbounded (abc pdr) and takes about a second. It covers the bank
clearing of 1,024 cycles after reset: with the expected cycle moved from
*r* + 3 to *r* + 2, pdr reports a counterexample at step 1,027.

Risk gate
---------

For every order with ``order_o.req.valid`` in cycle *q* + 2, the checker
recomputes checks 1 to 8 and 10 of the risk gate section from the ports and
asserts each one. The register values come from the writes seen on the
register bus, taken at the end of their acknowledge cycle. The order table,
the open quantities and the positions are rebuilt from the ports:

* a passed order on ``order_o`` marks its entry open and in the transmitter,
  with its quantity as the remaining quantity,
* ``release_i``, ``sent_i`` and the host release change the flags and release
  the remaining quantity as the order table section states, one cycle after
  they are named,
* a host release names a client order ID (``RELEASE_LO`` staged, then
  ``RELEASE_HI``) and acts only when the ID's counter equals the counter of
  the entry's newest order, taken from that order's ID on ``order_o`` (an
  order on ``order_o`` in the cycle of the release counts),
* a response record on ``resp_rec_o`` with outcome 0 or 1 changes its entry in
  the cycle before the record (a fill moves min(*s*, *m*) out of the remaining
  quantity, a close clears the open flag), and the open quantity and the
  position at the edge that ends the record's cycle.

An entry number from outside the unit can lie past a table of fewer than 64
entries. The checker tests every such number against the table before it
acts on it, and follows it as the unit does: a release or an order report of
an entry past the table changes nothing (the unit counts it as stray), a host
release of one is a mismatch, and a response to one must never be applied.
Every index into the checker's table is the entry number cut to the table's
width, so it lies in the table for every size that the unit accepts (a power
of two from 2 to 64), which the checker also asserts at elaboration.

The checker takes the outcome of a response from the record, but computes
every quantity from its own table. ``a_limit_kept`` asserts that position plus
open quantity on the order's side, plus the order's quantity, plus the excess
of an overfill that reaches the totals in cycle *q* + 1 on that contract and
side, is at most ``LIMIT``. That is the exposure after the edge that ends
cycle *q* + 1 for either order of the fill and the order, apart from a host
write of the position at that edge. ``a_entry_free`` asserts that the entry
lies in the table and was neither open nor in the transmitter. Sums are formed
at 52 bits, so they are exact.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Holds for the order on ``order_o``
   * - ``a_kill_clear``
     - ``KILL`` was clear in cycle *q* + 1
   * - ``a_halt_clear``
     - ``HALT`` was clear in cycle *q* + 1
   * - ``a_room``
     - ``order_room_i`` and ``report_room_i`` were set in cycle *q* + 1
   * - ``a_qty_nonzero``
     - ``qty`` > 0
   * - ``a_size_kept``
     - ``qty`` <= ``MAX_SIZE`` of cycle *q*
   * - ``a_collar_kept``
     - \|2 x ``price`` - (``book.bid_px`` + ``book.ask_px``)\| <= 2 x
       ``COLLAR`` of cycle *q*
   * - ``a_limit_kept``
     - the exposure above is at most ``LIMIT`` of cycle *q* + 1
   * - ``a_entry_free``
     - ``entry`` was free in cycle *q* + 1
   * - ``a_order_id_counted``
     - the upper 58 bits of ``order_id`` are the number of orders on
       ``order_o`` since reset, and the lower 6 bits are ``entry``

A further assertion, ``a_record_in_table``, holds in every cycle: a record
with outcome 0 or 1 names an entry of the table.

The checker also compares the unit's own state with its model in every cycle.
It takes that state through inputs of its own, which the binding connects to
the unit's registers in simulation and the proof script connects after
flattening, because a hierarchical name cannot cross the two reads. These
comparisons are the strengthening invariants of the induction below.

.. list-table::
   :header-rows: 1

   * - Assertion
     - The unit's state equals the checker's
   * - ``a_same_totals``
     - open quantity of every contract and side, and position of every
       contract
   * - ``a_same_registers``
     - ``KILL``, ``HALT``, ``MAX_SIZE``, ``COLLAR``, ``LIMIT`` of every
       contract, the staged position and the staged release ID
   * - ``a_same_flags``
     - open and in-transmitter flags of every entry
   * - ``a_same_entry``
     - remaining quantity, contract and side of every open entry, whose
       contract is one of the build's
   * - ``a_same_counters``
     - order counter of every entry, and the unit's count of passed orders,
       which runs one ahead while an order is on ``order_o``
   * - ``a_same_pending``
     - the release, order report and host release of the cycle before, with
       their entries and whether the host release matched
   * - ``a_same_response``
     - the response on its way to the totals, against its record
   * - ``a_same_write``, ``a_same_position_select``
     - the register write decoded in the request's first cycle, against the
       request held until its acknowledge
   * - ``a_unused_contract``
     - limit, open quantities and position of the contract slots above the
       build's contracts are zero

A register request stays unchanged until its acknowledge, as the
microarchitecture description requires, and the next request may follow at
once (see below). ``order_req_i.qty`` and ``resp_i.size`` are held below
256, which keeps the order tables of the unit and of the checker within the
solver's reach. Every other input, reset after the first cycle included, is
free, and so are the written register values, so limits, positions and the
collar take any value. The responses, the verdict broadcast and scoreboard,
``sent_i`` and ``session_halt_i`` are free. The memory of the response queue
is cut out and its read data left free, so a response leaving the queue can
carry any contents, and the bound on ``resp_i.size`` does not reach it.

The token bucket (check 9) is not modelled, so no assertion covers it.

Induction with a small response queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The task ``induct`` of ``risk_limit.sby`` proves every assertion of both
tables above by k-induction (smtbmc with bitwuzla, ``mode prove``, depth 3)
on ``SmallTableCfg``. That build has two contracts, an order table of two
entries and a response queue of two entries and two frame groups
(``NumOrderEntries``, ``NumRespEntries`` and ``NumRespGroups`` of the
configuration struct), the smallest table and queue that the units accept.
Every shipped build keeps 64 entries, 256 queue entries and 32 frame groups.
In the small build a full table, a fill, a done, a cancel, a reject, a host
release, a kill with a purge after it and the reuse of an entry all fall
within 14 cycles of reset. The state comparisons are asserted in the same task, so the
induction step takes them only as they hold in the steps before the one it
checks. The task's assumptions are the four below, and none of them names
the state of the unit or of the checker.

.. list-table:: Assumptions of ``risk_limit``
   :header-rows: 1

   * - Assumption
     - Constrains
   * - ``rst_ni`` low in the first cycle
     - the reset input
   * - ``order_req_i.qty`` below 256
     - the order request input
   * - ``resp_i.size`` below 256
     - the response input, before the queue
   * - a register request is held unchanged until the cycle after its
       acknowledge on ``reg_rsp_o.ack``
     - the register bus input, following the unit's acknowledge

``release_i``, ``sent_i``, host releases and the responses leaving the queue
may name any of the 64 entry numbers, and the contents of the responses
leaving the queue are free, because the proof script cuts out the queue's
memory and leaves its read data free in every cycle. That cut widens the
unit's behaviour and constrains nothing.

With the state equal, the order's checks in the unit at cycle *q* + 1 and the
checker's at *q* + 2 read the same values, so the depth of 3 covers the
longest delay in the checker (``MAX_SIZE`` and ``COLLAR`` of cycle *q*).

The task ``induct_full_table`` proves the same assertions in the same way on
``FullTableCfg``, which differs from ``SmallTableCfg`` only in its order
table of 64 entries, the size of every shipped build. Its response queue
keeps two entries and two frame groups. On copies of the file outside ``make
formal``, each run as a single task on the shared machine, the same induction
also closed with tables of 4 entries in 259 s, 8 entries in 199 s and 16 entries in
171 s. A copy of ``reach`` on ``FullTableCfg`` with a depth of 12 reached
every cover that the small build reaches by step 11 (the fill, done, cancel,
reject, host release and kill covers), so with 64 entries the assumptions
still leave orders, responses, host releases and kills possible.

The task ``reach`` shows that the assumptions leave the traces of interest
open. Its covers are reached on the same build within 14 steps. The host
release and purge covers read the unit's ``host_release_ok`` and
``tx_release``, which the proof script connects after flattening.

.. list-table:: Covers of ``reach``
   :header-rows: 1

   * - Cover
     - Reached by
     - Step
   * - ``c_order_filled``
     - a fill applied to an open order (its response record)
     - 11
   * - ``c_done_applied``, ``c_cancel_applied``, ``c_reject_applied``
     - a done, a cancel and a reject applied to an open order
     - 11, 11, 11
   * - ``c_order_closed``
     - a done, cancel or reject applied to the order of the first fill
     - 12
   * - ``c_host_release``
     - a host release by client order ID that frees an open entry
     - 11
   * - ``c_kill_open``
     - a kill pulse on ``kill_o`` while an entry is open
     - 11
   * - ``c_purge_after_kill``
     - after such a kill, a release on ``release_i`` (the transmitter's
       purge) that frees an open entry
     - 12
   * - ``c_table_full``
     - a refusal whose only failed check is the order table, of a request
       checked while both entries were open
     - 12
   * - ``c_entry_reused``
     - an order on ``order_o`` that took the entry of the closed order, after
       ``c_table_full``
     - 13
   * - ``c_order_after_fill``
     - an order passed after a fill reached the totals
     - 12

Two attempts on the table of 64 entries, made while the proof still had the
response queue of 256 entries and 32 frame groups, and before the covers and
``a_order_id_counted`` were added, did not close. The first
(depth 3) gave an induction counterexample on the staged release ID, and the
second, with the invariants for the staged ID, the entry counters, the host
release match and the early write decode, had not finished the first
induction step after 40 minutes. A third, on the two-entry table, failed
because the checker then read past its table for a host release of entry 63.
An earlier run of ``induct``, whose checker took each release's quantity off
the open total in turn instead of summing the removed quantities first as the
unit does, had not finished the induction step after 6 minutes and was
stopped. Whether that change alone made the difference was not tested.

Bounded tasks on the shipped build
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tasks of ``risk_gate.sby`` check the risk gate of the shipped builds
(``ReducedCfg``, 64 entries, response queue of 256 entries and 32 frame
groups) by bounded runs. The order table model feeds only ``a_limit_kept``,
``a_entry_free`` and ``a_record_in_table``, which run as a task of their own
(``limit``), with the six checks on the request in the task ``checks`` and
the state comparisons in ``state``.

Each register write takes two cycles in the proof, because the wrapper lets a
request follow the acknowledge of the one before, which the unit accepts
although the host interface leaves a gap. No order can pass before
``MAX_SIZE``, ``LIMIT``, ``BUCKET_DEPTH`` and ``TOKENS`` have been written, so
the first order is on ``order_o`` at step 10. The cover ``c_order_after_fill``
is reached at step 12 by an order passed at step 9, a fill of it judged at
step 10 and a second order checked at step 11, in the cycle in which the fill
reaches the totals. The 13 steps of ``limit`` therefore hold up to three
passed orders, fills, closes and releases of the first ones, and the cycle
in which a fill and an order meet. Within 13 steps the 64-entry table never
fills, and no entry is closed and reused. In ``limit``, ``state`` and
``reach`` the responses leaving the queue are held to sizes below 256 and to
entries 0 to 3, and so are ``release_i``, ``sent_i`` and the entry of a host
release, because at most four orders can pass within the bound and they take
entries 0 to 3. The bound on the responses is an assumption on the queue's
head register (``resp_head`` of ``lpt_risk_resp``), which takes the free read
data of the cut memory, so it names state of the unit. The induction tasks
of ``risk_limit`` have none of these bounds. The 20 steps of ``checks`` hold
ten cycles with passed orders (steps 10 to 19).

Deliberate test bugs
^^^^^^^^^^^^^^^^^^^^

``make formal-planted`` copies ``rtl/`` and ``dv/formal/`` into a folder of
``$(BUILD)/formal/planted`` for each row of ``dv/formal/planted/planted.csv``,
replaces one line of the copy, and runs the row's task on it as a bounded
check from reset to the row's depth (14 steps for the tasks of
``risk_limit``, 13 or 20 for those of ``risk_gate``), so that a failure is a
real trace. The target
fails unless every copy fails with a counterexample. These are deliberate test
bugs, applied only to the copies.

.. list-table:: Deliberate test bugs of ``make formal-planted``
   :header-rows: 1

   * - Row
     - Change in the copy of ``lpt_risk_gate.sv``
     - Task
     - Result
   * - ``limit_off_by_one``
     - the limit check refuses only an excess above 1
     - ``risk_limit`` ``induct``
     - ``a_limit_kept`` fails at step 8
   * - ``overfill_ignored``
     - the limit check ignores an overfill reaching the totals
     - ``risk_limit`` ``induct``
     - ``a_limit_kept`` fails at step 12
   * - ``size_off_by_one``
     - the size check refuses only above ``MAX_SIZE`` + 1
     - ``risk_limit`` ``induct``
     - ``a_size_kept`` fails at step 8
   * - ``collar_off_by_one``
     - the collar test on the high side passes a price half a tick beyond
       ``COLLAR``
     - ``risk_limit`` ``induct``
     - ``a_collar_kept`` fails at step 10
   * - ``release_other_side``
     - a port release takes its quantity off the other side's open total
     - ``risk_limit`` ``induct``
     - ``a_same_totals`` fails at step 11
   * - ``host_release_any_id``
     - a host release acts whatever the counter of its client order ID
     - ``risk_limit`` ``induct``
     - ``a_same_pending`` fails at step 3
   * - ``fill_wrong_sign``
     - a fill moves the position the wrong way
     - ``risk_limit`` ``induct``
     - ``a_same_totals`` fails at step 12
   * - ``entry_in_transmitter_reused``
     - an entry counts as free once it is closed, although its order is
       still in the transmitter
     - ``risk_limit`` ``induct``
     - ``a_entry_free`` fails at step 12
   * - ``order_id_skips``
     - the counter in the order ID runs one ahead of the orders passed
     - ``risk_limit`` ``induct``
     - ``a_order_id_counted`` fails at step 10
   * - ``limit_off_by_one_full_table``
     - as ``limit_off_by_one``
     - ``risk_limit`` ``induct_full_table``
     - ``a_limit_kept`` fails at step 8
   * - ``limit_off_by_one_64_entries``
     - as ``limit_off_by_one``
     - ``risk_gate`` ``limit``
     - ``a_limit_kept`` fails at step 8
   * - ``size_off_by_one_64_entries``
     - as ``size_off_by_one``
     - ``risk_gate`` ``checks``
     - ``a_size_kept`` fails at step 8
   * - ``release_other_side_64_entries``
     - as ``release_other_side``
     - ``risk_gate`` ``state``
     - ``a_same_totals`` fails at step 11

All thirteen copies failed as the table shows in one run of ``make
formal-planted``, two copies at a time, which took 12.1 minutes (11 to 275 s
a copy).

Further rows plant bugs of the fill feature, in copies of
``lpt_est_lane.sv`` for ``est_fill`` and of ``lpt_seq_tracker.sv`` for
``seq_fill``. A ``prove`` task that runs abc pdr is checked with abc bmc3 to
the row's depth, because pdr only proves.

.. list-table:: Deliberate test bugs of the fill proofs
   :header-rows: 1

   * - Row
     - Change in the copy
     - Task
     - Result
   * - ``fill_load_count_ignored``
     - a fill is newer only by its number, whatever the load counts
     - ``est_fill`` ``prove``
     - ``a_fill_decided`` fails at step 5
   * - ``refused_fill_forwarded``
     - the forward register takes the word of a refused fill, so the next
       operation on the row sees the fill's fields
     - ``est_fill`` ``prove``
     - ``a_fill_decided`` fails at step 6
   * - ``refused_fill_written``
     - a refused fill writes its row
     - ``est_fill`` ``prove``
     - ``a_refused_writes_nothing`` fails at step 5
   * - ``refused_fill_added``
     - a refused fill enables its products
     - ``est_fill`` ``prove``
     - ``a_refused_adds_nothing`` fails at step 8
   * - ``fill_integer_order``
     - the check against the stored row takes a fill as newer when its
       number is larger than the row's as an integer
     - ``est_fill`` ``prove``
     - ``a_fill_decided`` fails at step 5
   * - ``fill_forward_integer_order``
     - the forwarded check takes a fill as newer when its number is larger
       than that of the operation ahead as an integer
     - ``est_fill`` ``prove``
     - ``a_fill_decided`` fails at step 5
   * - ``fill_low_falls``
     - the lowest unfilled number after a fill packet is its end, also when
       that lies before the number before
     - ``seq_fill`` ``prove``
     - ``a_update_inside_range`` fails at step 11
   * - ``fill_past_range``
     - the fill span of a packet ends one message past the range
     - ``seq_fill`` ``prove``
     - ``a_fill_inside_range`` fails at step 9
   * - ``range_holds_first_live``
     - an opened range ends at the packet's own number instead of the one
       below
     - ``seq_fill`` ``prove``
     - ``a_opener_in_hand`` fails at step 4
   * - ``gap_integer_order``
     - the header compare takes a packet as a gap when *S* is larger than *E*
       as an integer
     - ``seq_fill`` ``wrap``
     - ``a_skip_reaches_expected`` fails at step 4
   * - ``spec_integer_order``
     - the capture takes *S* + *D* as the expected number only when it is
       larger than *E* as an integer
     - ``seq_fill`` ``wrap``
     - ``a_opener_in_hand`` fails at step 6
   * - ``fill_low_integer_order``
     - the capture of a fill packet takes *S* + *D* as the lowest unfilled
       number only when it is larger than *lo* as an integer
     - ``seq_fill`` ``wrap``
     - ``a_update_inside_range`` fails at step 10
   * - ``fill_passes_integer_order``
     - a fill packet that ends after *lo* closes the range only when *S* +
       *D* is larger than *hi* as an integer
     - ``seq_fill`` ``wrap``
     - ``a_update_inside_range`` fails at step 11

The six ``est_fill`` copies failed as the table shows in one run of ``make
formal-planted`` with ``PLANTED_ONLY`` naming them, two copies at a time,
which took 35 s (10 to 13 s a copy). The seven ``seq_fill`` copies
failed as the table shows in one run of ``make formal-planted`` with
``PLANTED_ONLY`` naming them, two copies at a time, which took 5.4 minutes
(14 to 250 s a copy). The whole target was not run with them.
The step of a result is the cycle after reset in which the assertion first
fails. The target is not part of ``make ci``, because it would add about 12
minutes to the formal step.

A line that is not found exactly once in its file, an error, an undecided run
and a time-out (``PLANTED_TIMEOUT``, 900 s a copy) each fail the target.

Order transmitter
-----------------

An order whose trigger frame was resolved bad before its frame ended is
reported with ``fcs_inverted`` set, and so is an order whose trigger was still
pending. The decision is observed at the unit's boundary as
``report_o.fcs_inverted`` in the cycle of ``report_o.order.req.valid``, which
the order transmitter section defines as the outcome of the frame on
``tx_block_o``. A third assertion, ``a_line_fcs``, checks that definition on
the line: the frame whose Terminate block is on ``tx_block_o`` in the cycle
of the report carries a correct FCS exactly when ``fcs_inverted`` is clear.
The checker descrambles ``tx_block_o``, decodes its blocks and computes the
FCS of every frame from its bytes with a CRC-32 of its own.

The wrapper models the verdict side of the three receive ports. The broadcast
``vbus_i`` is free, with the ID fields and ``good`` zero while their flag is
low, and ``vsb_i`` is the scoreboard that the receive MAC section derives from
those broadcasts, cleared by reset.

The checker follows one order at a time, picked by the free input
``track_i`` when it enters on ``order_i``. It reads the scoreboard of the
entry cycle at each valid trigger's frame ID and then applies every
broadcast, by the rules of the trigger verdicts in the order transmitter
section, independently of the unit. The order is recognized on ``report_o``
by its order ID, and tracking stops at its report or when ``release_o`` names
its entry (a purge). The two assertions use the verdict state up to the cycle
before the report, so a trigger still pending then was pending when the FCS
was decided.

The wrapper assumes what the risk gate guarantees, and the risk gate
proofs assert each of these on ``order_o``, whose ``sent_i`` and
``release_i`` are the transmitter's ``report_o`` and ``release_o`` in
``lpt_top``:

.. list-table::
   :header-rows: 1

   * - Assumed at ``order_i``
     - Asserted on the risk gate
   * - an order arrives only after ``order_room_o`` was set in the cycle
       before
     - ``a_room``
   * - the upper 58 bits of the order ID count the orders since reset, and
       the lower 6 bits are the entry
     - ``a_order_id_counted``
   * - no order takes the entry of an order still in the transmitter, that is
       an order that has arrived on ``order_i`` and whose entry has not yet
       been named by ``report_o`` or ``release_o``
     - ``a_entry_free``, whose entry stays busy until the cycle after its
       report or release

These three are proved by induction in ``risk_limit`` on order tables of
two and 64 entries, with a response queue of two entries and two frame
groups. With the queue of 256 entries and 32 frame groups of the shipped
builds they are bounded (``risk_gate``, 20 steps for ``a_room`` and 13 for
the other two). The register bus is assumed to follow its protocol in both
proofs.

The host can write every register, so lengths, field offsets and enables,
the session values and the host frame settings take any value that the
registers accept, host frames start between orders and patch their fields,
and the session fields of the order frames are patched. The template words
and the host frame buffer are cut out of the unit by the proof script and take
any value in every cycle. Their reset values are therefore never used, and the
proof covers every start value and every write to them. ``kill_i``,
``order_req_valid_i``, ``tod_i``, ``rcv_ptr_i``, the order contents and reset
after the first cycle are free, so the request look-ahead can hold a host
frame back in any cycle or in none.

The unit is proved at its full size. The template length (60 to 128 bytes),
the host frame length (60 to 256 bytes) and ``MAX_FRAME_LEN`` (any 11-bit
value, so up to 247 pad beats) are register values and no parameter of the
RTL reaches them, so none of them was made smaller. Only the contract count
is the reduced build's.

Induction
^^^^^^^^^

The task ``proof`` proves the three assertions unbounded by k-induction
(``smtbmc`` with bitwuzla, 3 steps). Nine strengthening invariants make the
properties inductive. Each is an assertion of the same task, so the induction
step assumes none of them without proving it, and no assumption of the
wrapper names the unit's state. They are computed in
``lpt_order_tx_state_props`` from the checker's state, the ports and the
unit's state. The proof script maps the order queue to registers and connects
the unit's signals to that module after flattening. The module keeps a second
model of its own, built from the ports: the set of entries in the
transmitter, from an order's arrival to its report or release, which the
entry assumption above uses.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Holds in every cycle
   * - ``a_queue_aligned``
     - the queue's read and write pointers equal the verdict slot pointers,
       their difference is the count, the count is at most 4, and it is below
       4 in a cycle after ``order_room_o`` was set
   * - ``a_frame_sequence``
     - the last beat flag of the frame sequencer is set only while it is
       active, and in the cycle of a Terminate beat the sequencer is inactive
       and not ready for the next frame
   * - ``a_entries_distinct``
     - every order in the queue, the order in flight (until its report) and
       a purged order on ``release_o`` has its entry in the set, no two of
       them share an entry, and the queued order and the order in flight carry
       their entries in their low order ID bits
   * - ``a_tracked_placed``
     - while an order is followed it is in exactly one place: in a live queue
       slot with its order ID and entry, in flight with its order ID until
       its report, or on ``release_o`` after a purge
   * - ``a_queued_verdict``
     - the slot's verdict state (pending, bad and the pending frame IDs)
       equals the checker's while the followed order is queued
   * - ``a_flight_verdict``
     - the same for the verdict state of the order in flight
   * - ``a_undecided_quiet``
     - before its FCS decision the followed order has no Terminate beat and
       no report
   * - ``a_decided_poisoned``
     - after its FCS decision the followed order has ``fcs_inverted`` set, or
       no trigger pending or bad in the checker
   * - ``a_line_aligned``
     - the line checker's descrambler state is the encoder's scrambler state
       (but in the first cycle after reset), it sees a frame open exactly
       while the encoder has a beat, and its CRC equals the encoder's before
       every data block and before the FCS block
   * - ``a_bad_trigger_poisons``, ``a_pending_trigger_poisons``,
       ``a_line_fcs``
     - the properties above, at the report

With yices, the induction step of an earlier form of the line check, which
compared the CRC residue of the whole frame, had not finished after 10
minutes, so the task uses bitwuzla.

The ``order_tx`` times of the results table come from the run of ``make -j3
formal`` given there. An earlier run of ``make formal-order_tx`` alone ran
its three tasks side by side in 260 s.

abc pdr was also run on the wrapper before the line check was added,
outside ``make formal``. In 15
minutes it proved six of the invariants (``a_queue_aligned``,
``a_frame_sequence``, ``a_queued_verdict``, ``a_flight_verdict``,
``a_undecided_quiet`` and ``a_decided_poisoned``) and left the two FCS
assertions, ``a_entries_distinct`` and ``a_tracked_placed`` undecided. On
the earlier wrapper, without the invariants and the entry set, it had not
converged after 9 minutes.

Reach
^^^^^

The covers of the tasks ``reach`` and ``reach_long`` show that the
assumptions leave the cases of interest open. In the three host frame
covers, the followed order entered while a host frame was on the port, and
its report carries pad beats, so a trigger verdict came after the template
had ended.

.. list-table::
   :header-rows: 1

   * - Cover
     - Case
     - Reached at
   * - ``c_missing_verdict``
     - report of the followed order with a trigger still pending
     - step 14
   * - ``c_late_bad_behind_host``
     - behind a host frame, a late bad verdict
     - step 25
   * - ``c_late_good_behind_host``
     - behind a host frame, a late good verdict, FCS good
     - step 25
   * - ``c_late_bad_behind_long_host``
     - behind a 256-byte host frame, a late bad verdict
     - step 53

Deliberate test bugs
^^^^^^^^^^^^^^^^^^^^

``make formal-planted-fcs`` (``dv/formal/planted_fcs.py``) applies each bug
below to a copy of one RTL file in ``$(BUILD)/formal/planted_fcs``, never to
the product, and runs the proof's script on the copy as a bounded check of 24
steps of the assertions in the last column alone, with the other assertions
taken out (smtbmc with yices, and with bitwuzla for the encoder, because
yices is slow on the line check). The runs write no trace. The target fails
unless every copy gives a counterexample to one of its assertions, and a
change that builds but leaves its assertions holding for 24 steps fails it
(a changed comment, tried once, was reported as not killed). It is not part
of ``make ci``.

One run of the whole target, on the sources of this document, took 521 s
on the shared machine and killed all six copies, each at step 14: the five
copies of the report flag logic failed ``a_bad_trigger_poisons`` in 42 to
53 s each, and the encoder copy failed ``a_line_fcs`` in 286 s. The task
``proof`` itself, run once outside the target on the copy ``missing_verdict_good``
before the line check was added (with yices), ended undecided with an
induction counterexample to ``a_decided_poisoned``, so its induction step was
not vacuous.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Name
     - File
     - Change
     - Assertions checked, failed one
   * - ``missing_verdict_good``
     - ``lpt_tx_frame.sv``
     - a verdict missing at the maximum frame length no longer inverts the
       FCS (``bad_i || !resolved_i`` becomes ``bad_i``)
     - ``a_bad_trigger_poisons`` and ``a_pending_trigger_poisons``, failed
       ``a_bad_trigger_poisons``
   * - ``start_cycle_verdict_lost``
     - ``lpt_order_tx.sv``
     - the order in flight takes the slot's bad bits before the broadcast of
       its start cycle (``slot_bad`` becomes ``slot_bad_q``)
     - ``a_bad_trigger_poisons`` and ``a_pending_trigger_poisons``, failed
       ``a_bad_trigger_poisons``
   * - ``futures_trigger_ignored``
     - ``lpt_order_tx.sv``
     - a bad trigger on port 2 does not poison (``|flight_bad_q`` becomes
       ``|flight_bad_q[1:0]``)
     - ``a_bad_trigger_poisons`` and ``a_pending_trigger_poisons``, failed
       ``a_bad_trigger_poisons``
   * - ``scoreboard_bad_ignored``
     - ``lpt_order_tx.sv``
     - a trigger already bad in the scoreboard at entry counts as good
     - ``a_bad_trigger_poisons`` and ``a_pending_trigger_poisons``, failed
       ``a_bad_trigger_poisons``
   * - ``reused_id_good``
     - ``lpt_order_tx.sv``
     - a ``start`` of the trigger's frame ID resolves it as good
     - ``a_bad_trigger_poisons`` and ``a_pending_trigger_poisons``, failed
       ``a_bad_trigger_poisons``
   * - ``encoder_inversion_dropped``
     - ``lpt_tx_pcs.sv``
     - the encoder sends a good FCS whatever the inversion input
     - ``a_line_fcs``, failed ``a_line_fcs``

Simulation
^^^^^^^^^^

``lpt_order_tx_state_props`` is bound into ``lpt_order_tx`` of the top-level
testbench only (``lpt_order_tx_state_bind.sv``), where it also asserts the
entry rule as ``a_entry_free``. The order transmitter testbench gives its
orders random entries whatever is in flight, so it binds
``lpt_order_tx_props`` alone.

Before the line check was added, every run of ``make tb-test`` (all 141 rows of the list at that time)
and of ``make tb-test-random`` (141 runs) passed with both checkers bound,
and a copy of the state checker with an assertion that fails at the report
of a followed order failed ``orders_directed``, so the bound checker follows
orders to their reports in simulation. Verilator read the top-level
testbench with the new bind without an error (``--lint-only`` with the file
lists of the coverage build). With the line check, 34 runs of ``make
tb-test`` with the rows ``orders_*`` (17 runs, host frame rows included),
``trading_*`` (7), ``session_release_race``, ``session_kill_judgment`` and
``reset_mid_traffic`` (two runs each), ``review_cr2_kill_bound``,
``review_cr5_release_reused_entry``, ``review_rr2_id_reuse`` and
``review_rr4_host_start`` passed, and then every run of ``make tb-test``
(141 rows) and of ``make test-order-tx`` (5 runs of 35 tests) passed. The
coverage images of the top-level testbench bind both checkers through the
same file list, and their 54 runs in ``make coverage`` passed, where any
assertion report fails a run.

Response queue
--------------

The response queue of the risk gate (``lpt_resp_queue``) releases the
responses it takes in the order it took them, each exactly once, and never
before its frame's verdict. The checker counts the responses taken
(``resp_i.valid`` without ``lost_o``) and not yet released on ``head_o``, and
follows one response at a time, picked by the free input ``track_i`` when it
is taken. It notes how many responses are ahead of it and the verdict of its
frame, read from the scoreboard in the capture cycle and then updated by every
broadcast. The queue pops a response two cycles before it appears on
``head_o``, so the checker keeps the verdict of the last two cycles.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Holds
   * - ``a_no_extra``
     - ``head_o.valid`` only while a taken response is still out
   * - ``a_in_order``
     - the followed response leaves after exactly the responses taken before
       it, with its kind, frame ID, order ID, price, size and leaves unchanged
   * - ``a_resolved``
     - its frame was resolved when the queue popped it
   * - ``a_same_verdict``
     - ``head_bad_o`` is set exactly when that verdict was bad
   * - ``a_progress``
     - once every response ahead of it has left and its frame is resolved, it
       leaves within two cycles

Together they state that nothing is lost, duplicated or reordered between
capture and release, apart from the responses reported on ``lost_o``, and
that a response waits for its verdict. The risk gate takes a response into
its order table only in its judging cycle, and ``lpt_risk_resp_props`` asserts
that ``applied_o`` (a fill or close taking effect) and an applied or overfill
outcome on ``resp_rec_o`` come only from a head response whose
``head_bad_o`` was clear. That proof (``record``) leaves the queue's outputs
free, so it holds for any response the queue releases.

The wrapper builds the scoreboard from the broadcasts as the receive MAC
does, with the ID fields and ``good`` zero while their flag is low. Two
assumptions describe the MAC. A verdict (``done``) is broadcast only for a
frame that is pending. A response never names a frame whose ``start`` is
broadcast in its capture cycle, because a response comes from the payload of
a frame that started earlier and the MAC gives an ID to a new frame only 16
frames later. Without the second one the queue puts such a response into the
group of the earlier frame with the same ID, which can only happen in the
proof.

The unbounded proof (``queue``, abc pdr) uses a queue of two entries and two
frame groups (``Depth`` and ``NumFrameGroups`` set to 2). The queue stores the
order ID, price, size and leaves without looking at them, so one bit of each
tells responses apart as well as all of them, and the proof holds the other
bits at zero. Run with ``sby`` on a copy of the file outside any make target, pdr with four
entries had not converged after 15 minutes with the bits held so, nor after
7 minutes with every bit free. The task ``queue_wide`` checks the same assertions with four
entries, four groups and every bit free for 10 steps, which holds a full queue
(first at step 5) and its first release. The cover ``c_out_after_full`` of the
task ``reach`` releases the followed response after the two-entry queue was
full at step 6. On a copy of the queue whose ``head_o.frame_id`` has its
lowest bit inverted, ``queue_wide`` fails ``a_in_order`` at step 4.

Response stream and session segments
------------------------------------

The port 2 decoder stops its response stream (cause 7, ``RESP_STATE.STOPPED``)
when a segment is captured while an earlier capture still waits for its
verdict, and the order session asserts that no segment header arrives while
it follows a segment without a verdict. The proofs of ``resp_reach.sby`` show
that neither can happen, whatever bytes, block types, sync headers, link
status, verdict flags and register writes reach the receive MAC of port 2,
and whatever the host writes to the parser, the decoder and the session.

The chain has four links. The MAC is proved with its inputs free and
``MAX_FRAME_LENGTH`` free in every cycle. The parser of port 2 is proved with
its input beats constrained to the frame structure that the MAC guarantees,
and its session registers and register bus free. The decoder's response unit
(``lpt_feed_resp``) and the session (``lpt_tcp_session``) are proved with
inputs constrained to the MAC's guarantees delayed by the parser's one cycle
and to the parser's guarantees, and every other input free (``RESP_RESET``,
templates, lost responses, pointer writes). A beat is late when it is beat 6
or later of its frame (frame byte 48 on). The MAC gives a frame an ID of its
own only once it passes 40 bytes, so only such a frame has late beats.

Every wrapper follows the frames it sees with one shared module
(``lpt_frame_monitor_formal``). It rebuilds the pending bits from the
broadcast, and tracks the beat index, the frame ID, the late beats, the
verdict of the last frame with a late ``eof`` beat, and whether a payload or
a segment header was seen in the frame. The parser wrapper uses two of them,
one on ``beat_i`` and one on ``pbeat_o``. The assertions and assumptions stay
in the wrappers.

.. list-table:: Guarantees and where they are assumed
   :header-rows: 1

   * - Proved on
     - Assertion
     - Holds
     - Assumed by
   * - MAC
     - ``a_scoreboard``
     - the pending bits of ``vsb_o`` follow ``start`` and ``done`` of
       ``vbus_o``
     - decoder, session
   * - MAC
     - ``a_sof_starts``, ``a_start_has_sof``
     - a ``start`` is broadcast exactly in the cycle of a ``sof`` beat, with
       its frame ID
     - decoder, session
   * - MAC
     - ``a_frame_opens``, ``a_frame_closes``, ``a_same_frame``,
       ``a_whole_beats``
     - beats come only between a ``sof`` and an ``eof`` beat, a ``sof`` beat
       only after an ``eof`` beat, every beat of a frame carries its frame ID,
       and every beat but the ``eof`` beat has all lanes
     - parser, decoder, session
   * - MAC
     - ``a_verdict_in_time``, ``a_no_early_verdict``
     - a frame whose ``eof`` beat is late has its ``done`` within 5 cycles
       after that beat and not in its cycle
     - decoder, session (within 6 cycles)
   * - MAC
     - ``a_body_pending``, ``a_body_open``, ``a_body_open_next``
     - in the cycle of a beat after the ``sof`` beat and in the cycle after
       it, the frame is pending and its ``done`` is not broadcast
     - session
   * - MAC
     - ``a_no_reuse``
     - no ``start`` of a frame ID within 8 cycles after a late beat with that
       ID
     - decoder, session (within 6 cycles)
   * - parser
     - ``a_beat_delay``
     - ``pbeat_o`` repeats ``valid``, ``sof``, ``eof`` and the frame ID of
       ``beat_i`` one cycle later
     - decoder, session
   * - parser
     - ``a_payload_late``, ``a_one_payload``
     - a TCP payload beat is late, and a frame has at most one ``pay_first``
       beat
     - decoder
   * - parser
     - ``a_header_beat``
     - ``segment_o`` comes at most once a frame, with a late beat of the same
       frame on ``pbeat_o``
     - session

The decoder proof asserts ``a_never_stopped``, that ``STOPPED`` is never set.
A held capture waits for a frame that has late beats, so its ``done`` or a
``start`` of its ID comes within 6 cycles of its ``eof`` beat. The next segment's first payload beat is a late beat of
a later frame, at least 7 cycles after that ``eof`` beat, so the held capture
is resolved before the next capture. The session proof asserts
``a_one_segment``, the RTL assertion of the same name, on the session's
``pending_q``, which the script connects to the wrapper after flattening. It
also covers ``a_verdict_after_header``, whose verdict needs ``pending_q``.

The cover ``c_held_again`` of ``decoder_reach`` holds a capture, resolves it
and holds a second one, so the decoder's assumptions leave held captures
possible, and ``c_second_segment`` of ``session_reach`` gives the session a
second segment header while it is not halted. With the verdict-time assumption removed from a copy of the
wrappers, ``decoder`` fails ``a_never_stopped`` at step 30 and ``session``
fails ``a_one_segment`` at step 26. These traces come from pdr and are not the
shortest. A bounded check of 24 steps (smtbmc yices) on the same copy fails
them at steps 20 and 15.

The wiring between the units was read, not proved: ``lpt_top`` connects the
MAC's ``beat_o``, ``vbus_o`` and ``vsb_o``, the parser's ``pbeat_o`` and
``segment_o`` and the session without logic between them, and
``lpt_feed_decoder`` passes ``pbeat_i``, ``vbus_i`` and ``vsb_i`` unchanged
to ``lpt_feed_resp``. The parser proof reads ``lpt_hdr_parser.sv``,
``lpt_hdr_tcp.sv`` and ``lpt_hdr_groups.sv``, with the group table's answers
left free, so its file list follows any change of the parser's files.

Feed decoder fill ranges
------------------------

``seq_fill.sby`` proves two properties of the gap fill of section "Feed lines
and gap fill" of the feed decoder: no sequence number of a channel is
delivered twice between the channel's sequence loads and the bad verdicts
that restore it, and an open range lies wholly before the channel's expected
number and never grows. The proof holds ``lpt_seq_tracker`` and
``lpt_feed_faults``, which keeps the fill ranges beside the faults that close
them, wired to each other as in ``lpt_feed_decoder``. The wrapper
``lpt_seq_fill_formal`` stands in for the framer and the extraction stage and
drives the packets.

A channel's numbers run on from 2^64 - 1 to 0, and the checkers order two
numbers modulo 2^64 as the tracker does: *a* lies before *b* when (*a* - *b*)
modulo 2^64 is 2^63 or more. Every comparison of a delivered number, a range
bound or an expected number in the tables below is made in this order, so a
range, a packet and a gap can each span 2^64 - 1. The checkers keep their
own copy of the rule and do not call ``seq_after`` of the package. The task
``prove`` drives numbers near 0 and the task ``wrap`` numbers that pass
2^64 - 1, with the same assertions.

.. list-table:: Assertions of the decoder fill proof
   :header-rows: 1

   * - Assertion
     - Holds
   * - ``a_one_record_per_number``
     - a channel and sequence number that were delivered are not delivered
       again before a sequence load of the channel or a bad verdict that
       restores it (held or at capture)
   * - ``a_range_below_expected``
     - the highest number of an open range lies before the channel's
       speculative expected number, except while the packet that opened it
       has not been captured
   * - ``a_range_in_order``
     - an open range has its lowest unfilled number at or before its highest
   * - ``a_range_never_grows``
     - in consecutive cycles of an open range, the highest number stays and
       the lowest unfilled number does not move back

Induction needs invariants beside these. Each but the last row is an
assertion of the wrapper and a concurrent assertion of the same name (with
``p_`` for ``a_``) in ``lpt_seq_range_props`` or ``lpt_seq_record_props``. The packet in hand is
the packet from its first beat (``first_i``) to its capture, which the
checker follows on its own.

.. list-table:: Invariants of the decoder fill proof
   :header-rows: 1

   * - Assertion
     - Holds
   * - ``a_range_below_packet``
     - an open range of the packet's channel that the packet did not open
       lies before the packet's copy of the expected number
   * - ``a_range_as_read``
     - such a range keeps the lowest and highest number and the line that the
       packet read at its first beat
   * - ``a_opener_in_hand``
     - the packet that opened a range is the packet in hand, it is not a fill
       packet, the range is [*E*, *S* - 1] of that packet, and its end, sum
       and capture carry *S* or a number after it
   * - ``a_skip_reaches_expected``
     - after the compare, the first live message *S* + *K* is at or after the
       packet's copy of *E*, unless *K* = *N*
   * - ``a_fill_inside_range``
     - the fill span of a fill packet starts at the range's lowest number read
       at the first beat, is no longer than that range and ends at or before
       the packet's copy of *E*, the range read is in order, and a packet that
       fills nothing has an empty span
   * - ``a_update_inside_range``
     - the capture of a fill packet moves the lowest number on, and keeps it
       at or before the highest unless the range closes filled
   * - ``a_packet_spacing``
     - no first beat in the three cycles from a packet end to its capture
   * - ``a_settled_below_expected``
     - a followed number lies before the expected number of its channel from
       its own capture on
   * - ``a_settled_below_packet``
     - it lies before the copy of the expected number of a packet in hand of
       its channel
   * - ``a_settled_outside_range``
     - it lies outside the open range of its channel
   * - ``a_settled_outside_span``
     - it lies outside the range that a packet in hand of its channel read at
       its first beat, while that packet fills or the range stays open
   * - ``a_open_without_fault``, ``a_skip_bound``
     - the RTL assertions of the same names (``a_skip_bound`` with
       ``a_fill_order``), which the proof reads without assertions

The wrapper adds invariants of its own packet model and of the small size
(``a_model_*``): the checker's packet in hand matches the wrapper's framing
and end stages, the compared number, count and channel are the packet's,
only channels 0 and 1 leave reset, and every number of theirs lies less than
64 after the base *B* given below and a packet's own number less than 32
after it. These hold of the wrapper only and have no counterpart in
simulation. No relation between the committed and the speculative copy is
needed, and none holds in general: a good capture in the cycle in which the
held capture before it is applied as bad (displaced) commits its value while
the restore puts the older committed value into the speculative copy, so the
committed copy can lie after the speculative one.

The records are modelled from the tracker's decision. Message *i* of a
packet counts as delivered when *i* is below the packet's done count and at
or above the skip count (``skip_o``) or inside the fill span (``fill_first_o``
up to ``fill_end_o``), which is how ``lpt_feed_extract`` takes those counts.
The extraction stage also drops a fill record once the range has closed, so
the model can count a fill that is never sent, which makes the check
stricter and not weaker. In the capture cycle, three cycles after the
packet's end, the message picked by the free input ``pick_i`` is handed to
``lpt_seq_record_props``, which follows one delivered number at a time,
picked by ``track_i``. A delivery whose own frame is restored in its capture
cycle is not followed. The extraction stage itself, and that its records
carry the numbers of this model, are not part of the proof.

The wrapper assumes:

* reset in the first cycle;
* one packet at a time, its first beat at least three cycles after the end
  of the packet before, so that the capture of that packet has written the
  expected number. The engine puts at least six beats of Ethernet, IPv4 and
  UDP headers there, which is argued and not proved. ``p_packet_spacing``
  checks it in every simulation that binds the checker;
* the header done once, at least one cycle after the first beat, and the end
  in the cycle of the header or later, or without a header. The header is
  whole at the end exactly when it was done, as the framer flags it;
* the sequence number, count, channel and frame ID constant over a packet,
  and a done count no larger than the count;
* a sequence load only while no packet is open, the tracker is idle and no
  first beat is in the cycle, which the register unit keeps by loading only
  while the decoder is idle.

Every other input is free in every cycle: the number of each packet within
the small size below, the verdict broadcast and scoreboard, the window, the
line of each packet, the link state, a malformed finding on either channel
and the host's fault clear. In ``wrap`` a packet numbered before 2^64 can
therefore arrive after its channel's expected number has passed 2^64 - 1,
from either line, while a range is open or none is. The masks are not
written and the response stream's inputs are zero, as on port 0.

The proof is made at a small size. Only channels 0 and 1 carry packets,
loads, findings and clears, so the state of the other 14 channels stays at
reset. Sequence numbers and loaded values are *B* + *x* modulo 2^64 for *x*
below 32, where the base *B* is 0 in ``prove`` and ``reach`` and 2^64 - 16 in
``wrap`` and ``wrap_reach`` (parameter ``BelowWrap``). Counts are 0 to 3 and
the window is 0 to 31 cycles. After reset the expected number is 0, which
lies past 2^64 - 1 for *B* = 2^64 - 16, so in ``wrap`` a channel expects a
number before 2^64 only after a sequence load. The gap too long (cause 4)
cannot occur at this size, and a one-beat packet, which has no header and
decodes nothing, is not driven.

No two numbers of the proof lie 2^63 apart. By the rule, a packet exactly
2^63 after *E* is a gap whose capture leaves *E* where it was, so a copy of it
is decoded again and ``a_one_record_per_number`` does not hold for it. A
bounded run of ``prove`` on a copy of the wrapper that adds 2^63 to a
packet's number on a free input, with the invariants removed, fails
``a_one_record_per_number`` at step 10 in this way. A delivered number also
stops lying before *E* once *E* moves on from a number 2^63 before it, so the
settled checks hold only while the numbers of a channel stay less than 2^63
apart.

``wrap_reach`` reaches the covers of ``reach`` and those below. In them a
number before 2^64 is one of 2^64 - 16 to 2^64 - 1, and a number past
2^64 - 1 is one of 0 to 47. ``reach`` has no numbers past 2^64 - 1, so it
leaves them out.

.. list-table:: Covers of ``wrap_reach``
   :header-rows: 1

   * - Cover
     - Reached
   * - ``c_wrap_record``
     - a record numbered past 2^64 - 1 from a packet that starts before 2^64
   * - ``c_wrap_filled``
     - a range whose lowest unfilled number lies before 2^64 closes filled by
       a packet whose numbers pass 2^64 - 1
   * - ``c_wrap_copy_skipped``
     - a packet of at least one message on line B, numbered before 2^64, is
       skipped whole while its channel's copy of *E* lies past 2^64 - 1, and
       it holds a followed number that was delivered and settled before
   * - ``c_wrap_open_filled``
     - a range that lies before 2^64 closes filled by a packet of the other
       line while its channel's expected number lies past 2^64 - 1
   * - ``c_wrap_gap``
     - a packet of at least one message, with *E* before 2^64 and *S* - 1
       past 2^64 - 1, is taken as a sequence gap with a fault and no range
   * - ``c_wrap_gap_range``
     - such a gap opens a range that spans 2^64 - 1

The checkers also run in simulation. ``lpt_seq_range_props`` is bound to
``lpt_seq_tracker`` (``dv/formal/lpt_seq_range_bind.sv``) and
``lpt_seq_record_props`` to ``lpt_feed_decoder``
(``dv/formal/lpt_seq_record_bind.sv``), where it takes the records on
``trig_o`` and follows each one for 100,000 cycles, so that one test checks
many numbers. The record checker reads the tracker's capture, the packet's
copy of *E* and its range through the binding. A record reaches ``trig_o``
before its packet's capture, so a followed number settles at the first capture
of its channel after the record, which is its own packet's capture. Both are
in the top-level and the decoder testbenches. The decoder testbench drives
packets closer than the ports can (``seqclose``), so its file list defines
``LPT_SEQ_UNSPACED``. That turns ``p_packet_spacing`` off, and the invariants
too from the first packet that starts before the capture of the one before,
while the four properties of the proof stay checked. With the checkers as
they are now, every run of ``make test-feed-decoder`` (21 tests, two seeds,
two starts) passed, and so did the 30 top-level rows ``ab_*`` (``ab_random``
with three seeds), ``seq_wrap_*`` and ``orders_gap`` of ``make tb-test``,
without a report of a checker. The other top-level rows were not run with
them. On commit
2e07a1a, whose checkers compared numbers as plain 64-bit values, ``make
tb-test`` ran the 217 rows of its test list: 211 passed and the six rows
marked ``known`` failed as listed in the known issues, none of them on a
checker of this section. Copies of the checkers with
``p_range_below_expected`` and ``p_settled_below_expected`` inverted reported
in the ``fill`` and ``seq`` tests of the decoder testbench, which shows that
the bound checkers run. Earlier, on a copy of the RTL in which a duplicate
packet is decoded whole (``skip_d`` of the duplicate case set to zero),
``ab_fill_basic`` failed, with two reports of ``p_one_record_per_number``
among the testbench's own errors.

The ``seq_fill`` rows of ``dv/formal/planted/planted.csv`` run their task as a
bounded check of 18 steps and fail it as the table of deliberate test bugs
shows. Each fails an invariant before the property it breaks. The four rows
named ``*_integer_order`` each put back an integer compare of two sequence
numbers in the copy of the tracker. They run ``wrap``, because in ``prove`` no
number passes 2^64 - 1 and the two orders agree. Of the copy
``gap_integer_order``, a bounded run of ``wrap`` without the invariants fails
``a_one_record_per_number`` at step 10. After reset a packet numbered
2^64 - 9 is taken as a gap and delivered, and a copy from 2^64 - 10 is again
taken as a gap and delivers 2^64 - 9 a second time.

Estimator fill refusal
----------------------

``est_fill.sby`` proves on one lane of the estimator that a refused fill
changes no price row and no accumulator, as section "Fill records" of the
index estimator gives it. The lane is built with ``TwoRowCfg`` of
``lpt_est_fill_formal_pkg`` (one index of two constituents, so two price
rows, and two slots). The checker ``lpt_est_fill_props`` is bound into
``lpt_est_lane`` (``dv/formal/lpt_est_fill_bind.sv``) and read with it, and
the wrapper ``lpt_est_fill_formal`` takes its outputs, which the script
connects after flattening.

The checker keeps every price row as the lane's writes to the price arrays
left it, and takes a row into account once it has been written. A feed update
is followed from ``slot_i`` to stage 3, where the checker decides by the rule
of the specification whether a fill record of a constituent is refused: the
row's load count equals the record's and the record's number does not lie
after the row's. The checker writes that order as (number - row) modulo 2^64
between 1 and 2^63, apart from the RTL's form, the top bit of
(row - number).

.. list-table:: Assertions of the estimator fill proof
   :header-rows: 1

   * - Assertion
     - Holds
   * - ``a_refused_writes_nothing``
     - a refused fill writes neither the price arrays nor the fresh flag
   * - ``a_refused_adds_nothing``
     - three cycles after a refused fill, the lane's products carry no enable,
       no touched index and no fill update, so no accumulator changes
   * - ``a_fill_decided``
     - the lane applies or refuses every fill record of a constituent as the
       rule gives (``fill_applied_o`` and ``fill_refused_o``)
   * - ``a_row_as_left``
     - every operation in stage 3 sees the price, tag, number and load count
       of its row as the earlier operations left it, so a refused fill is
       never forwarded to the operation behind it

The multipliers, the slot record table and the weight tables are cut out
and their outputs left free, because the properties read none of them. A read
of a row in the cycle of its write gives x, as in the macros, and is left
free. The wrapper starts in reset, keeps a host operation unchanged until the
lane takes it and clears the tables only while no operation is in the lane.
Everything else is free. The tasks ``prove`` and ``reach`` narrow the numbers
to 3 free low bits, sign-extended to bit 62 under a free bit 63, so that they
lie on both sides of 2^64 - 1 and of 2^63 - 1, the load counts to 2 and the
prices and host values to 2 bits, and the wrapper sets the other bits of the
load counts and prices to zero so that synthesis drops them.
The task ``wide`` leaves every bit free and is bounded.

The checker also runs in the estimator's testbench and the top-level
testbench. With it bound, ``make test-index-est INDEX_EST_ONLY=fills`` (four
builds) passed. On a copy of the RTL with the test bug
``refused_fill_forwarded`` below, every build of that test failed, with all
four assertions of the checker reporting.

Second order port and session failover
---------------------------------------

The failover feature adds proofs in three places: the risk gate with both
sessions, each transmitter with a failure input, and two transmitters side by
side, and the failover unit has a proof of its own.

Risk gate with both sessions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With two order sessions the checker takes both elements of ``release_i``,
``sent_i`` and ``resp_rec_o``. An order on ``order_o`` also records its
session, and ``fo_i.fail`` bit *s* in a cycle flags every entry of session *s*
that is open in that cycle as an orphan. A record changes state when its
outcome is 0 or 1 and ``not_applied`` is clear, or when its outcome is 7 or 8
(host fill, host close), and both records of a cycle are applied at the same
edge. The new assertions are ``a_routed`` (``order_o.session`` is
``fo_i.active`` of the check cycle), ``a_records_legal`` (a record that
changed state names an entry of its own session, an orphan for outcomes 7 and
8 and not one for outcomes 0 and 1, and the two records of a cycle name
different entries) and ``a_same_sessions`` (session and orphan flag of every
open entry), and ``a_room`` now reads the room of the active port.

The task ``failover`` of ``risk_limit.sby`` proves every assertion of the
risk gate section with ``fo_i``, ``resp1_i``, ``release_i[1]`` and
``sent_i[1]`` free, on ``SmallTableCfg`` by k-induction of depth 3 (smtbmc
bitwuzla), while the other tasks keep them idle. ``reach_failover`` (18 steps)
reaches a response to an orphan, a host fill, fills of both queues in one
cycle and an order on session 1 after a response to an orphan. In
``resp_queue.sby`` the queue properties follow the not-applied tag and the
host slot, and the record task adds ``a_tagged_kept`` and ``a_orphan_kept``.

The record task of ``resp_queue.sby`` did not see the unit's queue head in
release 1.1: its cut point matched no object and its connections to the
unit's nets resolved to constants, so its deliberate test bugs passed there.
Its cut point and connections are now fixed, and the task passes on the
design. The rule that a failing session's responses captured before its down
cycle still act on the entries it orphaned adds ``a_early_bounded`` and a
cover of such a fill. The checker keeps each queue's early count from the
ports and proves it equal to the gate's in the failover task of
``risk_limit.sby`` (``a_same_early``), and ``a_records_legal`` lets a venue
response change an orphan only when the response is early and the entry
carries its early mark. The checker takes whether a response was lost at
capture from the queue itself, whose capture rule ``resp_queue.sby`` proves.
The three deliberate test bugs of the early count (ignored, short and frozen)
fail their proof, ignoring it at step 14 and the other two at steps 4 and 5,
and the earlier early-mark rows still fail theirs. Of the deliberate test bugs
added for the feature, 13 of the first 16 failed their proof in the run
before that rule, and the 8 rows run again after it (its 3 new rows and 5
edited or earlier rows) failed theirs. A host fill applied to a live order
was not shown to fail (its run was stopped at 14 steps after 1,500 s), and
the other risk rows were not run again on the final RTL.

Transmitter failure input
^^^^^^^^^^^^^^^^^^^^^^^^^

``order_tx.sby`` has a task ``failover`` that checks, to 40 steps (bounded),
that no order starts on a port whose session is down after its down cycle and
that an order whose start block was encoded at or before the down cycle
leaves with an inverted FCS. ``failover_reach`` reaches a poisoned and a
purged order. The existing induction and reach tasks keep their results.

Two transmitters
^^^^^^^^^^^^^^^^

``two_port.sby`` proves, on two whole transmitters of ``ReducedCfg``
(sessions 0 and 1, queues of four), that every passed order ends exactly once
on its own session's port or is purged, that no order starts while its
session's ``down`` is set, and that an order whose start block is encoded in or
before its session's down cycle, with its first FCS block encoded in that
cycle or later, leaves with an inverted FCS and is reported poisoned. The task
``prove`` is unbounded (abc pdr, 11 assertions). ``prove_once`` proves
``a_one_outcome`` by k-induction of depth 3 (smtbmc yices), assuming the
assertions that ``prove`` proves. ``reach`` covers five cases to 16 steps. The
assumptions are reset in the first cycle, the failover unit's rules for
``fo_state_t``, the risk gate's room and active-session rule, the register bus
protocol and the form of the verdict broadcast. Kill, requests, verdicts,
register writes, the template and the host buffers are free, and one chosen
order is followed (it takes entry 32). The same properties run as concurrent
assertions in the top-level testbench (``lpt_two_port_bind``).

.. list-table:: Deliberate test bugs of the two-transmitter proof
   :header-rows: 1

   * - Row
     - Fault
     - Fails
   * - ``two_port_push_any_session``
     - a transmitter takes the orders of both sessions
     - ``a_own_port``
   * - ``two_port_kill_repeats_report``
     - a kill purge reports the order a second time
     - ``a_end_placed``
   * - ``two_port_start_while_down``
     - an order starts while its session is down
     - ``a_no_start_down``
   * - ``two_port_start_cycle_not_poisoned``
     - an order whose start block is encoded in the down cycle is not
       poisoned (the case of the design review's FO-6)
     - ``a_fail_fcs``

Neither the failover unit nor the risk gate is in the two-transmitter proof,
so their own keeping of the ``fo_state_t`` rules and the room rule is not
proved there. Its FCS check is made at the transmitter's invert decision, and
the link to ``tx_block_o`` rests on the single-transmitter line check. That
every order eventually ends is not proved, only that it is held until it ends
and ends at most once.

Failover unit
^^^^^^^^^^^^^

``failover.sby`` proves the decisions of ``lpt_failover`` as built, with its
eight-entry event queue. Both failure inputs (with any cause), ``link_up_i``
and the register bus are free in every cycle, and reset is free after the
first cycle, which is in reset. The bus needs no protocol, because the unit
takes a write from the request of its ``ack`` cycle. The checker
``lpt_failover_props`` builds a model of the session states, the failover
halt, ``CONTROL.enable`` and the pending command from the unit's ports, by
the rules of the Session failover description (its Cycles, States, Host
commands and Events sections). It also follows one event at a time, chosen
freely by the proof, from its decision cycle to ``event_o``. The proof script
connects the unit's session states, halt and event queue to the checker,
which compares them with the model.

An order that passes the risk gate in cycle *p* takes ``fo_o.active`` of its
check cycle *p* - 1 (``a_routed`` of the risk gate proof), and the checker
takes that value as the route of the order.

.. list-table:: Assertions of the failover unit proof
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_one_active``
     - at most one session is active, it is the one ``fo_o.active`` names,
       and when no session is active the failover halt is set, so with
       failover enabled and the halt clear exactly the named session is
       active
   * - ``a_active_moves``
     - ``fo_o.active`` changes only in the cycle after a failover or a taken
       ``SWITCH`` (which includes a failback), and then names the new session
   * - ``a_failover``
     - after a failover in cycle *d* the standby session is active and the
       failed one is down from *d* + 1, with the halt unchanged
   * - ``a_route``
     - an order that passes in cycle *d* + 1 goes to the old session and one
       that passes in *d* + 2 to the new one (K = 2), and the same with *m*
       for a taken ``SWITCH``
   * - ``a_no_standby``
     - a failure of the active session with no standby, or of both sessions,
       sets the halt and leaves ``fo_o.active`` unchanged
   * - ``a_standby_fail``
     - a failure of the standby session alone puts it down and changes
       nothing else
   * - ``a_fo``
     - every field of ``fo_o`` matches the model, so ``fail[s]`` is set
       exactly in the down cycle of a taken failure and ``down[s]`` while
       session *s* is down with failover enabled
   * - ``a_down``
     - a failed session is down from *d* + 1, ``fo_o.fail[s]`` is never set
       while session *s* is down, and a down session leaves that state only
       by a taken ``STANDBY``
   * - ``a_refused``
     - a command refused for reasons 1 to 4 changes no state, the halt or
       ``fo_o.active``
   * - ``a_disabled``
     - with failover disabled ``fail``, ``down`` and ``halt`` are 0, and in a
       cycle without a command nothing changes and no event enters the queue
   * - ``a_event``
     - ``event_o.valid`` is set exactly in the cycles the model has an event
       to send, with source 16, and a followed event leaves with its code and
       data in its place in the queue
   * - ``a_status``
     - a read of ``STATUS`` is acknowledged in the cycle after its request
       and returns the states, ``active``, the halt, the stored causes and
       ``link_up`` of the request cycle
   * - ``a_same_state``, ``a_queue``
     - the unit's session states, halt, stored causes, queue level and
       pointers match the model, and a followed event is stored at its place
   * - ``a_reset``
     - ``fo_o`` is zero and ``event_o.valid`` low in reset

A refused command with reason 5 gives its event, and the failure of its cycle
acts as without it, which ``a_same_state`` checks. Because every event of a
decision cycle can be followed, ``a_event`` and ``a_queue`` together check that
each event of the Events section is queued once per occurrence, in its order,
and dropped only when the queue is full. The reach task covers a failover to
each session, a failure with no standby, both sessions failing together, a
second ``SWITCH``, refusals for reasons 5 and 3, a dropped event and a
delivered ``EvFailover``.

``make formal-failover`` passed both tasks, which ran side by side, in 9 s
beside other jobs of the machine.

.. list-table::
   :header-rows: 1

   * - Target and task
     - Assertions
     - Size
     - Engine
     - Kind
     - Time
     - Result
   * - ``formal-failover`` ``prove``
     - the assertions above
     - the unit as built, every input free
     - smtbmc yices
     - k-induction, depth 3
     - 7 s
     - proved
   * - ``formal-failover`` ``reach``
     - the nine covers above
     - the same
     - smtbmc yices
     - bounded, 16 steps
     - 4 s
     - each reached, at steps 3 to 15

The same checks run as concurrent assertions wherever the unit is built
(``lpt_failover_bind``), with the first event of each cycle followed. With the
checker bound, the 16 runs of the ``fo_`` rows of the top-level test list
passed, and so did the 18 tests of the failover unit testbench, whose file
list names the checker and its binding. On a copy of the RTL with the
test bug ``fo_route_one_cycle_early`` below, 5 of the 18 unit tests failed on
``p_route``, ``p_fo``, ``p_active_moves``, ``p_one_active`` and
``p_disabled``, and both top-level rows ``fo_timeout`` and ``fo_host_switch``
failed on the first four.

.. list-table:: Deliberate test bugs of the failover unit proof
   :header-rows: 1

   * - Row
     - Fault
     - Fails
   * - ``fo_route_one_cycle_early``
     - ``fo_o.active`` names the new session in cycle *d*, so K = 1
     - ``a_active_moves``, step 5
   * - ``fo_standby_not_made_active``
     - in a failover the standby session stays standby while ``active``
       names it
     - ``a_failover``, step 6
   * - ``fo_session0_needs_port3_link``
     - a failover to session 0 also waits for port 3's link
     - ``a_active_moves``, step 8
   * - ``fo_refused_switch_moves``
     - a ``SWITCH`` refused for port 3's link still moves ``active``
     - ``a_active_moves``, step 6
   * - ``fo_failed_while_down``
     - a failure of a down session is taken again
     - ``a_down``, step 3
   * - ``fo_failed_while_disabled``
     - a failure is taken with failover disabled
     - ``a_reset``, step 0
   * - ``fo_failover_event_swapped``
     - ``EvFailover`` gives the two sessions the other way round
     - ``a_queue``, step 6
   * - ``fo_event_dropped_early``
     - the event queue drops events with one entry still free
     - ``a_queue``, step 14
   * - ``fo_status_cause_lost``
     - a session that goes down does not store its cause
     - ``a_same_state``, step 4

Each row runs the ``prove`` task as a bounded check of 12 steps (20 for
``fo_event_dropped_early``, whose first drop needs a fuller queue) through the
script of ``make formal-planted``. The nine rows were run alone with its
``--only`` option and each failed (71 s in all with two jobs), and the table
gives the first assertion that failed and its step.

Of the registers only ``STATUS`` is in the proof. The counters,
``EVENTS_DROPPED``, reads of the other registers and ``err`` are left to
the unit testbench. The failure inputs are free, so the proof
includes failures in consecutive cycles and causes that no session unit
gives. That a failure with failover disabled reaches only the session halt
is a connection in ``lpt_top`` (the risk gate sees the session halts only
while ``fo_o.enable`` is clear), which was read and not proved. With this
proof the ``fo_state_t`` rules that the two-transmitter proof assumes hold
for the unit, as ``a_fo``, ``a_down``, ``a_disabled`` and ``a_reset`` give
them.

Coverage
--------

Line and branch coverage of every unit, and the cover points of the test
plan, are measured by ``make coverage``, as the coverage section of the test
plan describes. The feed decoder's share comes from its own testbench, run in
Verilator on every test and seed of the decoder's list
(``test-feed-decoder-verilator``) and merged with the other runs before the
report.

Limitations
-----------

* The risk gate proofs with the response queue of the shipped builds (256
  entries, 32 frame groups) are bounded, and their depths are those of the
  results table. There they reach only the first three orders.
* The risk gate induction holds for two contracts, an order table of two or
  64 entries and a response queue of two entries and two frame groups. A
  full table, the reuse of an entry, each kind of close, a host release and a
  purge after a kill are reached on the two-entry build only.
* The unbounded response queue proof has two entries, two frame groups and
  one bit of each stored field. Four entries with every bit free are checked
  for 10 steps only.
* The lookup proof leaves the bank read data free, so it says nothing about
  which slot is returned.
* The order transmitter's line check compares the FCS of each frame with
  the CRC-32 of the bytes on ``tx_block_o``, so it says nothing of whether
  those bytes are the patched template.
* The risk gate proof does not cover the token bucket, and its quantities
  are below 256.
* The decoder fill properties are proved on two channels, with numbers
  below 32 and numbers from 2^64 - 16 across 2^64 - 1 to 15, counts up to 3
  and windows up to 31 cycles, so no two numbers lie 2^63 apart. A gap too long (cause 4)
  and a one-beat packet are not reached, and the records are those
  of the tracker's decision, not those of the extraction stage. The proof
  assumes the spacing of packets that ``p_packet_spacing`` checks in
  simulation, which no proof on the MAC and parser side discharges.
* The estimator fill proof is unbounded only with the 16 numbers from
  2^64 - 4 through 0 to 3 and from 2^63 - 4 to 2^63 + 3, load counts below 4
  and prices below 4, on a lane of two price rows. With every
  bit free it is bounded (``wide``).
* The failover unit proof leaves the registers other than ``STATUS`` to the
  unit testbench, and
  its route of an order is ``fo_o.active`` of the cycle before the pass,
  which only the risk gate proof links to ``order_o.session``.
* The response stream and session proofs hold for the units as connected in
  ``lpt_top``, which was read and not proved. They say nothing of the
  response queue, whose loss at a 33rd frame group is reached by the
  top-level test ``session_lost_group``.
