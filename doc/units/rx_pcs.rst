Receive PCS
===========

``lpt_rx_pcs`` is the 25GBASE-R receive PCS of one port. It takes one 66-bit
block per cycle from the SerDes model, finds the block boundary by slipping one
bit at a time, descrambles the payload and decodes it into one XGMII word of
eight lanes. It also runs the hi-BER monitor and keeps the port's link
counters. There are four instances, one per port (parameter ``Port``).

The unit is two register stages long. A block on ``rx_block_i`` in cycle *n*
is held in the input register in cycle *n* + 1, and its decoded word is on
``xgmii_o`` in cycle *n* + 2. In trigger terms the block of cycle *t* reaches
the MAC input in cycle *t* + 2.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``ready_i``
     - in
     - 1
     - engine ready, blocks are ignored while low
   * - ``rx_block_i``
     - in
     - 66
     - received block, sync header in bits 1:0
   * - ``rx_block_valid_i``
     - in
     - 1
     - block present
   * - ``rx_slip_o``
     - out
     - 1
     - one-cycle request to slip the block boundary by one bit
   * - ``xgmii_o``
     - out
     - ``xgmii_t``
     - decoded word, ``valid`` low for a bubble or while the link is down
   * - ``status_o``
     - out
     - ``pcs_status_t``
     - ``block_lock`` and ``hi_ber``
   * - ``event_o``
     - out
     - ``event_t``
     - link events
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``req_t``, ``rsp_t``
     - register bus

Block format
------------

Bit 0 of ``rx_block_i`` is the first bit on the line. Bits 1:0 are the sync
header. The value 2'b10 (0 then 1 on the line) marks a data block and 2'b01
marks a control block. The other two values are invalid sync headers. Bits 65:2
are the scrambled payload, bit 2 first. Payload bit *i* below means
``rx_block_i[2 + i]`` after descrambling.

A cycle is *accepted* when ``rx_block_valid_i`` and ``ready_i`` are both high.
Only accepted cycles carry a block. Every other cycle is a bubble, which may
fall anywhere, including inside a frame, and changes no state except the
hi-BER timer.

Descrambling
------------

The payload is descrambled with the self-synchronizing polynomial
x^58 + x^39 + 1 of IEEE 802.3 Clause 49, over the payload bits only, in line
order, carried across accepted blocks. With *s* the stream of received
payload bits, descrambled bit *k* is ``s[k] ^ s[k-39] ^ s[k-58]``. The
descrambler state is the last 58 received payload bits. It is updated by every
accepted block, with or without block lock, and is reset to all ones. The
first 58 descrambled bits after reset or after a slip can be wrong, so the
first block after a slip is never delivered as good data (block lock needs 64
good blocks first).

Decoding
--------

The descrambled payload of a data block is delivered as eight data lanes,
lane *k* being payload bits 8k+7..8k and ``ctrl`` zero. A control block is
decoded by its block type (payload bits 7:0) per IEEE 802.3 Clause 49. In the
table, D is a data byte, C a 7-bit control code, O a 4-bit ordered-set code,
S start, T terminate, and *z* bits that are ignored. Fields follow the type
byte from payload bit 8 upward in the order listed.

.. list-table::
   :header-rows: 1

   * - Type
     - Payload fields after the type
     - Lanes 0..7
   * - 0x1E
     - C0 .. C7
     - C C C C C C C C
   * - 0x2D
     - C0 .. C3, O4, D5 D6 D7
     - C C C C O D D D
   * - 0x33
     - C0 .. C3, z4, D5 D6 D7
     - error block
   * - 0x66
     - D1 D2 D3, O0, z4, D5 D6 D7
     - error block
   * - 0x55
     - D1 D2 D3, O0, O4, D5 D6 D7
     - O D D D O D D D
   * - 0x78
     - D1 .. D7
     - S D D D D D D D
   * - 0x4B
     - D1 D2 D3, O0, C4 .. C7
     - O D D D C C C C
   * - 0x87
     - z7, C1 .. C7
     - T C C C C C C C
   * - 0x99
     - D0, z6, C2 .. C7
     - D T C C C C C C
   * - 0xAA
     - D0 D1, z5, C3 .. C7
     - D D T C C C C C
   * - 0xB4
     - D0 D1 D2, z4, C4 .. C7
     - D D D T C C C C
   * - 0xCC
     - D0 .. D3, z3, C5 C6 C7
     - D D D D T C C C
   * - 0xD2
     - D0 .. D4, z2, C6 C7
     - D D D D D T C C
   * - 0xE1
     - D0 .. D5, z1, C7
     - D D D D D D T C
   * - 0xFF
     - D0 .. D6
     - D D D D D D D T

S decodes to 0xFB and T to 0xFD, both with ``ctrl`` set. Control codes and
ordered-set codes decode as follows, with ``ctrl`` set in their lane.

.. list-table::
   :header-rows: 1

   * - Code
     - Width
     - Character
   * - 0x00
     - 7
     - 0x07 (idle /I/)
   * - 0x06
     - 7
     - 0x06 (LPI idle)
   * - 0x1E
     - 7
     - 0xFE (error /E/)
   * - 0x2D
     - 7
     - 0x1C
   * - 0x33
     - 7
     - 0x3C
   * - 0x4B
     - 7
     - 0x7C
   * - 0x55
     - 7
     - 0xBC
   * - 0x66
     - 7
     - 0xDC
   * - 0x78
     - 7
     - 0xF7
   * - 0x0
     - 4 (O)
     - 0x9C (sequence /Q/)
   * - 0xF
     - 4 (O)
     - 0x5C (signal ordered set)

