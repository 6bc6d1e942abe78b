Layout
======

The layout is of the reduced build of ``rtl/lpt_reduced.f`` (1 index of 64
constituents, 2 contracts), taken unit by unit. The reduced build with three
ports was about 614,000 cells with 84 macros (614,029 by ``make
pnr-synth-top`` at commit ``8fe20f1``), far past the 40,000-cell size of one
layout, because the receive lanes, parsers, feed decoders, decision unit and
risk gate do not shrink with the index and contract counts. The second order
port adds the blocks of its lane and session to that.

Each unit that ``lpt_top`` instances is laid out as a block of its own, at the
parameters and types it has in the reduced build. A unit that is instanced
with the same parameters on several ports is laid out once. A unit whose
``Port``, ``Lane`` or ``Session`` parameter differs between its instances is
laid out once for each value. The small units of the host path (register
block, time, one idle transmitter and the failover unit) share the control
block. Each session unit has a block of its own, because the two sessions
differ in their parameter and in the link input, which ``lpt_top`` ties high
for session 0. A unit is not cut below its own top, even past 40,000 cells,
because every crossing inside it would need a port budget of its own. The top of
each block is a thin wrapper in ``syn/pnr/blocks`` that instances the unit as
``lpt_top`` does. An output that ``lpt_top`` leaves open and an input that it
ties off are left open and tied off in the wrapper too, and every other unit
port is a block port. Synthesis, layout and the equivalence check of a block
share that top.

``lpt_top``'s own wiring and its few gates are not laid out. These are the
reset synchronizer, the AND of the three ``init_done`` outputs, the link
state of each decoder and of port 3, the OR of the two cash ports' inhibit
masks, the session select of each transmitter's orders and the session halt
of the risk gate (about 80 cells before the second order port).

Blocks
------

.. list-table::
   :header-rows: 1

   * - Block
     - Units and parameters
     - Cells after synthesis
     - Layout
   * - ``index_est``
     - ``lpt_index_est``
     - 143,276
     - changed RTL
   * - ``feed_decoder_2``
     - ``lpt_feed_decoder``, ``Port`` 2 (futures and responses)
     - 66,197
     - changed RTL
   * - ``risk_gate``
     - ``lpt_risk_gate``
     - 60,124
     - changed RTL
   * - ``event_log``
     - ``lpt_event_log``
     - 54,942
     - changed RTL
   * - ``feed_decoder_0``, ``feed_decoder_1``
     - ``lpt_feed_decoder``, ``Port`` 0 and 1 (cash ports)
     - 54,008 and 53,395
     - changed RTL
   * - ``kalman``
     - ``lpt_kalman`` (basis filter)
     - 43,426
     - release 1.1
   * - ``order_tx_0``, ``order_tx_1``
     - ``lpt_order_tx``, ``Session`` 0 (port 2) and 1 (port 3)
     - 40,113 and 39,885
     - changed RTL, new block
   * - ``decision``
     - ``lpt_decision``
     - 31,562
     - new port budget (``halt_i``)
   * - ``hdr_parser_2``
     - ``lpt_hdr_parser``, ``Port`` 2 (with the session's segment decode)
     - 27,810
     - changed RTL
   * - ``hdr_parser_0``, ``hdr_parser_1``
     - ``lpt_hdr_parser``, ``Port`` 0 and 1
     - 25,223 each
     - changed RTL
   * - ``resp_decoder``
     - ``lpt_resp_decoder`` (port 3)
     - 22,098
     - new block
   * - ``inst_lookup``
     - ``lpt_inst_lookup``, ``Lane`` 0 and 1
     - 10,030
     - release 1.1
   * - ``fut_book``
     - ``lpt_fut_book``
     - 9,191
     - changed RTL
   * - ``control``
     - ``lpt_csr``, ``lpt_time`` and ``lpt_failover`` (both register
       targets joined inside the block) and one ``lpt_tx_idle``
     - 8,930
     - changed RTL, new unit
   * - ``rx_0``, ``rx_1``, ``rx_2``, ``rx_3``
     - ``lpt_rx_pcs`` and ``lpt_rx_mac`` of one port, ``Port`` 0 to 3
     - 7,465 each
     - changed RTL, new block
   * - ``hdr_parser_3``
     - ``lpt_hdr_parser``, ``Port`` 3 (segment decode only, no
       message groups)
     - 5,624
     - new block
   * - ``tcp_session_0``, ``tcp_session_1``
     - ``lpt_tcp_session``, ``Session`` 0 (link tied high) and 1
     - 3,980 and 4,062
     - changed RTL, new block

The event log and the transmitter of session 0 pass 40,000 cells for the
first time. The log takes the reports, response records and segments of two
sessions, with twice the register files, and the transmitter gained the
handling of a failed session. Both are laid out whole, as the larger units
above are, because a cut inside a unit would need port budgets of its own,
and both close at the common settings (Results below).

``syn/pnr/blocks.mk`` lists the blocks with their tops, wrappers and netlists.
``make pnr`` synthesizes every block and then lays them out two at a time on
two cores each (``PNR_JOBS`` and ``PNR_CORES``), about largest first, and the
synthesis takes ``SYNTH_THREADS`` threads. ``make pnr
PNR_BLOCKS=tcp_session_0`` runs one block alone, and ``make pnr-synth-NAME``,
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
       bands leave no rows, and for ``control``, whose 3,019 ports need the
       longer core edge), square core, placement density 0.55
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
(212 pins along 33.6 um on ``fakeregfile_128x64``, twelve of which hold the
risk gate's two response queues, and 154 along 16.8 um on
``fakeregfile_32x46``, of which the event log has 44).
``syn/pnr/place_regfiles.tcl`` places these macros before the macro placer
runs. It sets them in two bands 10 um inside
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
   * - failover state (``fo_o`` of the control block, ``fo_i`` of the risk
       gate, ``fail_i`` and ``down_i`` of the transmitters)
     - 960 ps
     - 320 ps from ``session_fail_i`` to ``fo_o``
     - 1,600 ps
   * - transmitter report (``report_o``, ``sent_i`` of the risk gate,
       ``report_i`` of the event log)
     - 1,280 ps
     - 320 ps from ``fail_i`` to ``report_o``
     - 1,280 ps
   * - risk gate halt (``halt_o`` of the risk gate, ``halt_i`` of the
       decision unit)
     - 1,280 ps
     - 320 ps from ``fo_i`` to ``halt_o``
     - 1,280 ps

