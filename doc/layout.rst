Layout
======

The layout is of the reduced build of ``rtl/lpt_reduced.f`` (1 index of 64
constituents, 2 contracts), taken unit by unit. The reduced build is still
about 614,000 cells with 84 macros (614,029 by ``make pnr-synth-top`` at commit
``8fe20f1``), far past the 40,000-cell size of one
layout, because the receive lanes, parsers, feed decoders, decision unit and
risk gate do not shrink with the index and contract counts.

Each unit that ``lpt_top`` instances is laid out as a block of its own, at the
parameters and types it has in the reduced build. A unit that is instanced
with the same parameters on several ports is laid out once. A unit whose
``Port`` or ``Lane`` parameter differs between its instances is laid out once
for each value, and units of under about 5,000 cells share a block. The top of
each block is a thin wrapper in ``syn/pnr/blocks`` that instances the unit as
``lpt_top`` does. An output that ``lpt_top`` leaves open and an input that it
ties off are left open and tied off in the wrapper too, and every other unit
port is a block port. Synthesis, layout and the equivalence check of a block
share that top.

``lpt_top``'s own wiring and its few gates are not laid out. These are the
reset synchronizer, the AND of the three ``init_done`` outputs, the link
state of each decoder and the OR of the two cash ports' inhibit masks, about
80 cells.

Blocks
------

