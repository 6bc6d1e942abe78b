Memories
~~~~~~~~

Every RAM of the engine is an instance of ``lpt_ram_1rw`` (one port, read or
write) or ``lpt_ram_1r1w`` (one read port and one write port). Both take
``Depth`` and ``Width`` as parameters. An array of 4,096 bits or less is built
from flip-flops. A larger one is tiled from the ASAP7 SRAM macros, in depth and
in width, so the users see the same behaviour whichever implementation a build
gets.

Ports
^^^^^

.. list-table:: ``lpt_ram_1rw``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``req_i``
     - in
     - 1
     - access in this cycle
   * - ``we_i``
     - in
     - 1
     - the access is a write
   * - ``addr_i``
     - in
     - clog2(``Depth``)
     - word address
   * - ``wdata_i``
     - in
     - ``Width``
     - write data
   * - ``rdata_o``
     - out
     - ``Width``
     - read data

.. list-table:: ``lpt_ram_1r1w``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``re_i``
     - in
     - 1
     - read in this cycle
   * - ``raddr_i``
     - in
     - clog2(``Depth``)
     - read address
   * - ``rdata_o``
     - out
     - ``Width``
     - read data
   * - ``we_i``
     - in
     - 1
     - write in this cycle
   * - ``waddr_i``
     - in
     - clog2(``Depth``)
     - write address
   * - ``wdata_i``
     - in
     - ``Width``
     - write data

Behaviour
^^^^^^^^^

A read in cycle *n* puts the word on ``rdata_o`` in cycle *n* + 1, and
``rdata_o`` keeps it until the next access of the port (``req_i`` for the
one-port RAM, ``re_i`` for the read port). A write in cycle *n* changes the
word at the edge that ends cycle *n*, so a read of it in cycle *n* + 1 returns
the new value. The memories are not reset and hold unknown values until they
are written.

The following are undefined, and the simulation models return X for them, so
a user that relies on them fails in simulation:

- ``rdata_o`` of the one-port RAM after a write, until the next read;
- a read of the two-port RAM in the same cycle as a write to the same address.

Every user forwards its own writes where it needs the new value earlier.
Addresses at or above ``Depth`` must not be used.

Macro selection
^^^^^^^^^^^^^^^

For an array over 4,096 bits the wrapper tiles a grid of
ceil(``Depth`` / *d*) by ceil(``Width`` / *w*) macros of *d* words of *w*
bits. It chooses the macro that gives the lowest cost, where the cost is the
bits of all macros in the grid plus 4,096 bits for each macro, and a tie goes
to the grid with fewer macros. The candidates are listed below.

.. list-table::
   :header-rows: 1

   * - Macro
     - Words x bits
     - Ports
     - Used by
   * - ``fakeram7_128x64``
     - 128 x 64
     - one (``lpt_ram_1rw``)
     - arrays of 65 to 128 words, 64 bits
   * - ``fakeram_256x64``
     - 256 x 64
     - one (``lpt_ram_1rw``)
     - lookup banks, weight tables
   * - ``fakeram7_2048x39``
     - 2,048 x 39
     - one (``lpt_ram_1rw``)
     - slot records
   * - ``fakeregfile_32x46``
     - 32 x 46
     - one read, one write (``lpt_ram_1r1w``)
     - report queue
   * - ``fakeregfile_64x64``
     - 64 x 64
     - one read, one write (``lpt_ram_1r1w``)
     - wide arrays of 33 to 64 words
   * - ``fakeregfile_128x64``
     - 128 x 64
     - one read, one write (``lpt_ram_1r1w``)
     - price rows and their sequence numbers

.. list-table:: Macros of the default build
   :header-rows: 1

   * - Array
     - Words x bits
     - Macro
     - Grid (depth x width)
   * - lookup bank (4 per engine)
     - 1,024 x 180
     - ``fakeram_256x64``
     - 4 x 3
   * - slot record (2)
     - 4,096 x 70
     - ``fakeram7_2048x39``
     - 2 x 2
   * - weight table (8)
     - 512 x 64
     - ``fakeram_256x64``
     - 2 x 1
   * - price rows (2)
     - 2,048 x 56
     - ``fakeregfile_128x64``
     - 16 x 1
   * - price row sequence numbers (2)
     - 2,048 x 64
     - ``fakeregfile_128x64``
     - 16 x 1
   * - report queue
     - 32 x 824
     - ``fakeregfile_32x46``
     - 1 x 18
   * - response queue
     - 256 x 167
     - ``fakeregfile_128x64``
     - 2 x 3
   * - response record queue
     - 32 x 172
     - ``fakeregfile_32x46``
     - 1 x 4

The reduced build (1 index, 64 constituents) keeps its weight tables, price
rows and sequence numbers in flip-flops, because 64 x 64 and 64 x 56 are at
most 4,096 bits, and uses the other macros of the table above. The widest
tested price arrays, 8,192 x 56 and 8,192 x 64, take 64
``fakeregfile_128x64`` macros each with a 64-way read multiplexer.

Macro pins
^^^^^^^^^^

The one-port macros have ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``
and ``rd_out``. The register files have ``rclk``, ``ren_in``, ``raddr_in``,
``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in`` and
``wmask_in``. Enables are active high. Every input is sampled at the rising
edge of its clock (setup and hold 50 ps in the Liberty files), and read data
leaves 218 ps after the rising edge, so one cycle of read latency leaves about
2.3 ns for the user's logic and the tile multiplexer. The wrapper ties both
clocks of a register file to ``clk`` and ``wmask_in`` to all ones. In depth,
only the addressed row of macros is enabled, and the read multiplexer is
selected by the row of the last read, held in a register of the wrapper. In
width, unused macro bits are written with zero and not read.

The simulation models in ``rtl/macros`` have the macros' names and pins. They
are used in simulation and lint only. Synthesis and layout read the macros'
abstract views from the PDK platform instead:

.. list-table::
   :header-rows: 1

   * - Macro
     - LEF
     - Liberty
   * - ``fakeram7_128x64``
     - ``lef/fakeram7_128x64.lef``
     - ``lib/NLDM/fakeram7_128x64.lib``
   * - ``fakeram_256x64``
     - ``lef/fakeram_256x64.lef``
     - ``lib/NLDM/fakeram_256x64.lib``
   * - ``fakeram7_2048x39``
     - ``lef/fakeram7_2048x39.lef``
     - ``lib/NLDM/fakeram7_2048x39.lib``
   * - ``fakeregfile_32x46``
     - ``lef/fakeregfile_32x46.lef``
     - ``lib/NLDM/fakeregfile_32x46.lib``
   * - ``fakeregfile_64x64``
     - ``lef/fakeregfile_64x64.lef``
     - ``lib/NLDM/fakeregfile_64x64.lib``
   * - ``fakeregfile_128x64``
     - ``lef/fakeregfile_128x64.lef``
     - ``lib/NLDM/fakeregfile_128x64.lib``

The paths are relative to the ASAP7 platform folder of OpenROAD-flow-scripts.
The Liberty files have one typical corner, with times in nanoseconds, and are
used for both timing corners. A layout needs only the files of the macros that
its build instantiates. The layout has no GDS for these macros and merges them
as empty cells.