The default was chosen by timing nine of the synthesized blocks from their
ports (``control``, ``decision``, ``event_log``, ``feed_decoder_0`` and
``_1``, ``fut_book``, ``hdr_parser_0`` and ``_1``, ``tcp_session``). Every
output but those listed comes from a register with at most about 320 ps of
logic or fanout behind it (``reg_req`` of the control block), and up to about
1,400 ps of logic lies between an input port and the first register (feed
decoder beat, header parser beat, event log records). A register target
answers in the cycle of its request, so its response is logic of the request,
and the control block merges the responses before its register (about 470 ps
of logic with the 23 targets of release 1.1, which are 30 now). With the
response at 1,600 ps, the feed decoders' synthesis met
the request-to-response path by only 4 to 8 ps, so it is given 1,800 ps. The
order transmitter's room flag depends on the order it takes in the same cycle,
and the risk gate checks it before its order register. Because every block
meets these times in its own layout, the budgets of the two ends of a
crossing always add up to one period.

A session failure crosses three blocks in the cycle in which it leaves the
register of its session unit. The failover unit in the control block passes
it on as ``fo_o.fail``, a transmitter turns its report of that cycle into an
orphan (``report_o.resolve``), and the risk gate and the event log register
the report. The failover halt also reaches the risk gate's ``halt_o`` without
a register, and the decision unit checks it before its own. Synthesis of the
transmitters and of the risk gate gave these paths as their latest, missing
the clock, until each crossing had a time of its own. The failover state and
the two outputs that depend on it are therefore given the later times of the
table, with 320 ps for each unit on the way. The later halt time applies only
to the block whose inputs hold the failover state (the risk gate), because
the session units' own ``halt_o`` is a register.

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

Every block routes with no DRC violation and no unrouted net, meets setup
and hold at both corners, and has its routed netlist proved equal to its RTL
(``make pnr`` and ``make pnr-eq``). The last column of the second table names
the run of each row. Runs 1 to 6 are calls of ``make pnr`` with ``PNR_BLOCKS``
naming the blocks of the second order port and of every unit whose RTL or
port budget changed since release 1.1, with the job, core and thread counts
below and the defaults otherwise. Run 5 laid out the risk gate again after
its release decisions moved a cycle earlier to meet the clock of the default
build, and its row replaces that of run 4. Run 6 laid out the three feed
decoders again after the sequence tracker's packet-end sum was widened to 65
bits, and their rows replaced those of run 4. Run 7 laid out the three feed
decoders, the index estimator and the futures book again after their
compares of sequence numbers took the order modulo 2^64, and their rows
replace those of run 6 and of release 1.1.

