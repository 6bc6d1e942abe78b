Idle transmitter
================

``lpt_tx_idle`` drives ``tx_block_o`` of the two cash ports, which never send
frames. It sends one 25GBASE-R control block every cycle, in reset as well. While the port's receiver has block lock it sends idle, and while
it has none it sends remote fault, so the link partner learns that its
transmission is not being received.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``block_lock_i``
     - in
     - 1
     - block lock of the same port's receive PCS
   * - ``tx_block_o``
     - out
     - 66
     - transmitted block, sync header in bits 1:0, bit 0 first on the line

Blocks
------

Every block is a control block with sync header 2'b01. Its payload, before
scrambling, is one of two constants. Payload bit *i* is ``tx_block_o[2 + i]``
before scrambling, and lane fields are placed as in the receive PCS.

.. list-table::
   :header-rows: 1

   * - Block
     - Content
     - Payload bits 63:0
   * - idle
     - type 0x1E, eight idle codes 0x00
     - 0x0000_0000_0000_001E
   * - remote fault
     - type 0x4B, sequence bytes 0x00 0x00 0x02 in lanes 1 to 3, O code 0x0, four idle codes
     - 0x0000_0000_0200_004B

``block_lock_i`` in cycle *n* selects the block on ``tx_block_o`` in cycle
*n* + 1: remote fault when it is low, idle when it is high. The output comes
straight from a register.

Scrambling
----------

The payload is scrambled with x^58 + x^39 + 1 over the payload bits in line
order, carried from block to block. With *u* the payload bits and *s* the
transmitted stream, ``s[k] = u[k] ^ s[k-39] ^ s[k-58]``. The sync header is
not scrambled. The scrambler state (the last 58 transmitted payload bits) is
set to all ones at reset, and a block leaves every cycle, so the receive PCS
of the link partner locks after its 64 tests. The unscrambled blocks sent in
and just after reset do not enter the state, so the first scrambled block is
scrambled from all ones.

Reset
-----

In reset and in the first cycle after it, ``tx_block_o`` holds the idle block
unscrambled, with sync header 2'b01 and payload bits 0x0000_0000_0000_001E as
sent. The sync header stays valid through a reset of any length, so the link
partner keeps block lock. Its descrambler gives errored blocks for the
unscrambled ones and for the first scrambled block. The first scrambled block,
in the second cycle after reset, is remote fault, because the receive PCS has
no lock then.
