Host register interface
~~~~~~~~~~~~~~~~~~~~~~~

``lpt_csr`` is the AXI4-Lite slave of the engine. It takes one access at a
time, serves the global region itself and passes every other access to its
unit as a request on the internal register bus. The unit answers when it can,
and ``lpt_csr`` turns the answer into the AXI4-Lite response. Data is 32 bits
and the address 20 bits. ``awprot`` and ``arprot`` are ignored.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ready_i``
     - in
     - 1
     - the engine has cleared its memories after reset
   * - ``s_axi_*``
     - in/out
     - AXI4-Lite
     - host port, 32-bit data, 20-bit address
   * - ``reg_req_o[i]``
     - out
     - ``reg_req_t``
     - request to register bus target *i*
   * - ``reg_rsp_i[i]``
     - in
     - ``reg_rsp_t``
     - answer of target *i*

Address decoding
^^^^^^^^^^^^^^^^

An address is split into region (bits 19:16), instance (bits 15:14) and byte
offset (bits 13:0). The offset goes to the target unchanged in
``reg_req_t.addr``.

.. list-table::
   :header-rows: 1

   * - Region
     - Instances
     - Target
   * - 0x0
     - 0
     - served in ``lpt_csr``
   * - 0x1
     - 0
     - ``TgtTime``
   * - 0x2
     - 0 to 2, 3
     - ``TgtPcs`` + instance, ``TgtPcs3``
   * - 0x3
     - 0 to 2, 3
     - ``TgtMac`` + instance, ``TgtMac3``
   * - 0x4
     - 0 to 2, 3
     - ``TgtParser`` + instance, ``TgtParser3``
   * - 0x5
     - 0 to 2, 3
     - ``TgtDecoder`` + instance, ``TgtRespDecoder``
   * - 0x6
     - 0 and 1
     - ``TgtLookup`` + instance
   * - 0x7
     - 0
     - ``TgtEstimator``
   * - 0x8
     - 0
     - ``TgtBook``
   * - 0x9
     - 0
     - ``TgtKalman``
   * - 0xA
     - 0
     - ``TgtDecision``
   * - 0xB
     - 0
     - ``TgtRisk``
   * - 0xC
     - 0, 1
     - ``TgtOrderTx``, ``TgtOrderTx1``
   * - 0xD
     - 0
     - ``TgtEventLog``
   * - 0xE
     - 0, 1, 2
     - ``TgtSession``, ``TgtSession1``, ``TgtFailover``

Region 0xF, and instances not listed, are unused. The units of port 3, of
session 1 and the failover unit have target numbers after those of release
1.1, so the target of instance 3 is not the first target plus 3.

Accepting an access
^^^^^^^^^^^^^^^^^^^

The AW, W and AR channels each have a holding register of one entry.
``awready``, ``wready`` and ``arready`` are high in every cycle in which their
holding register is empty, so AW and W may arrive in either order or together.
A holding register is emptied in the cycle in which its access starts, and its
ready is high again from the next cycle. The B and R channels are driven from
registers.

An access starts in cycle *s* when no access is in progress in cycle *s*, the
access is held in cycle *s* (a write needs both its AW and its W), and either
its target is the global region, or ``lpt_csr`` answers it with an error (see
Responses), or ``ready_i`` is high. When a write and a read can both start in
the same cycle, the write starts first and the read waits until the write's
response has been taken. Only one access is in progress at a time. An access
is in progress from its start cycle up to and including the cycle of its B or
R handshake, so the next one can start in the cycle after the handshake.

While ``ready_i`` is low, an access to the global region, and one answered with
an error, still starts. An access to a unit stays in its holding register
until ``ready_i`` is high, and in the meantime an access on the other channel
may start ahead of it.

Timing
^^^^^^

For an access that starts in cycle *s*:

- an access to the global region reads the registers of cycle *s*, and a write
  changes them at the edge that ends cycle *s*. The response is valid from
  cycle *s* + 1;
- an access answered with an error by ``lpt_csr`` changes nothing, and its
  response is valid from cycle *s* + 1;
- an access to a unit puts a request with ``valid`` set on ``reg_req_o`` of the
  target from cycle *s* + 1 up to and including the target's acknowledge cycle
  *a*, and the response is valid from cycle *a* + 1.

The request carries ``write``, the byte offset, and for a write ``wdata`` and
``wstrb``. A read carries zero ``wdata`` and ``wstrb``. Every other target sees
``valid`` low. A unit whose register file answers one cycle after the request
has *a* = *s* + 2, so a write whose AW and W handshakes both happen in cycle
*h*, with the slave idle, starts in *h* + 1, is acknowledged in *h* + 3, takes
effect at the edge that ends *h* + 3, and has ``bvalid`` high from *h* + 4.

A response stays valid until its handshake. ``rdata`` is the target's ``rdata``
of the acknowledge cycle on an OKAY response and zero on an error response.

Responses
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Case, in order of precedence
     - ``bresp``, ``rresp``
     - Request on the bus
   * - unused region, or an instance that the region does not have
     - DECERR (2'b11)
     - none
   * - address bits 1:0 not zero
     - SLVERR (2'b10)
     - none
   * - write to the global region with ``wstrb`` other than 4'hF
     - SLVERR
     - none
   * - global region offset not in the register table
     - SLVERR
     - none
   * - target answers with ``err`` set
     - SLVERR
     - issued
   * - any other access
     - OKAY (2'b00)
     - issued or served

Whether a unit accepts a partial ``wstrb`` is given in its own section. There
is no timeout. A target that never acknowledges stalls the host port until
reset.

Global registers
^^^^^^^^^^^^^^^^

The build fields return the configuration that ``lpt_csr`` was built with.
``STATUS.ready`` reads ``ready_i``. Writes to read-only registers are
acknowledged and ignored.

.. csv-table:: Global registers (region 0x0)
   :file: ../regs/global.csv
   :header-rows: 1

Reset
^^^^^

While the internal reset is asserted, ``awready``, ``wready`` and ``arready``
are low, ``bvalid`` and ``rvalid`` are low and every ``reg_req_o`` is idle. The
ready outputs stay low in the first cycle after the internal reset is released
and rise in the second. A reset in the middle of an access discards it with no
response, and the holding registers are emptied. ``SCRATCH`` returns to zero.

Assertions
^^^^^^^^^^

``lpt_csr`` checks that the host keeps ``awvalid``, ``wvalid`` and ``arvalid``
with a stable payload until the handshake, and that its own ``bvalid`` and
``rvalid`` behave the same way. On the register bus it checks that a request
is stable until its acknowledge, that no target acknowledges without a request
and that no target other than the addressed one acknowledges.