.. list-table::
   :header-rows: 1

   * - Run
     - Blocks
     - RTL of commit
     - Options
     - Wall time
   * - 1
     - ``rx_0`` to ``rx_3``, ``hdr_parser_0`` to ``hdr_parser_3``
     - ``3bb30f4``
     - ``PNR_JOBS=3 PNR_CORES=1 SYNTH_THREADS=3``
     - 403 s
   * - 2
     - ``control``, ``order_tx_0``, ``order_tx_1``
     - ``3bb30f4``
     - ``PNR_JOBS=3 PNR_CORES=1 SYNTH_THREADS=3``
     - 315 s
   * - 3
     - ``decision``
     - ``3bb30f4``
     - ``PNR_JOBS=1 PNR_CORES=1 SYNTH_THREADS=1``
     - 249 s
   * - 4
     - ``risk_gate``, ``event_log``, ``feed_decoder_0`` to ``feed_decoder_2``,
       ``resp_decoder``, ``tcp_session_0``, ``tcp_session_1``
     - ``42d3435``
     - ``PNR_JOBS=3 PNR_CORES=1 SYNTH_THREADS=3``
     - 615 s
   * - 5
     - ``risk_gate``
     - ``15df9f7``
     - ``PNR_JOBS=1 PNR_CORES=3``
     - 130 s
   * - 6
     - ``feed_decoder_0`` to ``feed_decoder_2``
     - ``962176b``
     - ``PNR_JOBS=2 PNR_CORES=1 SYNTH_THREADS=2``
     - 318 s
   * - 7
     - ``index_est``, ``feed_decoder_0`` to ``feed_decoder_2``, ``fut_book``
     - ``649ac82``
     - ``PNR_JOBS=2 PNR_CORES=2 SYNTH_THREADS=2``
     - 1,018 s

Run 1 also held the control block and the two transmitters. The control
block stopped at pin placement, because its 3,019 ports did not fit round a
core of 30%, and the transmitters were laid out from netlists synthesized
under an earlier failover budget. Run 2 laid out all three again with the
settings and budgets given here. The rows of ``rx_0`` to ``rx_2`` equal those
of release 1.1, because the change of ``lpt_rx_pcs`` alters only the event
source of port 3.

The rows marked with a commit keep the figures of release 1.1
(``inst_lookup`` from the run at ``8fe20f1``, ``kalman`` from the complete
run at ``6509bd7``). The source files of their units have not changed
since, a search of those files finds none of the constants, types, fields
and functions that the package changes added or altered, and neither block
has a port that the new budgets name. For ``kalman`` the chain starts at
commit ``6509bd7``, against which ``make eq-rtl`` proved ``lpt_kalman``
unchanged for release 1.1. The RTL of runs 1 to 3 is also that of run 4 for
their blocks, because the commits between them change only the feed and
response decoders and the session unit. The RTL of run 4 is that of run 5
for every block but the risk gate, the RTL of run 5 is that of run 6 for
every block but the feed decoders, because the commits between them change
only the sequence tracker and the record extractor of the feed decoder, and
the RTL of run 6 is that of run 7 for every block but those of run 7,
because the commits between them change only the sequence tracker, the
checks of the fault unit and the extractor, the estimator lane, the futures
book and the package, which gains the function ``seq_after`` that only the
feed decoder and the estimator lane call. Later commits change only
assertions, which synthesis does not read.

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
     - Run
   * - ``index_est``
     - 124,508
     - 41.2%
     - 165,138
     - 8
     - 187.2
     - 35.3
     - 486.3
     - 21.2
     - 0
     - 0 of 166,885
     - proved
     - 7
   * - ``feed_decoder_2``
     - 27,763
     - 43.4%
     - 78,910
     - 0
     - 294.9
     - 26.3
     - 478.5
     - 21.9
     - 0
     - 0 of 77,570
     - proved
     - 7
   * - ``risk_gate``
     - 33,577
     - 43.9%
     - 77,162
     - 12
     - 161.6
     - 24.0
     - 243.1
     - 17.8
     - 0
     - 0 of 77,305
     - proved
     - 5
   * - ``event_log``
     - 52,396
     - 27.4%
     - 72,706
     - 44
     - 341.2
     - 26.5
     - 517.7
     - 24.9
     - 0
     - 0 of 73,979
     - proved
     - 4
   * - ``feed_decoder_0``
     - 23,196
     - 43.2%
     - 63,720
     - 0
     - 335.3
     - 28.9
     - 531.1
     - 23.6
     - 0
     - 0 of 62,117
     - proved
     - 7
   * - ``feed_decoder_1``
     - 23,111
     - 43.1%
     - 62,827
     - 0
     - 349.8
     - 30.6
     - 529.5
     - 26.4
     - 0
     - 0 of 61,222
     - proved
     - 7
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
     - ``6509bd7``
   * - ``order_tx_0``
     - 16,024
     - 43.5%
     - 47,523
     - 0
     - 123.8
     - 35.9
     - 217.0
     - 20.1
     - 0
     - 0 of 47,034
     - proved
     - 2
   * - ``order_tx_1``
     - 15,973
     - 43.6%
     - 47,484
     - 0
     - 201.6
     - 38.8
     - 261.7
     - 17.6
     - 0
     - 0 of 47,013
     - proved
     - 2
   * - ``decision``
     - 14,062
     - 43.9%
     - 38,310
     - 0
     - 192.4
     - 28.6
     - 536.1
     - 18.3
     - 0
     - 0 of 41,047
     - proved
     - 3
   * - ``hdr_parser_2``
     - 11,797
     - 43.6%
     - 33,449
     - 0
     - 134.8
     - 27.5
     - 533.8
     - 24.7
     - 0
     - 0 of 32,505
     - proved
     - 1
   * - ``hdr_parser_0``
     - 10,678
     - 43.2%
     - 29,635
     - 0
     - 185.5
     - 24.6
     - 527.3
     - 24.8
     - 0
     - 0 of 28,630
     - proved
     - 1
   * - ``hdr_parser_1``
     - 10,678
     - 43.2%
     - 29,635
     - 0
     - 185.5
     - 24.6
     - 527.3
     - 24.8
     - 0
     - 0 of 28,630
     - proved
     - 1
   * - ``resp_decoder``
     - 9,245
     - 43.6%
     - 26,326
     - 0
     - 177.4
     - 43.7
     - 496.5
     - 26.8
     - 0
     - 0 of 26,224
     - proved
     - 4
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
     - ``8fe20f1``
   * - ``fut_book``
     - 4,289
     - 43.7%
     - 11,413
     - 0
     - 438.8
     - 32.5
     - 546.7
     - 19.7
     - 0
     - 0 of 11,047
     - proved
     - 7
   * - ``control``
     - 5,886
     - 29.3%
     - 12,265
     - 0
     - 209.9
     - 53.2
     - 262.9
     - 20.7
     - 0
     - 0 of 12,707
     - proved
     - 2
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
     - 1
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
     - 1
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
     - 1
   * - ``rx_3``
     - 3,162
     - 45.0%
     - 9,384
     - 0
     - 408.6
     - 32.6
     - 530.5
     - 20.7
     - 0
     - 0 of 9,039
     - proved
     - 1
   * - ``hdr_parser_3``
     - 2,575
     - 46.8%
     - 7,649
     - 0
     - 210.0
     - 32.4
     - 537.3
     - 20.1
     - 0
     - 0 of 7,784
     - proved
     - 1
   * - ``tcp_session_0``
     - 1,845
     - 48.3%
     - 5,666
     - 0
     - 177.9
     - 51.6
     - 515.8
     - 18.8
     - 0
     - 0 of 5,570
     - proved
     - 4
   * - ``tcp_session_1``
     - 1,854
     - 48.1%
     - 5,786
     - 0
     - 200.8
     - 46.8
     - 520.5
     - 19.2
     - 0
     - 0 of 5,687
     - proved
     - 4