An *error block* is eight /E/ characters (data 0xFEFE_FEFE_FEFE_FEFE, ``ctrl``
0xFF). A block decodes as an error block when any of these holds:

* its sync header is invalid,
* it is a control block with a type not in the table,
* it is a control block of type 0x33 or 0x66, because 25GBASE-R places Start
  in lane 0 only,
* one of its C fields holds a code not in the table,
* one of its O fields holds a code other than 0x0 or 0xF.

Block lock
----------

Block lock follows the lock state diagram of IEEE 802.3 Clause 49
(Figure 49-14). Each accepted block is tested in the cycle after it is
presented, while it sits in the input register. The state is a lock flag, a
count of tested headers (up to 64) and a count of invalid headers (up to 16).
Testing a block adds one to the header count, and one to the invalid count if
its sync header is invalid. Then:

* Without lock, an invalid header slips at once. After 64 valid headers in a
  row the unit locks and both counts restart.
* With lock, the 16th invalid header within a count of 64 drops lock and
  slips. When the header count reaches 64 with fewer than 16 invalid, both
  counts restart and lock stays.

A slip clears both counts and drives ``rx_slip_o`` high for one cycle. If the
block that causes the slip is presented in cycle *n*, ``rx_slip_o`` is high in
cycle *c* = *n* + 2. The blocks presented in cycles *n* + 1 up to *c* + 1 are
not tested, and testing resumes with the first block accepted in cycle
*c* + 2 or later. The SerDes model must present shifted blocks from cycle
*c* + 1 or *c* + 2 on. ``status_o.block_lock`` changes in cycle *n* + 2 for a
block presented in cycle *n*.

Hi-BER monitor
--------------

The monitor follows the BER monitor state diagram of IEEE 802.3 Clause 49
(Figure 49-15) with the 25GBASE-R values of IEEE 802.3 Clause 107: ``hi_ber``
is asserted when 97 invalid sync headers fall within one window of 2 ms. At
390.625 MHz, 2 ms is 781,250 cycles, which is the reset value of the
``HI_BER_TIMER`` register. The threshold of 97 is fixed.

The monitor runs only while ``status_o.block_lock`` is high. It keeps a
window timer that counts every clock cycle, bubbles included, and a count of
invalid headers. At each clock edge while the lock flag is high and stays high:

#. The count is increased for a tested block with an invalid header (the same
   blocks that the lock state diagram counts), saturating at 97.
#. If the count is now 97, ``hi_ber`` is set.
#. The window ends at this edge when the timer, counted from 0 at the start of
   the window, has reached ``HI_BER_TIMER`` - 1, or more. At the end of a window
   ``hi_ber`` is cleared if the count stayed below 97, and the count and timer
   restart from 0.

At the edge that sets the lock flag, and at every edge where it is low or is
being cleared, ``hi_ber``, the count and the timer are cleared. So ``hi_ber``
never rises at the edge where lock falls, and falls silently with lock.
``status_o.hi_ber`` changes in the same cycle as ``block_lock`` would for the
same block, *n* + 2.

Delivery
--------

The word for a block accepted in cycle *n* is on ``xgmii_o`` in cycle *n* + 2
with ``valid`` high if ``status_o`` in cycle *n* + 1 showed ``block_lock``
high and ``hi_ber`` low. ``valid`` is low in every other cycle. The block that
drops lock is therefore still delivered, as an error block when its header is
invalid, and the MAC sees ``status_o`` fall in the same cycle. When ``valid``
is low, the other fields of ``xgmii_o`` have no meaning.

Events
------

``event_o`` is valid for one cycle per event, in the cycle where ``status_o``
first shows the new state. ``source`` is the port number on ports 0 to 2 and
``EvSrcPcs3`` (12) on port 3, and ``data[1:0]`` is
{``hi_ber``, ``block_lock``} after the change, with the other bits zero.

.. list-table::
   :header-rows: 1

   * - Code
     - When
   * - ``EvLinkUp``
     - ``block_lock`` rises
   * - ``EvLinkDown``
     - ``block_lock`` falls
   * - ``EvHiBer``
     - ``hi_ber`` rises

No event is raised when ``hi_ber`` falls. The rules above allow at most one
event per cycle.

Registers
---------

Every counter is 32 bits, saturates at 0xFFFF_FFFF and is cleared by
``COUNTER_CLEAR``. A counter increments at the edge that ends the cycle where
its event is seen on the ports (for example, ``SLIP_COUNT`` at the end of the
cycle where ``rx_slip_o`` is high). A clear at the same edge wins, so that
count is lost. ``ERROR_BLOCK_COUNT`` counts words delivered with ``valid`` that
are error blocks. ``BAD_SH_COUNT`` counts tested blocks with an invalid header
while the lock flag was high, in the cycle where the block is tested.

.. csv-table::
   :file: ../regs/pcs.csv
   :header-rows: 1

Register access follows the register bus protocol in the microarchitecture
description. The unit acknowledges each request in the cycle after it first
sees it. A read returns the value the register held in the cycle of the
request, and a write takes effect at the edge that ends the ``ack`` cycle.
Byte strobes apply to RW fields. A W1P or W1C bit acts only when the strobe
of its byte is set. A write to a read-only register is acknowledged and
ignored. An access to an unmapped offset is acknowledged with
``err``. Address bits 1:0 are ignored.

Reset
-----

Reset clears the lock flag, both header counts, the slip wait, the hi-BER
monitor, the counters and the registers to their reset values, and sets the
descrambler state to all ones. ``xgmii_o.valid``, ``rx_slip_o`` and
``event_o.valid`` are low from reset until the conditions above raise them.
While ``ready_i`` is low every cycle is a bubble.
