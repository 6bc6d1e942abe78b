Known issues
============

Each entry is a feature not built yet, a target not met or not measured, or a
weakness found by a test, a probe or by reasoning. No test of ``make ci``
fails at present, apart from the rows that the test list marks ``known``,
which are listed here and do not fail the run.

Second order port and session failover
---------------------------------------

The second order port with session failover is part of release 1.2. The
items below are what its tests, proofs and layouts leave open. With failover
disabled, session 1 unused and the receive timeouts at zero, every test of
release 1.1 passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - timing, layout and equivalence
     - ``make synth`` meets 2.560 ns by 28 ps at commit ``15df9f7``. The
       first run of the failover RTL missed it by 29 ps in the risk gate's
       open quantity, which the risk gate's earlier release decisions
       closed, and the other paths that the first run's timing ranked
       (two applies per cycle, routing of a passed order, purge and poison)
       were timed only on that first run. Synthesized alone with the clock
       only, the order transmitters meet the clock by 3 ps and 7 ps, on the
       path from the frame length to the encoder's block. The risk gate's
       early release registers are checked against the values they replace
       by assertions in simulation (``a_release_open``, ``a_release_same``,
       ``a_held_hit``, ``a_total_hit``), not by the proofs, which read the
       RTL without its assertions.
   * - model
     - The model keeps the latest position and open quantity, not their value
       by cycle. The host-slot path of a host fill or close at the moment of
       its judgment is reached by no test. A failure found after its down
       cycle is reported as a model error. The model keeps at most 256
       failover ``CONTROL`` writes and 256 failures per session. It
       decides an early response from its capture cycle and the latest down
       cycle of its session, not by a count, which equals the design's early
       count only while every venue response judged is counted. Order reports
       (type 0x02) of both sessions are predicted in placement order, not by
       the stream's turn, and no test presents reports of both queues close
       enough together for the two orders to differ. A failure while failover
       is disabled between a down cycle and a judgment, and a tagged early
       response after a second failure, are reached by no test.
   * - proofs
     - The failover unit's own proof (``failover.sby``) covers its states,
       halt, causes, route and events and of its registers only ``STATUS``.
       Its link to the risk gate's routing (``order_o.session``) rests on the
       two proofs meeting at ``fo_o.active``, and that with failover disabled
       a failure reaches only the session halt rests on one connection in
       ``lpt_top``, which was read, not proved. The
       transmitter's failure properties are bounded to 40 steps in
       ``order_tx.sby`` and unbounded on two transmitters in
       ``two_port.sby``, whose failover state and orders are free inputs held
       to the documented rules. The
       deliberate test bug of a host fill applied to a live order was not
       shown to fail (stopped at 14 steps after 1,500 s). The risk gate's
       count of early responses is proved against a count kept from the
       ports, which takes lost responses from the queue, whose capture rule
       is proved with the queue.
   * - tests at the top level
     - ``fo_random_traffic`` draws venue responses on both ports, host fills
       and closes and every failure cause, and ``fo_queue_full_both`` fills
       both response queues in one window, in which the alert names queue 0,
       as the risk gate section gives. Whether the first lost responses of
       both queues fall in one cycle is not seen at the top level, because
       only the start cycles of the two frames are. The random test follows
       the orders through the records on the stream and fails when a record
       is dropped, and its check of early responses covers only accepted
       responses that name a live order.
   * - repeated logic
     - The template words, staging registers, deferred command and template
       table of both decoders are one module (``lpt_tmpl_regs``), but the two
       decoders still connect it and the response stream (``lpt_feed_resp``)
       with port lists of the same shape, and the top connects its two
       transmitters, two sessions and two response paths one instance at a
       time. The model repeats several accessors per session. A change to one
       copy must be made to the other.
   * - reset of data registers
     - The deferred command of ``lpt_tmpl_regs`` is reset, although it is
       read only while its pending flag is set. Whether a register read only
       behind a reset flag needs a reset of its own was decided for this
       register, not by a review of every such register. Mutant rows
       ``m87`` and ``m96`` change that reset and survive their tests. Both
       are proved equivalent, over the whole response decoder in 29 minutes
       and over the feed decoder of port 0 in 62 minutes. These proofs are
       too long for CI, so ``make mutants-equiv-long`` runs them outside CI,
       and CI reports both rows as known survivors
       (``dv/mutants/known.txt``). The feed decoders of ports 1 and 2 were
       not proved.
   * - equivalence of the response decoder
     - ``make eq-rtl EQ_TOP=lpt_resp_decoder`` cannot run against the
       revision before ``lpt_tmpl_regs``, because that revision's reference
       holds an unknown value from a staging-field read that is never
       reached. The decoder was proved equal to that revision with the read
       written as a loop and its deferred command given a reset, and without
       the reset the check gave no answer. The feed decoder was proved equal
       to the revision before for ports 0 and 2.
   * - CI time
     - ``.ci/run`` on a clean clone of commit ``3ab08cb``, with an empty home
       folder and the equivalence proof of mutant row ``m102`` on two cores
       beside it for its first 70 minutes (load 20 to 40 on eight cores),
       took 5,216 s against about half an hour. Its top-level list from
       random register values set the end (5,216 s), then the coverage step
       (5,153 s), the top-level list (5,147 s) and the formal step
       (4,675 s). A clean clone of commit ``791388a`` with a proof of two
       cores beside it took 2,197 s. No test left CI for this. The
       equivalence proofs of mutant rows ``m87``, ``m96`` and ``m102`` run
       outside CI (see the reset of data registers above and ``mutant m102
       not proved``).
   * - failover event queue
     - The failover unit's ``EVENTS_DROPPED`` is never reached. By reasoning
       the eight-entry queue holds at most about five events, which is not
       proved.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - layout of the top level
     - ``make pnr`` lays out the reduced build unit by unit, 24 blocks. The
       top level's wiring between the blocks and its own gates (reset
       synchronizer, ready AND, link state of each decoder and of port 3,
       inhibit OR, the session select of each transmitter's orders and the
       session halt of the risk gate) are not laid out, so no layout timing
       or equivalence proof covers them. A
       path between blocks is timed only through the port budgets of
       ``syn/pnr/lpt_block.sdc``, which assume that the chip's clock tree
       gives every register the latency of the block's reference register.
       Skew against that register and the wire between two blocks are not
       counted. A session failure crosses three blocks in one cycle (session
       unit, failover unit in the control block, transmitter) and the
       failover halt two (control block, risk gate), and both paths are met
       only as the sum of their block budgets (960 ps and 1,280 ps).
   * - output hold before layout
     - ``make output-timing-reduced``, ``-default`` and ``-kalman`` fail:
       at the fast corner hold misses at 369 of the 372 timed outputs of
       both builds by up to 16.1 ps and at every output of the filter alone
       by up to 11.5 ps, because each of these outputs comes straight from a
       register (34 ps to 48 ps there, against the 50 ps of the SDCs) and
       synthesis repairs no hold. In the reduced build and for the filter,
       each such output is an output of a laid-out block, whose layout times
       the same 50 ps and meets it after repair. The default build is not
       laid out, so nothing repairs or signs off hold at its outputs.
   * - layout block sizes
     - Eight blocks are laid out whole past the 40,000-cell size of a layout,
       each of them one unit: the index estimator (143,669 cells after
       synthesis), the three feed decoders (65,740 on port 2, 53,613 and
       53,188 on ports 0 and 1), the risk gate (60,321), the event log
       (54,942), the basis filter (43,426) and the transmitter of session 0
       (40,113). The feed decoders of ports 0 and 1 passed 40,000 cells for
       the first time with the fill ranges of the feed lines A and B, 16
       channels of a 64-bit low number, a 64-bit high number and a 24-bit
       deadline each, and the four 64-bit differences of the classification.
       A decoder keeps one port's channel state, which its sequence tracker,
       fault unit and extraction stage read in the same cycles, so it is not
       split into blocks. The event log and the transmitter of session 0
       passed 40,000 cells for the first time with the second order port,
       the log with the records of two sessions in 44 register files and the
       transmitter with the handling of a failed session. The transmitter of
       session 1 has 39,885.
   * - register-file abstracts
     - The layout reads copies of the platform's ``fakeregfile`` abstracts
       whose M4 obstruction covers the whole macro, as in the fakeram
       abstracts (``syn/pnr/regfile_lef.py``). With the platform's own
       abstracts, whose obstruction leaves a 0.1 um slot behind the pins, the
       risk gate kept about 700 router violations after ten iterations, with
       the macros placed off the die edge and their pins facing a clear
       channel. A real register file's abstract must be checked for the
       same slot.
   * - logic outside the blocks
     - The reset synchronizer and the few gates of ``lpt_top`` lie in no
       layout block, so no equivalence proof covers them.
   * - risk limit at the shipped queue size
     - The risk limit, the maximum order size and the price collar are proved
       by induction only on builds of two contracts and a response queue of
       two entries and two frame groups, with an order table of two entries
       and of the shipped 64 entries (``risk_limit.sby``). With the response
       queue of 256 entries and 32 frame groups of the shipped builds they
       are proved by bounded runs only, to 13 steps for the limit and the
       state comparison and to 20 steps for the request checks, within which
       the table never fills and no entry is reused. These bounded tasks
       (``limit``, ``state`` and ``reach`` of ``risk_gate.sby``) also assume
       that the response at the head of the unit's queue has a size below 256
       and names entries 0 to 3, which is an assumption on the unit's own
       state. Two induction attempts
       with that queue and the 64-entry table did not close: the first gave
       a counterexample on the staged release ID, and the second had not
       finished its first induction step after 40 minutes. Every risk gate
       proof holds order quantities below 256, and none covers the token
       bucket.