Cells are the standard cells of the routed block with taps, ties and repair
buffers, without fillers, and the area is that of the die. Slacks are in
picoseconds, from the final report timed with extracted parasitics.

Runs 1 to 4 laid out three blocks at a time on one core each, with the
synthesis of their blocks included in the wall time, beside simulation and
proof jobs on the other cores of the eight-core machine. A layout took from
49 s (``rx_3``) to 302 s (``feed_decoder_2``), about 100 s for each of the
three larger header parsers, 126 s for the control block, 215 s for the
event log, 238 s for the decision unit and for the risk gate, and about
295 s for each transmitter.

Run 6 laid out two blocks at a time on one core each, beside other jobs that
kept the eight-core machine at a load of about 4. Synthesis of its three
blocks took 20 s, and a layout took 148 s (``feed_decoder_1``), 150 s
(``feed_decoder_0``) and 176 s (``feed_decoder_2``).

Run 7 laid out two blocks at a time on two cores each, beside simulation and
proof jobs that kept the eight-core machine at a load of about 7. Synthesis of
its five blocks took 78 s, and a layout took 89 s (``fut_book``), 267 s
(``feed_decoder_1``), 349 s (``feed_decoder_0``), 386 s (``feed_decoder_2``)
and 673 s (``index_est``).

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

The routed netlists of all 24 blocks are proved equal to their RTL, each on
one thread within the default budget of 1,200 s. For the blocks of runs 1 to
7 the routed column comes from one ``make pnr-eq`` for each run, with ``PNR_BLOCKS``
naming its blocks and ``PNR_EQ_JOBS=2``, on that run's layouts. The
synthesized column comes from the same call with ``PNR_EQ_NETLIST=synth`` on
the run's synthesis, once for runs 1 to 3 together and once for each later
run.