.. list-table::
   :header-rows: 1

   * - Block
     - Units and parameters
     - Cells after synthesis
   * - ``index_est``
     - ``lpt_index_est``
     - 143,669
   * - ``feed_decoder_2``
     - ``lpt_feed_decoder``, ``Port`` 2 (futures and responses)
     - 65,356
   * - ``kalman``
     - ``lpt_kalman`` (basis filter)
     - 43,426
   * - ``risk_gate``
     - ``lpt_risk_gate``
     - 41,385
   * - ``feed_decoder_0``, ``feed_decoder_1``
     - ``lpt_feed_decoder``, ``Port`` 0 and 1 (cash ports)
     - 53,531 and 53,358
   * - ``order_tx``
     - ``lpt_order_tx``
     - 35,957
   * - ``event_log``
     - ``lpt_event_log``
     - 33,753
   * - ``decision``
     - ``lpt_decision``
     - 31,605
   * - ``hdr_parser_2``
     - ``lpt_hdr_parser``, ``Port`` 2 (with the session's segment decode)
     - 27,810
   * - ``hdr_parser_0``, ``hdr_parser_1``
     - ``lpt_hdr_parser``, ``Port`` 0 and 1
     - 25,223 each
   * - ``inst_lookup``
     - ``lpt_inst_lookup``, ``Lane`` 0 and 1
     - 10,030
   * - ``rx_0``, ``rx_1``, ``rx_2``
     - ``lpt_rx_pcs`` and ``lpt_rx_mac`` of one port, ``Port`` 0, 1 and 2
     - 7,465 each
   * - ``control``
     - ``lpt_csr``, ``lpt_time`` (its register target joined inside the
       block) and one ``lpt_tx_idle``
     - 6,395
   * - ``fut_book``
     - ``lpt_fut_book``
     - 9,193
   * - ``tcp_session``
     - ``lpt_tcp_session``
     - 3,708

``syn/pnr/blocks.mk`` lists the blocks with their tops, wrappers and netlists.
``make pnr`` synthesizes every block and then lays them out two at a time on
two cores each (``PNR_JOBS`` and ``PNR_CORES``), about largest first. ``make pnr
PNR_BLOCKS=tcp_session`` runs one block alone, and ``make pnr-synth-NAME``,
``make pnr-layout-NAME`` and ``make pnr-check`` run the steps.

Flow
----

Synthesis maps each block to the ASAP7 RVT cells at the slow corner, the
standard-cell libraries first and the macros last, and keeps the stages that
guide the equivalence check. The stock OpenROAD flow scripts take its netlist
as ``SYNTH_NETLIST_FILES`` and run floorplan, macro placement, placement,
clock tree, global and detailed routing, extraction, fill and the GDS merge.
Every block is laid out from one set of settings in ``syn/pnr/config.mk``
(``PNR_BLOCK`` names the block) and one SDC, ``syn/pnr/lpt_block.sdc``, in
OpenROAD's own variables and commands. The synthesis of the risk gate also
reads ``syn/pnr/blocks/lpt_blk_risk_gate.sdc``, which keeps one net for the
equivalence check (see Equivalence below). The tool behind each step is given
in ``tools/README.rst``.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - platform
     - ``asap7``, RVT cells
   * - corners
     - ``WC`` (slow, 0.63 V, 100 C) and ``BC`` (fast, 0.77 V, 25 C), both
       timed and repaired
   * - clock
     - ``clk``, 2.560 ns
   * - floorplan
     - 40% core utilization (25% for ``event_log``, whose register-file
       bands leave no rows, and 30% for ``control``, whose 2,336 ports need
       the longer core edge), square core, placement density 0.55
   * - macros
     - the fakeram and fakeregfile macros of the platform behind
       ``lpt_ram_1rw`` and ``lpt_ram_1r1w``, with a 10 um placement halo and
       rows cut back 10 um left and right of each macro
   * - repair margins
     - 20 ps for setup and for hold
   * - final report
     - timed with the parasitics that extraction writes after detailed
       routing

Each liberty list of a corner gives the standard cells first and then the
macros, because the first file read sets the time unit (picoseconds for the
cells, nanoseconds for the macros).

Register files
--------------

Every signal pin of a ``fakeregfile`` macro lies on M4 along its west side
(212 pins along 33.6 um on ``fakeregfile_128x64``, six of which hold the risk
gate's response queue, and 154 along 16.8 um on ``fakeregfile_32x46``, of
which the event log has 22). ``syn/pnr/place_regfiles.tcl`` places these
macros before the macro placer runs. It sets them in two bands 10 um inside
the south and north core edges, mirrored so that the pins face east, and
spreads the columns so that at least 10 um lie in front of each pin side.
Macros are stacked two or more high only where a band is too short for that.
With the rows cut back 10 um from each macro, no cell stands in that channel.
Other macros are left to the macro placer.

The platform's register-file abstracts leave a slot of 0.1 um between the
signal pins and the M4 obstruction, and the macro's M4 power pins reach into
it. Placed off the edge as above, the risk gate still kept about 700
violations after ten routing iterations, and a run of three iterations left
3,132 of its 3,229 violations within 1 um of the pin sides, mostly M4
spacing and end-of-line rules. The layout
therefore reads copies of these abstracts, written by
``syn/pnr/regfile_lef.py`` into the build folder, in which the M4
obstruction covers the whole macro as it does in the platform's fakeram
abstracts. This only takes room from the router and changes no pin. With it
the risk gate and the event log route with no violation.

Port budgets
------------

A signal between two units leaves a register of one block and reaches a
register of another, so its path must fit one period across both layouts.
The SDC gives each such signal the time after the clock edge by which it is
valid at the block boundary. The driving block must meet that time at its
output (output delay of the period less that time), and the receiving block
takes it as its input delay, so the two layouts together never take more
than 2,560 ps. The minimum delays give every port 50 ps as the least
arrival, which the driving block must keep and the receiving block may count
on.

Both times count from the clock at a register of the block
(``-reference_pin`` of the first edge-triggered register), not from its
clock port, because the chip's clock tree is to bring every register of
every block the same latency. Timed from the port, a block's own tree latency
(about 540 ps in the index estimator) would be taken from its outputs and
wrongly given to its inputs.

.. list-table::
   :header-rows: 1

   * - Signals
     - Valid at the boundary
     - Driving block
     - Receiving block
   * - every unit output not listed below (registered), and the reset
     - 640 ps
     - 640 ps
     - 1,920 ps
   * - register responses (``reg_rsp``)
     - 1,800 ps
     - 1,160 ps from ``reg_req`` to ``reg_rsp``
     - 760 ps
   * - order transmitter room flag (``order_room``)
     - 1,280 ps
     - 640 ps from ``order_i`` to ``order_room_o``
     - 1,280 ps

The default was chosen by timing nine of the synthesized blocks from their
ports (``control``, ``decision``, ``event_log``, ``feed_decoder_0`` and
``_1``, ``fut_book``, ``hdr_parser_0`` and ``_1``, ``tcp_session``). Every
output but the two listed comes from a register with at most about 320 ps of
logic or fanout behind it (``reg_req`` of the control block), and up to about
1,400 ps of logic lies between an input port and the first register (feed
decoder beat, header parser beat, event log records). A register target
answers in the cycle of its request, so its response is logic of the request,
and the control block merges the 23 responses in about 470 ps of logic before
its register. With the response at 1,600 ps, the feed decoders' synthesis met
the request-to-response path by only 4 to 8 ps, so it is given 1,800 ps. The
order transmitter's room flag depends on the order it takes in the same cycle,
and the risk gate checks it before its order register. Because every block
meets these times in its own layout, the budgets of the two ends of a
crossing always add up to one period.

The reset of a block comes from the reset synchronizer of ``lpt_top`` and is
timed as a registered input into every clear (recovery and removal).

Timing exceptions
-----------------

There is no timing exception in the SDC. The floorplan stage removes the
buffers of synthesis in place of its timing repair (``REMOVE_ABC_BUFFERS``),
because the reset drives every clear of a
block unbuffered until placement builds its tree, and its recovery paths miss
by far until then. Placement, the clock tree stage and global routing repair
timing as usual.

Results
-------

Every block routes with no DRC violation and no unrouted net, and meets setup
and hold at both corners (``make pnr``). The rows of the nine blocks whose RTL
changed for the feed lines A and B (``index_est``, ``feed_decoder_0`` to
``_2``, ``hdr_parser_0`` to ``_2``, ``inst_lookup`` and ``fut_book``) come
from one ``make pnr`` with ``PNR_BLOCKS`` naming those nine blocks and the
defaults otherwise, at commit ``8fe20f1``, and their equivalence from one ``make
pnr-eq`` on the same layouts. The rows of the other ten blocks come from the
complete run of all 19 blocks at commit ``6509bd7`` and the ``make pnr-eq``
on its layouts. The source files of their units did not change between the
two commits, and the package change adds fields only to the beat, record and
lookup types, which none of them uses. ``make eq-rtl EQ_REV=6509bd7
EQ_PARAMETERS=-`` proved ``lpt_decision``, ``lpt_kalman``, ``lpt_order_tx``,
``lpt_tcp_session``, ``lpt_time``, ``lpt_rx_mac`` and ``lpt_tx_idle`` of the
default build unchanged against that commit. The same check did not run on
``lpt_risk_gate`` and ``lpt_event_log``, whose register-file macros it
cannot read, nor on ``lpt_csr`` and ``lpt_rx_pcs``, whose old reference
holds an unknown value. The complete run at commit ``96ddfc7`` with the
release 1.0 RTL, constraints and layout settings, and earlier runs of single
blocks gave the same figures as commit ``6509bd7`` for every block.

.. list-table::
   :header-rows: 1

   * - Block
     - Area (um2)
     - Utilization
     - Cells
     - Macros
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted nets
     - Equivalence
   * - ``index_est``
     - 124,702
     - 41.1%
     - 165,135
     - 8
     - 136.6
     - 34.3
     - 444.6
     - 16.8
     - 0
     - 0 of 166,571
     - proved
   * - ``feed_decoder_2``
     - 27,493
     - 43.4%
     - 77,618
     - 0
     - 221.5
     - 29.8
     - 462.0
     - 22.5
     - 0
     - 0 of 76,279
     - proved
   * - ``kalman``
     - 18,658
     - 43.0%
     - 51,022
     - 0
     - 204.1
     - 51.3
     - 532.0
     - 20.7
     - 0
     - 0 of 53,028
     - proved
   * - ``risk_gate``
     - 22,665
     - 44.6%
     - 55,730
     - 6
     - 191.9
     - 24.9
     - 503.7
     - 17.3
     - 0
     - 0 of 54,352
     - proved
   * - ``feed_decoder_0``
     - 23,098
     - 42.9%
     - 62,474
     - 0
     - 383.4
     - 31.1
     - 532.5
     - 22.3
     - 0
     - 0 of 60,887
     - proved
   * - ``feed_decoder_1``
     - 23,044
     - 43.1%
     - 62,462
     - 0
     - 333.2
     - 29.5
     - 534.2
     - 22.0
     - 0
     - 0 of 60,860
     - proved
   * - ``order_tx``
     - 14,600
     - 44.4%
     - 43,981
     - 0
     - 325.8
     - 34.5
     - 501.8
     - 18.0
     - 0
     - 0 of 43,572
     - proved
   * - ``event_log``
     - 30,762
     - 27.3%
     - 43,764
     - 22
     - 420.1
     - 19.7
     - 535.5
     - 10.6
     - 0
     - 0 of 44,063
     - proved
   * - ``decision``
     - 14,068
     - 44.0%
     - 38,750
     - 0
     - 219.3
     - 29.1
     - 539.0
     - 17.2
     - 0
     - 0 of 41,478
     - proved
   * - ``hdr_parser_2``
     - 11,797
     - 43.8%
     - 33,701
     - 0
     - 122.9
     - 28.3
     - 530.1
     - 25.3
     - 0
     - 0 of 32,757
     - proved
   * - ``hdr_parser_0``
     - 10,678
     - 43.1%
     - 29,516
     - 0
     - 202.7
     - 28.5
     - 528.6
     - 28.6
     - 0
     - 0 of 28,511
     - proved
   * - ``hdr_parser_1``
     - 10,678
     - 43.1%
     - 29,516
     - 0
     - 202.7
     - 28.5
     - 528.6
     - 28.6
     - 0
     - 0 of 28,511
     - proved
   * - ``inst_lookup``
     - 90,408
     - 40.9%
     - 22,657
     - 48
     - 349.7
     - 23.7
     - 507.0
     - 21.1
     - 0
     - 0 of 20,001
     - proved
   * - ``rx_0``
     - 3,162
     - 45.0%
     - 9,424
     - 0
     - 409.1
     - 33.0
     - 529.6
     - 20.9
     - 0
     - 0 of 9,079
     - proved
   * - ``rx_1``
     - 3,162
     - 45.0%
     - 9,397
     - 0
     - 405.1
     - 32.6
     - 528.7
     - 21.3
     - 0
     - 0 of 9,052
     - proved
   * - ``rx_2``
     - 3,162
     - 45.0%
     - 9,381
     - 0
     - 386.8
     - 32.9
     - 525.4
     - 21.5
     - 0
     - 0 of 9,036
     - proved
   * - ``control``
     - 3,689
     - 35.6%
     - 9,048
     - 0
     - 245.3
     - 53.2
     - 468.2
     - 21.0
     - 0
     - 0 of 9,454
     - proved
   * - ``fut_book``
     - 4,286
     - 43.6%
     - 11,353
     - 0
     - 441.0
     - 33.1
     - 546.2
     - 18.5
     - 0
     - 0 of 10,987
     - proved
   * - ``tcp_session``
     - 1,709
     - 48.9%
     - 5,371
     - 0
     - 283.2
     - 30.0
     - 524.2
     - 18.1
     - 0
     - 0 of 5,283
     - proved

Cells are the standard cells of the routed block with taps, ties and repair
buffers, without fillers, and the area is that of the die. Slacks are in
picoseconds, from the final report timed with extracted parasitics.

The layout of the nine changed blocks at commit ``8fe20f1`` took 809 s of
wall time by its own count, two layouts at a time on two cores each, with the
synthesis of the nine blocks included, from 58 s (``fut_book``) to 362 s
(``index_est``) a layout, beside simulation jobs on the other cores.

The complete ``make pnr`` at commit ``6509bd7`` took 4,432 s of wall time by its own count, two
layouts at a time on two cores each. Synthesis of the 19 blocks took about
990 s of it, and the layouts took from 70 s (``fut_book``) to 2,109 s
(``index_est``) each. A CI run and simulation jobs shared the eight-core
machine for the first hour, with a load of 20 to 35, which slowed the block
synthesis and the first layouts most. The run at commit ``96ddfc7`` took
3,311 s under a load of up to about 28, and an earlier complete run at commit
``a662660``, beside jobs of about four more cores, took 2,849 s and gave the
same figures for every block whose RTL and constraints have not changed
since.

Checks
------

``make pnr-check`` (the last step of ``make pnr``) reads every block's
reports with ``syn/pnr/check_layout.py`` and prints one table. It fails on a
missing report, section or figure, a GDS that is missing or empty, a final
report that was not timed from extracted parasitics, a negative setup or hold
slack at ``WC`` or ``BC``, a router DRC violation or an unrouted net. The
slack of each corner, the count of unrouted nets and the source of the
parasitics are written by ``syn/pnr/report_layout.tcl`` after the final
report of the flow.

Netlist checks
--------------

Equivalence
~~~~~~~~~~~

``make pnr-eq`` proves the routed netlist of each block (``6_final.v`` of its
layout) equal to the block's RTL. The reference is the block's wrapper in
``syn/pnr/blocks`` over ``rtl/lpt_reduced.f``, read as written and not
optimized, so that its parameters are those of the unit in ``lpt_top``. The
macros are compared at their pins. The stages that synthesis kept for the
block guide the search, and nothing in them is taken as proved.

The proof is one way. Every power-up state of the netlist must act as some
state of the RTL, in every cycle and on every output and macro pin, and
registers are matched freely, because synthesis merges, drops and duplicates
them. The memory wrappers give an unknown value where a macro leaves its read
data undefined. In the blocks whose reference holds such a value (RTL
unknowns allowed, below) the netlist may give any value in its place, and
every other block is proved without this allowance.

A block passes only when the checker ends with a proof. A difference, no
answer within the budget, a refused input, a crash, a kill or a missing
netlist fails the block, and the target fails if any block fails or has no
result. It prints one line per block as each ends and a table of all blocks
at the end.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``PNR_EQ_JOBS``
     - 2
     - blocks run side by side
   * - ``PNR_EQ_THREADS``
     - 1
     - threads of each block's run
   * - ``PNR_EQ_BUDGET``
     - 1200
     - wall budget of each block in seconds (``PNR_EQ_BUDGET_<block>`` sets
       one block's own)
   * - ``PNR_EQ_MEM_GB``
     - 4
     - memory budget of each block's run
   * - ``PNR_EQ_NETLIST``
     - ``routed``
     - ``synth`` proves the synthesized netlists instead
   * - ``PNR_EQ_FROM``
     - ``$(BUILD)``
     - build folder that holds the layouts

Results
^^^^^^^

The routed netlists of all 19 blocks are proved equal to their RTL. For the
nine blocks laid out again at commit ``8fe20f1``, the routed column comes from
one ``make pnr-eq PNR_EQ_JOBS=3`` with ``PNR_BLOCKS`` naming them, on those
layouts, which took 172 s of wall time, and the synthesized column from the
same call with ``PNR_EQ_NETLIST=synth`` on their synthesis, which took 152 s.
For the other ten blocks the routed column comes from one ``make pnr-eq
PNR_EQ_JOBS=3`` over all 19 blocks on the layouts of the complete run above,
at commit ``6509bd7``, which took
464 s of wall time. Each block ran on one thread within the default budget of
1,200 s, and the risk gate, the longest, took 462 s. The same call on the
layouts of commit ``96ddfc7`` took 314 s (295 s for the risk gate), and
earlier routed checks of the risk gate with the same layout figures took
446 s, 352 s and 202 s, beside other jobs.

For the other ten blocks the synthesized column comes from one ``make pnr-eq
PNR_EQ_JOBS=3 PNR_EQ_NETLIST=synth`` over all 19 blocks at commit ``6509bd7``, on the
synthesis of the complete layout run, which took 1,489 s of wall time while
a CI run shared the machine with a load of about 28. It proved 18 blocks and
gave no answer for the risk gate within its budget of 1,200 s. A second call
for the risk gate alone (``make pnr-eq PNR_BLOCKS=risk_gate
PNR_EQ_NETLIST=synth``) on the quiet machine proved it in 317 s, which is the
figure of its row. The checker's times of the 18 blocks in the first call are
three to four times those of the same blocks on a quiet machine.
Outputs and macro pins are the compare points of the routed run, and times
are the checker's own.

.. list-table::
   :header-rows: 1

   * - Block
     - Outputs
     - Macro pins
     - RTL unknowns
     - Synthesized netlist
     - Routed netlist
   * - ``index_est``
     - 1,493
     - 424
     - allowed
     - proved, 114 s
     - proved, 131 s
   * - ``feed_decoder_2``
     - 648
     - 0
     - none
     - proved, 90 s
     - proved, 105 s
   * - ``kalman``
     - 546
     - 0
     - none
     - proved, 242 s
     - proved, 81 s
   * - ``risk_gate``
     - 1,041
     - 876
     - none
     - proved, 317 s
     - proved, 462 s
   * - ``feed_decoder_0``
     - 383
     - 0
     - none
     - proved, 60 s
     - proved, 66 s
   * - ``feed_decoder_1``
     - 383
     - 0
     - none
     - proved, 61 s
     - proved, 72 s
   * - ``order_tx``
     - 1,189
     - 0
     - none
     - proved, 211 s
     - proved, 72 s
   * - ``event_log``
     - 110
     - 2,332
     - allowed
     - proved, 180 s
     - proved, 48 s
   * - ``decision``
     - 867
     - 0
     - none
     - proved, 125 s
     - proved, 40 s
   * - ``hdr_parser_2``
     - 398
     - 0
     - none
     - proved, 27 s
     - proved, 25 s
   * - ``hdr_parser_0``
     - 398
     - 0
     - none
     - proved, 18 s
     - proved, 24 s
   * - ``hdr_parser_1``
     - 398
     - 0
     - none
     - proved, 19 s
     - proved, 23 s
   * - ``inst_lookup``
     - 614
     - 3,600
     - none
     - proved, 6 s
     - proved, 6 s
   * - ``rx_0``
     - 338
     - 0
     - allowed
     - proved, 48 s
     - proved, 11 s
   * - ``rx_1``
     - 338
     - 0
     - allowed
     - proved, 54 s
     - proved, 11 s
   * - ``rx_2``
     - 338
     - 0
     - allowed
     - proved, 56 s
     - proved, 12 s
   * - ``control``
     - 1,463
     - 0
     - allowed
     - proved, 43 s
     - proved, 10 s
   * - ``fut_book``
     - 1,151
     - 0
     - none
     - proved, 4 s
     - proved, 4 s
   * - ``tcp_session``
     - 443
     - 0
     - none
     - proved, 19 s
     - proved, 4 s

The risk gate's synthesis keeps the sum of its position limit check
(``excess`` in ``lpt_risk_gate``, the signed sum of position, open quantity
and order quantity less the limit) as one 51-bit net, by a ``set_dont_touch``
in ``syn/pnr/blocks/lpt_blk_risk_gate.sdc`` that no other block and no layout
step reads. Left free, synthesis merges the four-term sum into its comparison
with zero, and the check of the block then gave no answer. The routed
netlist left 16,421 compare points undecided after 1,190 s on one thread, and
the synthesized netlist gave no answer after 1,200 s and 2,400 s on one
thread, from a synthesis that leaves out the rewrites hardest to prove
(1,500 s), in a proof from reset (900 s) and on two threads (stopped after
1,800 s). The first undecided points, the pins of the response queue's
register files, do not show the cause, because the queue alone is proved in
5 s.

The cause was found by checks outside any target on wrappers of the gate's parts,
synthesized alone at their reduced-build parameters into a scratch folder,
each with the same job as ``make pnr-eq`` and a budget of 200 s to 300 s
(900 s for the whole block). They are not part of a target.

.. list-table::
   :header-rows: 1

   * - Design checked
     - Result
   * - ``lpt_risk_events``, ``lpt_resp_queue``, ``lpt_risk_regs`` and
       ``lpt_risk_resp``, each alone
     - proved in 2 s, 5 s, 5 s and 17 s
   * - the gate with an order table of 8 entries
     - no answer, also with every register kept one to one and with the
       position slots above the build's contracts kept out of the reads
   * - the same, with the position or the open quantity held at zero, or the
       position left out of the sum
     - proved in 37 s to 62 s
   * - the same, with the sum written as one sum for each side
     - no answer
   * - the same, synthesized with late selects or choice trees left as
       written
     - no answer
   * - the same, with the one-bit result of the comparison kept as a net
     - no answer
   * - the same, with the sum kept as a net
     - proved in 30 s
   * - the whole block, with the sum kept as a net
     - proved in 298 s

The constraint adds no register. After synthesis the block has 98 cells
fewer and 18.5 um2 more cell area, and the estimated slack falls from 76 ps
to 50 ps. After layout it meets timing at both corners with the figures of
the table above.

A copy of the synthesized ``tcp_session`` netlist with one AND2 changed to an
OR2 was reported as not equivalent in 30 s, which shows that the check can
fail. It was run once and is not part of a target. Two copies of the
routed risk gate netlist were also run outside any target, each with one inverter
changed to a buffer and a budget of 600 s. With the change before
``halt_o`` the check reported a difference in 288 s. With the change on one
bit of the position limit sum it gave no answer within its 600 s budget, so the block
fails, but no counterexample was found.

The reset synchronizer and the few gates of ``lpt_top`` lie in no block, so
no equivalence proof covers them.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The gate-level runs use the netlist of the whole reduced build, which ``make
pnr-synth-top`` synthesizes at the slow corner (614,029 cells, 141,497 of them
registers, in the run below at commit ``8fe20f1``). It is not laid out. Both
runs below used that netlist, ``make gls`` with the make file of commit
``634e1f3``, which adds ``ab_fill_basic`` to its tests. Release 1.0 gave
526,556 cells and 118,555 registers at commit ``6509bd7``, and the same two
checks passed on that netlist with ``orders_directed`` alone.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - ``orders_directed`` and ``ab_fill_basic`` on the synthesized
       netlist against the C model
     - ``make gls``
     - passed: 8 orders at a latency of 29 cycles and 11 report records
       compared in ``orders_directed``, 3 orders at 29 cycles and 10 records
       in ``ab_fill_basic``
   * - every output known after reset, from unknown values
     - ``make gls-xstart``
     - passed: 15 output ports, every control output known in each of 256
       cycles after the reset

``make gls`` runs the tests of ``GLS_TESTS`` in the top-level testbench with ``TB_REDUCED`` and
``TB_NETLIST`` defined, the netlist, the cell models of the platform and the
macro models of ``rtl/macros`` in place of the RTL, without timing checks.
Under ``TB_NETLIST`` the testbench leaves out its cover points and the forced
verdict of the session tests, because both reach nets inside the engine that a
flat netlist does not keep. A session test that asks for the forced verdict
fails on a netlist.

``make gls-xstart`` starts the netlist from unknown values with every input
idle, holds the reset for 16 cycles and samples each output port in the 256
cycles after its release. ``dv/gls/xstart_ports.txt`` lists every output port
as a control or a data output. A control output that is unknown in any of
those cycles fails the check, and so does a port missing from the run or the
list. A data output is reported only, because it is defined only where its
valid is asserted. The run must also see unknown outputs before the reset,
which shows that it did start from unknown values.

Synthesis of the default build
------------------------------

``make synth`` synthesizes the default build of ``rtl/lpt.f`` flattened at
the slow corner, and then a second time with every module kept whole, so that
its cell report gives each unit's own cells and registers. The flattened run
gives 678,867 cells (151,808 registers) and meets the clock of 2.560 ns with
58 ps to spare by the synthesis estimate of the layout, with the latest path
in a multiplier of the index estimator. The run reports only that path, so
every other path, the estimator's accumulator loop and the 64-bit number
compares of the decoder, estimator and book among them, meets the clock with
at least that margin by the same estimate. The layouts of the changed blocks
in the reduced build give their own slack (Results above). The second run gives a somewhat
larger total. Both come from one ``make synth`` at commit ``17afb47``, whose
RTL is that of the feed lines A and B. Release 1.0 gave 611,561 cells
(137,220 registers) and 39 ps of margin at commit ``e3221f0``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Registers
   * - ``lpt_feed_decoder``
     - 3
     - 176,656
     - 35,322
   * - ``lpt_decision``
     - 1
     - 113,899
     - 31,475
   * - ``lpt_index_est``
     - 1
     - 88,428
     - 15,676
   * - ``lpt_hdr_parser``
     - 3
     - 79,831
     - 16,256
   * - ``lpt_kalman``
     - 1
     - 64,368
     - 13,097
   * - ``lpt_risk_gate``
     - 1
     - 54,469
     - 10,658
   * - ``lpt_order_tx``
     - 1
     - 37,811
     - 8,241
   * - ``lpt_event_log``
     - 1
     - 30,954
     - 7,472
   * - ``lpt_fut_book``
     - 1
     - 15,382
     - 5,257
   * - ``lpt_rx_mac``
     - 3
     - 14,684
     - 2,832
   * - ``lpt_inst_lookup``
     - 2
     - 10,267
     - 2,186
   * - ``lpt_rx_pcs``
     - 3
     - 7,408
     - 1,500
   * - ``lpt_time``
     - 1
     - 4,225
     - 920
   * - ``lpt_tcp_session``
     - 1
     - 3,607
     - 857
   * - ``lpt_csr``
     - 1
     - 1,267
     - 226
   * - ``lpt_tx_idle``
     - 2
     - 504
     - 244
   * - ``lpt_reset_sync``
     - 1
     - 4
     - 2
   * - top level
     - 1
     - 89
     - 0
   * - total
     - 28
     - 703,853
     - 152,221
