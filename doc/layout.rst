Layout
======

The layout is of the reduced build of ``rtl/lpt_reduced.f`` (1 index of 64
constituents, 2 contracts). The default build is about 580,000 cells, and the
reduced build is still 512,175 cells with 84 macros, because the receive
lanes, parsers, feed decoders, decision unit and risk gate do not shrink with
the index and contract counts. Synthesis, layout and the netlist checks run
outside CI.

Flow
----

Synthesis maps the reduced build to the ASAP7 RVT cells at the slow corner,
standard-cell libraries first and macros last. The stock OpenROAD flow
scripts take its netlist as ``SYNTH_NETLIST_FILES`` and run floorplan, macro
placement, placement, clock tree, global and detailed routing, fill and the
GDS merge. The settings are OpenROAD's own variables in ``syn/pnr/config.mk``
and the constraints are in ``syn/pnr/lpt_reduced.sdc``. The tool behind each
step is given in ``tools/README.rst``.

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
   * - input delay
     - 500 ps maximum and 50 ps minimum on every input but ``clk``
   * - output delay
     - 500 ps maximum and 50 ps minimum on every output
   * - macros
     - the fakeram and fakeregfile macros of the platform behind
       ``lpt_ram_1rw`` and ``lpt_ram_1r1w``, with a 10 um halo
   * - floorplan
     - 40% core utilization, square core, placement density 0.55
   * - repair margins
     - 20 ps for setup and for hold

Each liberty list of a corner gives the standard cells first and then the
macros, because the first file read sets the time unit (picoseconds for the
cells, nanoseconds for the macros).

Timing exceptions
-----------------

``rst_ni`` is a false path. It is asynchronous and reaches only the clears of
the two-stage reset synchronizer, whose output is timed as a data path into
every clear and preset (recovery and removal). Nothing else is excepted.

The floorplan stage skips its timing repair (``REMOVE_ABC_BUFFERS``), because
the synchronized reset drives about 116,000 clears unbuffered until placement
builds its tree. Its recovery paths then miss by hundreds of nanoseconds, and
the repair would run without end. Placement, the clock tree stage and global
routing repair timing as usual.

Results
-------

The layout does not close. Detailed routing leaves DRC violations beside the
``fakeregfile_128x64`` macros that the macro placer puts against the top edge
of the die, and the final report stops at parasitic extraction on the shorts
among them. Timing closes at both corners. Two layouts were run, with the
macro halo as the only change.

.. list-table::
   :header-rows: 1

   * - Figure
     - First layout (2 um halo)
     - Second layout (10 um halo)
   * - die area
     - 368,983 um2 (607.4 um square)
     - 368,983 um2 (607.4 um square)
   * - utilization
     - 41.8%
     - 41.9%
   * - standard cells (with taps and hold buffers)
     - 603,798
     - 623,909
   * - macros
     - 84
     - 84
   * - setup slack, ``WC``
     - 183.9 ps (worst of both corners)
     - 207.4 ps
   * - hold slack, ``WC``
     - 20.0 ps (worst of both corners)
     - 47.6 ps
   * - setup slack, ``BC``
     - not measured apart
     - 1,281.6 ps
   * - hold slack, ``BC``
     - not measured apart
     - 20.1 ps
   * - router DRC violations
     - 717
     - 592
   * - unrouted nets
     - not measured
     - 0 of 597,748

Both rows come from ``make pnr``, whose check fails on both layouts because
the final report is missing its figures. The area, cell and utilization
figures are those of global routing. The slacks of the first layout are the
flow's global routing figures, which give the worst of both corners only. The
slacks and unrouted nets of the second layout were read from its final
database by ``syn/pnr/report_layout.tcl`` with parasitics estimated from
placement, because the extraction had stopped.

The violations of the second layout lie within 60 um of three
``fakeregfile_128x64`` macros at the top edge of the die, mostly on M4
(metal spacing, end-of-line keep-out and shorts). Each of these macros has
212 pins on M4 along one 33.6 um side. A larger halo moved the violations but
did not clear them, so the next step is to keep these macros off the die
edge or to place them by hand.

When the layout closes, ``make pnr`` prints the same figures from the final
report and fails on a negative slack at either corner, a DRC violation of the
router, an unrouted net, or a missing report or figure. The slack of each
corner and the count of unrouted nets are written by
``syn/pnr/report_layout.tcl`` after the final report of the flow.

Netlist checks
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - routed netlist of the second layout equal to the RTL of the
       reduced build
     - ``make pnr-eq``
     - failed, no answer: the 50-minute budget ran out on 4 threads at a
       peak of 10.9 GB, with no difference found and nothing proved
   * - ``orders_directed`` on the synthesized netlist against the C model
     - ``make gls``
     - passed: 8 orders at a latency of 29 cycles and 11 report records
       compared
   * - every output known after reset, from unknown values
     - ``make gls-xstart``
     - passed: 15 output ports known in each of 256 cycles after the reset

The equivalence check compares 317 output bits and 7,232 macro pins of the
flat netlist. It was not tried unit by unit.

``make gls`` runs the top-level testbench with ``TB_REDUCED`` and
``TB_NETLIST`` defined, the netlist, the cell models of the platform and the
macro models of ``rtl/macros`` in place of the RTL, without timing checks.

``make gls-xstart`` starts the netlist from unknown values with every input
idle, holds the reset for 16 cycles and samples each output port in the 256
cycles after its release. ``dv/gls/xstart_ports.txt`` lists every output port
as a control or a data output. A control output that is unknown in any of
those cycles fails the check, and so does a port missing from the run or the
list. A data output is reported only, because it is defined only where its
valid is asserted. The run must also see unknown outputs before the reset,
which shows that it did start from unknown values.