.. list-table::
   :header-rows: 1

   * - Layout run
     - Routed netlists
     - Synthesized netlists
   * - 1
     - 69 s, at commit ``3bb30f4``
     - 173 s for runs 1 to 3, at commit ``d854cc2``
   * - 2
     - 104 s, at commit ``3bb30f4``
     - (with run 1)
   * - 3
     - 48 s, at commit ``d854cc2``
     - (with run 1)
   * - 4
     - 188 s, at commit ``bebce9e``
     - 185 s, at commit ``bebce9e``
   * - 5
     - 93 s, at commit ``15df9f7``
     - 131 s, at commit ``15df9f7``
   * - 6
     - 71 s, at commit ``962176b``
     - 62 s, at commit ``962176b``
   * - 7
     - 346 s, at commit ``649ac82``
     - 297 s, at commit ``649ac82``

The two blocks that keep their layouts of release 1.1 keep its proofs. For
``inst_lookup``, laid out at commit ``8fe20f1``, both columns come from
``make pnr-eq PNR_EQ_JOBS=3`` with ``PNR_BLOCKS`` naming the nine blocks of
that run (172 s on the routed netlists, 152 s on the synthesized ones). For
``kalman`` they come from the calls over all 19 blocks at commit
``6509bd7``. Outputs and
macro pins are the compare points of the routed run, and times are the
checker's own.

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
     - proved, 189 s
     - proved, 242 s
   * - ``feed_decoder_2``
     - 648
     - 0
     - none
     - proved, 151 s
     - proved, 202 s
   * - ``risk_gate``
     - 1,218
     - 1,752
     - none
     - proved, 130 s
     - proved, 92 s
   * - ``event_log``
     - 110
     - 4,664
     - allowed
     - proved, 37 s
     - proved, 40 s
   * - ``feed_decoder_0``
     - 383
     - 0
     - none
     - proved, 119 s
     - proved, 108 s
   * - ``feed_decoder_1``
     - 383
     - 0
     - none
     - proved, 105 s
     - proved, 102 s
   * - ``kalman``
     - 546
     - 0
     - none
     - proved, 242 s
     - proved, 81 s
   * - ``order_tx_0``
     - 1,195
     - 0
     - none
     - proved, 68 s
     - proved, 89 s
   * - ``order_tx_1``
     - 1,195
     - 0
     - none
     - proved, 70 s
     - proved, 77 s
   * - ``decision``
     - 867
     - 0
     - none
     - proved, 42 s
     - proved, 46 s
   * - ``hdr_parser_2``
     - 398
     - 0
     - none
     - proved, 38 s
     - proved, 22 s
   * - ``hdr_parser_0``
     - 398
     - 0
     - none
     - proved, 30 s
     - proved, 32 s
   * - ``hdr_parser_1``
     - 398
     - 0
     - none
     - proved, 27 s
     - proved, 26 s
   * - ``resp_decoder``
     - 361
     - 0
     - none
     - proved, 39 s
     - proved, 40 s
   * - ``inst_lookup``
     - 614
     - 3,600
     - none
     - proved, 6 s
     - proved, 6 s
   * - ``fut_book``
     - 1,151
     - 0
     - none
     - proved, 6 s
     - proved, 6 s
   * - ``control``
     - 1,899
     - 0
     - allowed
     - proved, 14 s
     - proved, 24 s
   * - ``rx_0``
     - 338
     - 0
     - allowed
     - proved, 8 s
     - proved, 6 s
   * - ``rx_1``
     - 338
     - 0
     - allowed
     - proved, 7 s
     - proved, 6 s
   * - ``rx_2``
     - 338
     - 0
     - allowed
     - proved, 8 s
     - proved, 6 s
   * - ``rx_3``
     - 338
     - 0
     - allowed
     - proved, 7 s
     - proved, 7 s
   * - ``hdr_parser_3``
     - 398
     - 0
     - none
     - proved, 14 s
     - proved, 11 s
   * - ``tcp_session_0``
     - 447
     - 0
     - none
     - proved, 2 s
     - proved, 3 s
   * - ``tcp_session_1``
     - 447
     - 0
     - none
     - proved, 2 s
     - proved, 3 s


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

A copy of the synthesized netlist of the release 1.1 session block
(``tcp_session``) with one AND2 changed to an OR2 was reported as not
equivalent in 30 s, which shows that the check can fail. It was run once and
is not part of a target. Two copies of the release 1.1 routed risk gate
netlist were also run outside any target, each with one inverter
changed to a buffer and a budget of 600 s. With the change before
``halt_o`` the check reported a difference in 288 s. With the change on one
bit of the position limit sum it gave no answer within its 600 s budget, so the block
fails, but no counterexample was found.