Verification not complete
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - coverage build
     - The Verilator build of the top-level testbench holds 82 of the 179
       tests of ``dv/tests/tests.txt``, in the four parts of
       ``dv/tb/tb_coverage.svh`` (22, 16, 22 and 22), and ``make coverage``
       prints the other 97. Part 4 holds the failover tests.
       Verilator 5.052 inlines every task into one coroutine in each image,
       and the compiler's time and memory grow about linearly with its size.
       Parts 1 and 2 make 27 and 29 MB of C++ in their coroutine files, and
       ``make coverage`` built them side by side in 527 s and 497 s (572 s
       and 539 s in a second run), with up to 7.7 GB of compiler memory for
       both (sampled every 10 s). The single image before the split made
       54 MB and took 927 s and 8.1 GB. Part 3 holds the 22 feed line tests
       (``ab_*`` and ``review_ab*``) and makes 59 MB. Built alone by its
       image rule while other jobs shared the machine, it took 970 s, with
       8.0 GB in its largest compiler process and up to 10.7 GB for the
       whole build (sampled every 5 s). Three images at once could therefore
       exceed 20 GB, so ``make coverage-tb-images`` compiles two at a time,
       part 3 first. Verilated in three groups outside the target, 79 of the
       tests left out make between 17,000 and 136,000 lines of C++ each,
       most of them 20,000 to 40,000, and the compiler needs about 0.15 GB
       for every MB. The parts are therefore bounded by compiler memory, not
       by their build time. The two ``review_tr`` tests and the eleven
       session tests added after that were not measured.
       The reduced and corner builds and the memory macro models are not
       counted.
   * - frame end cover point
     - ``frame_end_cg.last_bytes`` has no bin for a frame that ends with a
       Terminate in lane 0 (a last beat with no byte kept), although the plan
       asks for every Terminate lane, because frames that are cut short end
       the same way.
   * - cover points and reset
     - The cover points that wait for reset read the engine's internal reset,
       which itself starts from a random value in the coverage runs, so
       samples before the first reset are mostly, not always, kept out.
   * - response queue proof size
     - The response queue is proved unbounded only with 2 entries, 2 frame
       groups and one bit per stored field. With 4 entries and every bit
       free it is checked to 10 steps.
   * - entry rule of the FCS proof
     - The FCS poisoning induction assumes what the risk gate guarantees at
       the transmitter's order input: room in the cycle before, order IDs
       that count the orders since reset, and no order taking the entry of
       an order still in the transmitter. The risk gate proves all three by
       induction (``a_room``, ``a_order_id_counted`` and ``a_entry_free`` in
       ``risk_limit``) only with a response queue of two entries and two
       frame groups, on order tables of two and 64 entries. With the queue
       of 256 entries and 32 frame groups of the shipped builds they are
       checked by bounded runs, to 20 steps for ``a_room`` and to 13 steps
       for the other two. The top-level tests also assert the entry rule at
       the transmitter (``a_entry_free`` of ``lpt_order_tx_state_props``).
   * - gate-level runs
     - ``make gls`` and ``make gls-xstart`` run the netlist of the whole
       reduced build from ``make pnr-synth-top``, which is not laid out, and
       run it without timing. The routed block netlists have not been
       simulated. ``make gls`` runs three tests, ``orders_directed``,
       ``ab_fill_basic`` and ``review_fo6``. The session tests that force a
       verdict on the broadcast cannot run on a netlist and fail there.
   * - floorplan repair
     - The layout flow removes the buffers of synthesis at floorplan in place
       of its timing repair (``REMOVE_ABC_BUFFERS``), because a block's reset drives every clear
       of the block (up to about 23,600 in the index estimator) unbuffered
       until placement builds its tree.
   * - stopped response stream
     - ``review_cr8_stopped_responses``, ``session_lost_unfollowed`` and
       ``session_held_window`` reach a stream stopped by a missing verdict
       only by forcing the port 2 verdict broadcast in the testbench. The proofs of ``resp_reach`` show
       that no port traffic or host write reaches it. They cover the MAC, the
       port 2 parser, ``lpt_feed_resp`` and ``lpt_tcp_session`` each on its
       own, and the wiring that joins them in ``lpt_top`` and
       ``lpt_feed_decoder`` was read, not proved.
   * - held capture after a stop
     - Which response capture stays held after a stop is compared with the
       design only at the single reads of ``review_cr8_stopped_responses`` and
       ``session_lost_unfollowed``. ``make model-test`` covers only the
       replacement of the held capture.
   * - response stream state while malformed
     - No top-level test reads ``RESP_STATE`` while ``MALFORMED`` is set. The
       frozen ``PARTIAL`` bit and the cycle in which ``MALFORMED`` is set were
       compared with the design by a temporary probe on ``session_malformed``
       only, which showed a frozen value of 1. The frozen value of 0 is
       checked by ``make model-test`` only.
   * - 33rd frame group
     - ``session_lost_group`` loses a response at a 33rd frame group with
       ``MAX_FRAME_LENGTH`` of port 2 raised to 9,000, because the segment
       ahead of the cut frames must carry at least 255 shortest responses.
       Whether the loss can be reached at the reset limit of 1,522 bytes
       (at most 134 shortest responses in a segment) is neither shown nor
       proved. The review of the change argues that it cannot.
   * - unmarked lost-response halt event
     - The loss of an unmarked lost-response halt event to another session
       event in its cycle is argued out of reach of the ports in the test
       plan, not shown.
   * - forced verdicts of the stream tests
     - ``session_held_verdict``, ``session_held_verdict_edge`` and
       ``session_malformed_event`` reach a held capture's bad verdict in the
       next segment's decision cycle and a bad verdict event in the cycle of
       a response ``EvMalformed`` only by taking a ``done`` off the verdict
       broadcast and putting it back later. Both cases are out of reach of
       the ports. The malformed event is checked against a bad verdict event
       only, not against a gap event, which cannot share its cycle.
   * - held verdict after the next segment's start
     - A held capture's verdict after the next segment's first payload beat,
       in the four cycles from that segment's ending beat to its capture, or
       after the capture (a stop at a capture while another is held), cannot
       arise from any output of the MAC, and ``make model-test`` checks these
       rules, and a held verdict in the cycle of a capture whose own verdict
       is known, which no top-level test reaches. ``session_held_window``, ``session_held_reuse_window`` and
       ``session_held_findings`` reach them only with a bad ``done`` forced
       onto the broadcast before the held segment's own ``done`` (see early
       forced verdict), which the model does not take. It reports the frame
       ID as not held and then a segment decided while the previous one awaits
       its verdict, so the three tests fail and are marked ``known`` in the
       test list. Their own checks pass on the design: the stream stops
       exactly for a verdict before the ending beat or after the capture (a
       reusing ``start`` from 1 to 5 cycles after the ending beat included),
       and the findings of the beats up to *v* - 1 beside a held bad verdict
       in *v* are reported and none after. With a finding before such a stop
       the design sends a lost-response pulse of cause 5 and, one to three
       cycles later, one of cause 7 for the same segment, and the session
       logs one halt event of cause 5 as the order session section states.
   * - findings beside a held bad verdict
     - No top-level test compares with the model the rule that a restore
       in *v* keeps the findings of the beats at *v* - 2 and *v* - 1, because
       only the forced stimulus above places a payload beat there. The same
       rule for a ``RESP_RESET``, which the ports reach, is compared by
       ``session_reset_finding``.
   * - seeds of the sweep
     - ``orders_same_cycle`` and ``throughput`` take no stimulus from their
       seed and start every link at bit offset 0, so each seed of ``make
       sweep`` repeats the same run for them. A sweep outside any target of
       seeds 101 to 160 (and 101 to 130 with every register of the engine
       started from random values) over ``orders_random``,
       ``orders_host_random``, ``kalman_random``, ``orders_dense``,
       ``orders_same_cycle``, ``throughput`` and ``feed_align_bubbles``
       passed all 630 runs, and gave the same order captures for both
       starts. ``session_random`` replays the 199 steps of its case file on
       every seed, and the seed changes only the contract, the timing and the
       ``m_axis_tready`` rate. Seeds 101 to 286 of it (101 to 210 also from
       random register values) passed outside any target.
   * - alert order sweep
     - ``session_full_mismatch`` puts a release mismatch in the cycle of the
       queue-full alert in one round of 40 on seeds 1 to 3. A change in the
       register write latency could move it out of the sweep, and the test
       would then fail.
   * - session tests and backpressure
     - The session tests run under random ``m_axis_tready`` at one rate per
       seed, from 300 to 900 per mille, drawn afresh in each cycle. Long
       stretches of low ``tready`` are reached only by the stalls of
       ``review_cr9_stream_backpressure`` and by
       ``kalman_dense_slow_stream``, which holds 40 per mille and drops
       events only, no response, segment or host frame record.
   * - stream hold after reset
     - The first cycle in which the model lets a record start after reset is
       its reading of the specification (the ready cycle). No test can
       present a record during the clearing from the pins, so this is
       checked by ``make model-test`` only.
   * - review tests on the old design
     - ``review_cr1_link_loss_count`` to ``review_cr4_write_bound`` and
       ``review_rr3_snapshot_cycle`` were not run on the design before their
       fixes. ``review_cr5_release_reused_entry`` cannot run on the design
       before its fix, which has no ``RELEASE_HI``.
       ``review_cr7_weight_write_bound`` passed on the design before the
       CR-7 change as well (worst answer 6 cycles), because the feed
       decoder's price spacing already left the write buffer a free cycle,
       so it shows that the stated bound holds and not the old fault.
   * - filter figures at the top level
     - The update length and the all-contracts time are read back through
       ``BASIS_LO`` as brackets (47 to 49 and 379 to 391 cycles). The exact
       write cycle is checked in the filter's unit testbench only.
   * - filter saturation sides
     - 13 of the 38 saturation and clamp sides of the update arithmetic
       cannot act. They are listed with their reasons in the filter's test
       plan and are not exercised.
   * - reciprocal range check
     - The reciprocal's error bound (2^-31.8) and the ranges of its values
       are checked on every mantissa by ``make kalman-reciprocal``, outside
       CI. ``make model-test`` checks both ends of every seed interval and
       200,001 mantissas spread over the range.
   * - coalesced observations
     - ``review_fr2_coalesced_interval`` coalesces 10 observations over 0 to
       899 ns, fewer than the review's case, because the engine comes back to
       the contract after 8 updates of 48 cycles. It needs the 8-contract
       build and is not run in the reduced build.
   * - mutant draw
     - Some RTL files were not yet committed when the first table was drawn,
       so that draw can be repeated only from the sources of that time. The
       control and data split of the draw is by pattern, not by a parser.
       Rows m60 and m62 were pointed back at the lines they were drawn on
       after ``--follow`` took a nearer line of the same text. Row m96 was
       not drawn. It runs the fault of ``m87`` under the feed decoder's test.
   * - further transmitter draw
     - The seven survivors of an earlier blind draw were not recorded. Of the
       new draw of 60 transmitter faults, ``x19`` did not build and left the
       set. ``x37`` is proved equivalent on ``lpt_tx_pcs`` alone. ``x32`` and
       ``x38`` are proved equivalent only within the transmitter: each proof
       holds its module in a wrapper that keeps a rule of the driving unit,
       and the rule is a lemma proved on that unit. These proofs cover the
       default build only (``make mutants-tx-extra``). The checks that the
       wrapper proofs and lemmas can fail (rule removed, assertion inverted)
       were run once on copies outside any target.
   * - parser split equivalence
     - The split of the header parser was proved equal to the earlier RTL
       (``make eq-rtl``) for ports 0 and 2 with registers matched freely,
       because the check with registers paired gave no answer (synthesis
       drops 10 of the reference's registers). Port 1 differs from port 0
       only in a parameter value and was not run.
   * - feed line proofs
     - The decoder's feed line properties are proved by k-induction of depth
       8 (``seq_fill.sby``) with two channels, counts up to 3 and windows up
       to 31 cycles, with numbers below 32 (task ``prove``) and in a window
       of 32 from 2^64 - 16 (task ``wrap``), in which packets numbered before
       2^64 still arrive after the expected number has passed 2^64 - 1, with
       ranges open and gaps across 2^64 - 1. No two numbers of the proof lie
       2^63 apart (see Weaknesses). The proof assumes that a packet's first
       beat reaches the sequence tracker no earlier than the capture of the
       packet before, which the headers give but which no proof on the MAC
       and parser side shows. ``p_packet_spacing`` checks it in the top-level
       tests. The decoder testbench drives closer packets (``seqclose``), so
       there the proof's invariants are checked only up to the first such
       packet. The estimator's refused-fill properties are proved by
       induction only with the 16 numbers from 2^64 - 4 through 0 to 3 and
       from 2^63 - 4 to 2^63 + 3 (three free low bits sign-extended under a
       free top bit), load counts below 4 and prices below 4, and with every
       bit free to 10 steps (``est_fill.sby``).
   * - feed line cases not in the top-level tests
     - A fault in the cycle in which the closing fill packet is captured, and
       a range kept from opening by a fault of its compare cycle, are checked
       by the decoder's unit testbench only (``fill`` and ``deadline`` of
       ``make test-feed-decoder``). That a book side emptied by a fault
       forgets its number cannot be seen at the ports and is checked by
       ``make test-fut-book`` only. A deadline in the cycle of a link loss
       (its ``EvRangeFault`` is sent) is reached by no test. The model counts
       the dropped deadline event on port 2 only, so ``make model-test``
       checks the model's count and ``ab_deadline_meets_gap`` the design's.
   * - feed line model
     - A link loss in the compare cycle *h* + 2 of a packet that opens a
       range is seen by the model only after it has sent the packet's
       ``EvRangeOpen``, so the model opens the range and keeps it, while the
       feed decoder document keeps it shut. No test reaches it, and the case
       was found by reading the model, not by a run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - hi-BER figures
     - The receive PCS uses 97 invalid sync headers in 2 ms for 25GBASE-R, as
       IEEE 802.3 Clause 107 is understood. The figures could not be confirmed
       from a copy of the standard here.
   * - group filter size
     - The 64-entry group table of each parser is 4,416 bits of flip-flops,
       above the 4,096-bit limit for flip-flop arrays, because all entries are
       matched in parallel.
   * - fresh flag size
     - The estimator keeps one fresh flag per price row in flip-flops, because
       an epoch step clears them all at once. That is 2,048 bits per lane in
       the default build (about 4,100 registers and 21,000 cells in all) and
       8,192 bits per lane in the build of 8 indices of 1,024 constituents,
       above the 4,096-bit limit for flip-flop arrays.
   * - estimator command bounds
     - The answer bounds of the estimator's host commands rely on the feed
       decoder's price spacing, which leaves each lane a cycle without a feed
       update in every four. A lane fed an update in every cycle would hold
       every host operation.
   * - index term in the order report
     - The report carries the index term saturated to 48 bits. Fair value and
       the decision use the exact 56-bit term.
   * - decoder table writes
     - A deferred decoder command (template load or invalidate, type table
       write, sequence load) written while another one waits is refused with
       ``err``, so software must poll ``TMPL_STATUS.PENDING`` or repeat the
       write.
   * - response stream after a bad segment
     - The decoder returns its response stream to the last good segment on a
       bad verdict and relies on the session making every segment accepted
       behind a bad one bad too. If a segment's verdict were still missing when
       the next segment is captured, the stream would stop until
       ``RESP_RESET``. The proofs of ``resp_reach`` show that port traffic
       and host writes cannot cause this.
   * - risk gate equivalence
     - The proof of the risk gate block needs its synthesis to keep the
       position limit sum (``excess`` of ``lpt_risk_gate``) as one net, which
       ``syn/pnr/blocks/lpt_blk_risk_gate.sdc`` names. If the sum is renamed
       or rewritten, the constraint names no net, synthesis only warns, and
       ``make pnr-eq`` can give no answer on the block again. With the
       constraint the routed netlist took 462 s of its 1,200 s budget in
       ``make pnr-eq`` at commit ``6509bd7``. A
       fault planted outside any target on one bit of that sum in a copy of the routed
       netlist gave no answer within its 600 s budget instead of a counterexample, so such
       a fault fails the block without showing where.
   * - timing margin
     - ``make synth`` meets 2.560 ns by 50 ps at commit ``649ac82``, by the
       synthesis estimate of the layout, with the latest path in the risk
       gate. ``make pnr-synth-top`` meets it by 64 ps, with the latest path
       in a multiplier of the index estimator (``u_mul``), and the syntheses
       of ``feed_decoder_0``, ``_1`` and ``_2`` in ``make pnr`` by 8 ps,
       22 ps and 42 ps. The synthesis of ``index_est`` in ``make pnr``
       misses it by 99 ps by the same estimate, in the same multiplier,
       while its layout meets setup with 187.2 ps to spare. A layout can
       part from the estimate by a few percent.
   * - filter size
     - The rebuilt filter is 63,507 cells and 13,097 registers (``make
       synth``), against 55,072 and 11,587 before, mostly the five-stage
       64x64 multiplier and the eleven-stage reciprocal.
   * - lookup seed change
     - A new seed needs both banks rewritten while the feed is stopped.
   * - transmitter programming
     - A change of the template, field offsets or checksum bases while an
       order is queued or being sent gives that order a wrong frame. Checksum
       fields before byte 16 (IPv4) or byte 32 (TCP) are not supported, for
       orders and host frames alike, and host frame bytes 0 to 7 are never
       patched.
   * - host frame between a trigger and its decision
     - A host frame that starts after an order's trigger but before its
       decision delays that order by up to the rest of the frame plus the
       gap, although the port was idle at the trigger. The wait is bounded
       from the decision, because holding host frames for every trigger in
       flight would starve them on a busy feed.
   * - malformed-looking corruption halts trading
     - The session cannot tell a segment corrupted on the line from a
       malformed one when the corruption makes a response too short, so such
       a segment halts trading until the host clears it.
   * - host frame starvation
     - A host frame starts only in a cycle with no order queued or arriving,
       so steady order traffic can hold it pending without limit. The host
       sees this as ``HOST_STATUS.pending``.
   * - one host frame buffer
     - There is one 256-byte buffer, and its registers refuse writes from the
       send command to the frame end, so the host cannot load the next frame
       while one is sent. Back-to-back host frames on the wire are possible
       only by resending the same buffer.
   * - host frame buffer reset
     - The 2,048 buffer bits are flip-flops with the asynchronous reset, so
       that a read after reset is defined. A buffer without reset would be
       smaller.
   * - kill event in a full event queue
     - The kill event is presented in a fixed cycle, but a full event queue
       drops it like any other event (counted in ``EVENT_DROPS``).
   * - response records at full response rate
     - A response record takes 3 stream beats, so responses applied faster
       than one per 3 cycles, or a stalled stream, fill the 32-entry record
       queue and drop records (counted in ``RESP_DROPS``). The responses are
       still applied.
   * - frame groups of the response queue
     - The response queue follows at most 32 frames with queued responses. A
       response of a 33rd frame is lost and halts trading like a full queue.
       ``session_lost_group`` reaches this with frames cut short by the next
       start block behind one long segment of short responses.
   * - report room margin
     - The report queue keeps 8 entries for orders already past the risk gate,
       which holds for the transmitter queue of 4, one frame in flight and the
       2 risk stages. A deeper queue needs a larger margin.
   * - session reset at any sequence number
     - A RST or SYN halts the session whatever its sequence number, because
       the session keeps no receive window. A good verdict is still needed.
   * - stop behind a bad verdict
     - The stop of the response stream for a segment open across a bad
       verdict, or admitted in its cycle, cannot arise from the engine's
       ports, which put the next payload start at least three cycles after
       the verdict. That bound is argued in the feed decoder section, not
       proved, and the ``resp_reach`` decoder proof assumes it. The stop is
       reached only by tests that move a ``done`` on the broadcast.
   * - early forced verdict
     - A ``done`` forced onto the port 2 broadcast alone, before the frame's
       own ``done``, lets the session take a segment's verdict while the
       decoder, whose scoreboard the force does not reach, holds the
       segment's capture. The next segment is then admitted, and a bad
       verdict of the held capture between that segment's last three beats
       and its capture drops its responses without a stop or a halt. No port
       input gives this, because every ``done`` of the MAC reaches the
       broadcast and the scoreboard together, and neither the design nor the
       model is meant for this stimulus.
   * - trimmed and dropped segments in the proofs
     - The ``resp_reach`` wrapper of ``lpt_feed_resp`` ties the segment header
       and the session's drop input to zero, so the decoder proofs cover no
       trimmed segment and no segment dropped by a pointer write. The
       parser proof takes the session settings free, so its properties hold
       for trimmed segments too, but no proof checks which bytes the decoder
       takes. Both are checked by the top-level tests only.
   * - repeated code
     - A search for repeated runs of six or more lines finds the register
       read and acknowledge logic written again in several units (receive
       PCS and MAC, session, decision registers), about 50 lines shared by
       the two RAM wrappers, and scenario functions of
       ``dv/tests/gen_session.py`` and pairs of assertions and assumptions
       of the proof wrappers that repeat each other. None of it was moved
       into a shared module, because every RTL change makes the layout and
       equivalence of its blocks run again.
   * - host price numbers
     - A host price write stores the number and load count staged in
       ``STG_SEQ_LO``, ``STG_SEQ_HI`` and ``STG_LOAD_COUNT``, which reset to
       0. A price written with number 0 therefore refuses a later fill of the
       same load count numbered 0 or from 2^63 + 1 to 2^64 - 1, which lie
       at or before 0, so the host must stage the number of the snapshot its
       prices come from, as the estimator section requires.
   * - load count wrap
     - The channel load count that stands beside each stored number is 8
       bits wide, so a price row or book side not written during a multiple
       of 256 sequence loads of its channel compares by number alone, and a
       fill can then be refused against a number from before those loads.
   * - estimator lane length
     - ``lpt_est_lane.sv`` holds about 620 lines of logic after the fill
       check, a little past the 600 lines at which a module is split. It was
       not split, because the lane's stages read one another's registers in
       every cycle.
   * - mutant m102 not proved
     - Row m102 (the close flag of a fill packet cut short at or before
       *lo*) survives every test. By reasoning it reaches no output, because
       the packet's malformed finding closes its range before the capture
       that reads the flag, but its proof over the whole feed decoder was
       stopped unfinished after 74 minutes (4,845 partitions proved, none
       failed). CI reports it as a known survivor.
   * - sequence numbers 2^63 apart
     - Two sequence numbers exactly 2^63 apart each lie after the other, and
       the feed decoder takes a packet exactly 2^63 after *E* as a gap. Its
       capture keeps the later of *E* and *S* + *D*, which is *E* for such a
       packet, so a second copy of it is a gap again and its messages are
       decoded twice while the channel is faulted. The feed line proof has
       no two numbers 2^63 apart, so its one-record-per-number property does
       not cover this, and no test checks a copy of such a packet. Found by
       reasoning and by a probe on a copy of the proof wrapper.