The reset synchronizer and the few gates of ``lpt_top`` lie in no block, so
no equivalence proof covers them.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The gate-level runs use the netlist of the whole reduced build, which ``make
pnr-synth-top`` synthesizes at the slow corner. It is not laid out. At
commit ``649ac82`` the netlist has 728,284 cells, 165,900 of them registers
(``SYNTH_THREADS=2``), and meets the clock with 64 ps to spare by the
synthesis estimate. Both checks below ran on that netlist, ``make gls`` and
``make gls-xstart``, and gave the same results as on the netlists of commits
``962176b`` (725,039 cells), ``15df9f7`` (725,289 cells) and ``d854cc2``
(728,925 cells). ``make gls GLS_TESTS="seq_wrap_gap seq_wrap_copy
seq_wrap_range seq_wrap_fill_newer"`` also passed on it, each test against
the C model with its orders at 29 cycles. Before the second port the same target gave 614,029
cells and 141,497 registers at commit ``8fe20f1``, and release 1.0 gave
526,556 cells and 118,555 registers at commit ``6509bd7``. Both checks passed
on those netlists, with ``orders_directed`` and ``ab_fill_basic`` at the first
and ``orders_directed`` alone at the second.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - ``orders_directed``, ``ab_fill_basic`` and ``review_fo6`` on the
       synthesized netlist against the C model
     - ``make gls``
     - passed: 8 orders at a latency of 29 cycles and 12 report records
       compared in ``orders_directed``, 3 orders at 29 cycles and 11 records
       in ``ab_fill_basic``, 13 orders and 89 records in ``review_fo6``
   * - every output known after reset, from unknown values
     - ``make gls-xstart``
     - passed: 15 output ports, ``tx_block_o`` and ``rx_slip_o`` of all four
       links among them, every control output known in each of 256 cycles
       after the reset

``review_fo6`` is the failover test of the list. It puts the active session
down in each cycle from three before to three after the encoding of an
order's start block, then near the order's frame end, in its pad beats and
behind a host frame, on both ports in turn. The transmitter's purge and FCS
poison, which the failure reaches through the failover unit in its down
cycle, therefore run on gates. The test needs neither the forced verdict nor
a cover point.

``make gls`` runs the tests of ``GLS_TESTS`` in the top-level testbench with ``TB_REDUCED`` and
``TB_NETLIST`` defined, the netlist, the cell models of the platform and the
macro models of ``rtl/macros`` in place of the RTL, without timing checks.
Under ``TB_NETLIST`` the testbench leaves out its cover points and the forced
verdict of the session tests, because both reach nets inside the engine that a
flat netlist does not keep. A session test that asks for the forced verdict
fails on a netlist. For the same reason the testbench's file list on a
netlist leaves out every file that binds a checker into ``lpt_top`` (the
two-port order checker). A bind into a unit's module binds nothing, because
the flat netlist holds no such module.

``make gls-xstart`` starts the netlist from unknown values with every input
idle, holds the reset for 16 cycles and samples each output port in the 256
cycles after its release. ``dv/gls/xstart_ports.txt`` lists every output port
as a control or a data output. A control output that is unknown in any of
those cycles fails the check, and so does a port missing from the run or the
list. A data output is reported only, because it is defined only where its
valid is asserted. The run must also see unknown outputs before the reset,
which shows that it did start from unknown values.

The netlist of the default build is not simulated, no run takes cell delays,
and ``fo_timeout`` and the other failover tests run on the RTL only. The
gate-level targets are not part of CI.

Output timing
~~~~~~~~~~~~~

The SerDes and the host launch the chip's inputs and capture its outputs on
the engine clock. The top-level SDCs (``syn/lpt.sdc`` of the default build,
``syn/pnr/lpt_reduced.sdc`` of the reduced build and ``syn/lpt_kalman.sdc`` of
the filter alone) give every input a least arrival of 50 ps after the edge and
every output a minimum output delay of -50 ps, so that an output must hold
its value for 50 ps after the edge. This is the least arrival of the block
SDC.

``make output-timing-NAME`` times setup and hold at every output of a
synthesized netlist under its own SDC, at the slow corner (``WC``) and at the
fast corner (``BC``, the libraries of the layout's ``BC`` corner), in the
router's timer. NAME is ``reduced`` for the netlist of ``make
pnr-synth-top``, ``default`` for that of ``make synth`` and ``kalman`` for
that of ``make synth-kalman``. ``syn/output_timing.tcl`` writes the worst path
to each output for each corner and check, and ``syn/check_output_timing.py``
reads that report. The target fails on a negative slack, a missing or cut-off
report, a line that the check cannot read, a corner and check with no timed
output, and an output that no path reaches unless only tie cells drive it.
It is not part of CI.

A synthesized netlist has an ideal clock, no wires, no load at its ports and
no hold repair, because synthesis does not repair hold. Its setup slack at the
outputs is therefore an estimate, and its hold slack is that before repair.
Without wires and loads the delays are shorter than after layout, so the hold
slack errs on the safe side. Which timing signs off hold at the outputs
depends on the build:

- In the reduced build, every output of ``lpt_top`` is an output of one block
  (``control``, ``rx_0`` to ``rx_3``, ``order_tx_0``, ``order_tx_1`` or
  ``event_log``) with no gate of ``lpt_top`` on its way. The block SDC gives
  that output the same 50 ps, counted from the clock at a register of the
  block, and the layout times it at both corners with its clock tree and
  extracted parasitics and repairs hold. The hold columns of the results
  table and ``make pnr-check`` therefore cover these outputs after repair, and
  ``make output-timing-reduced`` shows them before repair.
- The filter is laid out as the ``kalman`` block, whose outputs are timed and
  repaired under the block SDC in the same way. ``syn/lpt_kalman.sdc`` serves
  only the estimate of the filter alone.
- The default build is not laid out, so its check is the only timing of its
  outputs, and a hold miss in it stands until a layout repairs it.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Outputs timed (constant)
     - Setup WC / BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
     - Result
   * - ``reduced``
     - 372 (12)
     - 1,789.7 / 1,927.2
     - 20.2
     - -16.1
     - failed, 369 outputs below zero at ``BC``
   * - ``default``
     - 372 (12)
     - 1,804.4 / 1,933.5
     - 20.2
     - -16.1
     - failed, 369 outputs below zero at ``BC``
   * - ``kalman``
     - 546 (0)
     - 1,947.9 / 2,008.2
     - 30.3
     - -11.5
     - failed, every output below zero at ``BC``

The first two rows come from the netlists of ``make pnr-synth-top`` and
``make synth`` at commit ``649ac82``, and the filter's from ``make
synth-kalman`` at commit ``962176b``. The constant outputs
are ``m_axis_tkeep`` and the two low bits of each cash port's
``tx_block_o``. Every output that misses at ``BC`` comes from a register with
at most an inverter behind it, which take 34 ps to 48 ps there, less than the
50 ps. The misses range from -16.1 ps (bit 1 of each order port's
``tx_block_o``, straight from a register of the encoder) to -6.1 ps in both
builds and to -2.2 ps in the filter. Only the
three ready outputs of the register interface meet hold at ``BC`` (1.3 ps to
8.7 ps).

The layout of a block buffers its outputs and adds hold buffers where
needed, and the hold slack of its final report counts its outputs.

Synthesis of the default build
------------------------------

``make synth`` synthesizes the default build of ``rtl/lpt.f`` flattened at
the slow corner, and then a second time with every module kept whole, so that
its cell report gives each unit's own cells and registers. At commit
``649ac82`` the flattened run gives 797,846 cells (176,204 registers) and
meets the clock of 2.560 ns with 50 ps to spare by the synthesis estimate of
the layout, with the latest path in the risk gate from the fill total of a
response to the position of a contract. Both runs come from one ``make
synth`` at that commit with ``SYNTH_THREADS=2``, which took about 450 s of
wall time beside the layout of run 7. The target does not fail
on a negative slack, so a miss is seen only in its output.

The first run of the failover RTL, at commit ``945d579`` (196 s of wall time
with ``SYNTH_THREADS=2``), gave 810,926 cells (176,148 registers) and missed
the clock by 29 ps, with the latest path in the risk gate from the entry of a
transmitter's release (``tx_release_entry_q``) to the open quantity of one
contract and side (``open_total_q``). The risk gate now decides in the cycle
in which a release arrives whether its entry is open and whether another
release of that cycle names the same entry, reading the order table's next
state, and decodes the contract and side of each release and response total
into one-hot registers, so that the open quantity takes its amounts from
registers through one gate each. No cycle of the risk gate's description
changed. The RTL of the feed lines A and B gave 678,867 cells (151,808
registers) and met the clock with 58 ps to spare at commit ``17afb47``, and
release 1.0 gave 611,561 cells (137,220 registers) and 39 ps at commit
``e3221f0``.

Paths of the second order port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synthesis run names only its latest path. The paths below were timed
before the change of the risk gate, outside any target, by a script of the
synthesis tool that repeats the synthesis of ``make synth`` with the same
inputs, on the RTL of commit ``945d579``, and gives the same cell, register and slack figures. It then
reports the worst path between named groups of registers. That timing uses
ideal clocks and wires by fan-out, before the repair that the estimate of the
layout counts, so its slacks are lower than the estimate's and rank the paths
rather than predict the layout. By it the latest path of the design has
-352 ps, and 710 register inputs have a negative slack, 352 of them in the
risk gate's open quantities and the others in the two transmitters' encoders,
the multipliers of the decision unit, the index estimator and the basis
filter, and the header parsers' checksums.

.. list-table::
   :header-rows: 1

   * - Path
     - Latest path from
     - To
     - Slack (ps)
     - Cells
   * - open quantity, releases of both transmitters and the host
     - ``u_risk_gate.host_release_data_q``
     - ``u_risk_gate.open_total_q``
     - -352
     - 52
   * - open quantity, fills and closes of both response queues
     - ``u_risk_gate.u_resp.total_valid_q``
     - ``u_risk_gate.open_total_q``
     - -37
     - 43
   * - position, fills of both response queues
     - ``u_risk_gate.u_resp1.total_sell_q``
     - ``u_risk_gate.position_q``
     - 32
     - 44
   * - passed order to the transmitter of port 2
     - ``u_risk_gate.order_q``
     - ``u_order_tx``
     - 499
     - 27
   * - passed order to the transmitter of port 3
     - ``u_risk_gate.order_q``
     - ``u_order_tx1``
     - 268
     - 27
   * - failure of session 0 through the failover unit, every register of the
       port 2 transmitter
     - ``u_tcp_session.fail_q``
     - ``u_order_tx``
     - 831
     - 23
   * - the same into the FCS inversion of the port 2 encoder
     - ``u_tcp_session.fail_q``
     - ``u_order_tx.u_pcs``
     - 1,064
     - 19
   * - the same into the purge of the port 2 queue
     - ``u_tcp_session.fail_q``
     - ``u_order_tx.u_queue``
     - 1,371
     - 14
   * - failure of session 1 through the failover unit, every register of the
       port 3 transmitter
     - ``u_tcp_session1.fail_q``
     - ``u_order_tx1``
     - 1,105
     - 18
   * - failover state (``fo_o.down``, ``fo_o.active``) to either transmitter
     - ``u_failover.state_q``
     - ``u_order_tx``
     - 386
     - 27

Cells counts the cells on the path after its first register. The open
quantity paths are the only ones of these with a negative slack, and the one
from the releases is also the latest path of the estimate. Its logic looks up
the open flag of each released entry, drops a release that names an entry
that another release of the same cycle names, and then takes up to five
amounts (three releases and the totals of two responses) from each contract
and side. The failure of a session reaches the transmitter's purge and FCS
decisions in the cycle in which the session unit's register gives it,
through the failover unit's enable and state gates alone, and keeps more than
800 ps of the period.

A similar script synthesized single units of the default build alone, with
the clock of 2.560 ns, every input at 640 ps and every output at 500 ps. By
the estimate of the layout the risk gate then meets the clock with 104 ps to
spare, with its latest path again into ``open_total_q``, so the path fits the
period in a block of the risk gate's size and misses it only with the wires
of the whole design. The order transmitter of port 3 meets the clock with
3 ps and that of port 2 with 7 ps, both on the path from the frame length
(``u_frame.len_q``) to the encoder's block (``u_pcs.tx_block_o``), and the
failover unit with 408 ps. The encoder paths that the timing before repair
shows at up to -202 ps are this path, whose frame length drives about 50
loads unbuffered there.

The second run of the same ``make synth`` gives each unit's cells and
registers, with every instance of a unit counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Registers
   * - ``lpt_feed_decoder``
     - 3
     - 179,864
     - 36,404
   * - ``lpt_decision``
     - 1
     - 115,004
     - 31,475
   * - ``lpt_index_est``
     - 1
     - 91,670
     - 15,676
   * - ``lpt_risk_gate``
     - 1
     - 86,996
     - 13,006
   * - ``lpt_hdr_parser``
     - 4
     - 86,462
     - 17,364
   * - ``lpt_order_tx``
     - 2
     - 82,707
     - 18,046
   * - ``lpt_kalman``
     - 1
     - 64,645
     - 13,097
   * - ``lpt_event_log``
     - 1
     - 49,825
     - 12,076
   * - ``lpt_resp_decoder``
     - 1
     - 23,308
     - 3,767
   * - ``lpt_rx_mac``
     - 4
     - 19,788
     - 3,776
   * - ``lpt_fut_book``
     - 1
     - 15,406
     - 5,259
   * - ``lpt_inst_lookup``
     - 2
     - 10,402
     - 2,186
   * - ``lpt_rx_pcs``
     - 4
     - 10,022
     - 2,000
   * - ``lpt_tcp_session``
     - 2
     - 8,088
     - 1,853
   * - ``lpt_time``
     - 1
     - 4,496
     - 920
   * - ``lpt_failover``
     - 1
     - 1,864
     - 402
   * - ``lpt_csr``
     - 1
     - 1,481
     - 233
   * - ``lpt_tx_idle``
     - 2
     - 505
     - 244
   * - ``lpt_reset_sync``
     - 1
     - 4
     - 2
   * - top level
     - 1
     - 158
     - 0
   * - total
     - 35
     - 852,695
     - 177,786
