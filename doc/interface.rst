Lapis-T2T interface specification
=================================

Lapis-T2T receives two cash-equity feeds and one futures feed on three
25GBASE-R ports, keeps exact index values and a futures book, and sends a
risk-checked futures order on port 2 a constant number of cycles after the
price field that triggers it. This document defines what is seen at the ports
and in the registers. The pipeline behind it is described in the
microarchitecture document.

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
     - core clock, 390.625 MHz (2.560 ns)
   * - ``rst_ni``
     - in
     - 1
     - reset, active low, asserted asynchronously
   * - ``rx_block_i[p]``
     - in
     - 3 x 66
     - received 64b/66b block of port *p*, sync header in bits 1:0
   * - ``rx_block_valid_i[p]``
     - in
     - 3 x 1
     - block present; a cycle without it is a bubble
   * - ``rx_slip_o[p]``
     - out
     - 3 x 1
     - one-cycle request to the SerDes to shift the block boundary by one bit
   * - ``tx_block_o[p]``
     - out
     - 3 x 66
     - transmitted block of port *p*, one every cycle
   * - ``s_axi_*``
     - in/out
     - 32 data, 20 address
     - AXI4-Lite slave for registers and tables
   * - ``m_axis_*``
     - out
     - 64 data, ``tkeep``, ``tlast``
     - AXI4-Stream master for order reports and event records
   * - ``irq_o``
     - out
     - 1
     - interrupt, a level

Port 0 is cash feed A, port 1 is cash feed B and port 2 is the futures port.
Ports 0 and 1 send idle blocks, or the remote-fault ordered set while their
receiver has no block lock. Port 2 sends orders.

In every 66-bit block, bit 0 is transmitted first. Bits 1:0 are the sync
header (2'b10 for a data block, 2'b01 for a control block) and bits 65:2 are
the scrambled payload. The scrambler and descrambler use the polynomial
x^58 + x^39 + 1 of IEEE 802.3 Clause 49.

Clock, reset and ready
----------------------

Every port is synchronous to ``clk``. ``rst_ni`` resets the whole engine and is
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge of ``clk`` after ``rst_ni`` rises. There is one clock domain,
so there is no reset of one domain alone.

After reset the engine clears every memory that holds prices, weights or valid
bits. The longest clearing is the index estimator's, max(4,096,
``NumIndices`` x ``NumConstituents``) cycles counted from the first cycle out
of reset, and the ``ready`` bit of the global status register rises in the
cycle after the last unit has finished, which is that first cycle plus the
longest clearing.
Until then:

- no AXI4-Lite transfer is accepted while ``rst_ni`` or its synchronized copy is
  low;
- during the clearing, accesses to the global region are served and accesses
  to every other region are held until ``ready``;
- received blocks are ignored, so no frame is accepted on any port;
- ``tx_block_o`` of every port carries an unscrambled idle block (sync header
  2'b01, payload 0x0000_0000_0000_001E) while the logic is in reset and in its
  first cycle after reset, so the link partners keep block lock, and then
  scrambled idle blocks on port 2 and idle or remote fault on ports 0 and 1;
- ``m_axis_tvalid`` and ``irq_o`` are low.

Reset in the middle of traffic discards every frame, record, order and report
in flight. Registers return to their reset values, and no partial frame is
sent after reset. A frame that was being received when reset was released is
ignored up to its end, because the receiver needs block lock and a Start.

Latency
-------

The trigger cycle *t* of a price field is the cycle in which the block
completing that field is on ``rx_block_i``. The order's start block is on
``tx_block_o[2]`` in cycle *t* + L with

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - L
     - 29 cycles (75.52 ns)
   * - requirement
     - at most 32 cycles, and the same for every trigger

L holds for every port, message alignment and load while port 2 is idle. A
trigger whose order request leaves the decision unit (cycle *t* + 25) while a
frame is being sent on port 2 waits for the rest of that frame and the
inter-packet gap. A host frame never starts while an order request is in the
risk gate, but it can start between *t* and *t* + 25, as the order transmitter
section gives. A bubble between the price block and the
next block delays the trigger by the length of the bubble.

Ordering rule
-------------

The decision for a trigger of cycle *t* is taken in cycle *t* + 18. It sees
every state change from triggers of cycles *t* and earlier on every port and
none from later cycles, because every update reaches the index accumulators
and the futures book in cycle *t* + 18 of its own trigger. When triggers of one
cycle on several ports lead to one order, the order names the lowest port.
A fill record reaches the index accumulators and the book in the cycles of a
live record but is never a trigger, so it leads to no decision and no filter
observation of its own.

.. list-table:: Fixed offsets
   :header-rows: 1

   * - Event
     - Seen by
   * - index or book update from a trigger of cycle *t*
     - decisions of cycles *t* + 18 and later
   * - filter snapshot completed in cycle *u*
     - decisions of cycles *u* + 1 and later
   * - channel fault set by a block on the pins in cycle *f*
     - given in the feed decoder section
   * - host register write
     - from the edge that ends the register's acknowledge cycle, given for
       the AXI4-Lite write handshake in the control section

Host write bounds
-----------------

A host write whose AW and W handshakes both happen in cycle *h*, with the slave
idle, has its B response and its effects no later than the cycles below. The
estimator bounds hold under any traffic that the feed decoders can produce, as
the index estimator section gives.

.. list-table::
   :header-rows: 1

   * - Write
     - ``bvalid`` from
     - Effect
   * - plain register of a unit
     - *h* + 4
     - at the edge that ends *h* + 3
   * - ``CONTROL`` of the risk gate setting ``KILL``
     - *h* + 4
     - ``kill_o`` in *h* + 4, ``EvKill`` on event input 11 in *h* + 5
   * - ``RELEASE_HI`` of the risk gate
     - *h* + 4
     - release judged in *h* + 4, ``EvReleaseMismatch`` in *h* + 5
   * - estimator ``CMD_PRICE``, ``CMD_RECORD``, ``CMD_EPOCH``
     - *h* + 8 at the latest
     - at entry, one cycle before the acknowledge
   * - estimator ``CMD_WEIGHT``
     - *h* + 10 at the latest
     - at entry, one cycle before the acknowledge

A write accepted while an earlier access is in progress starts in the cycle
after that access's B handshake *b*, so its cycles count from max(*h*, *b*)
in place of *h*. A kill write behind a weight write or a decoder table write
therefore has its event in max(*h*, *b*) + 5, and the weight write's own bound
limits *b*.

Register map
------------

Address bits 19:16 select a region, bits 15:14 the instance within it and
bits 13:0 the byte offset of a 32-bit register. Every register is 32 bits
wide and word aligned. Wider values are read low word first, and the read of
the low word latches the upper words. Bits that no field names read 0, and so
do write-only and command fields.

.. list-table::
   :header-rows: 1

   * - Region
     - Base
     - Instances
     - Unit
   * - 0x0
     - 0x00000
     - 1
     - global (identification, status)
   * - 0x1
     - 0x10000
     - 1
     - time of day
   * - 0x2
     - 0x20000
     - 3
     - receive PCS, ports 0 to 2
   * - 0x3
     - 0x30000
     - 3
     - receive MAC and verdicts, ports 0 to 2
   * - 0x4
     - 0x40000
     - 3
     - header parser and group filter, ports 0 to 2
   * - 0x5
     - 0x50000
     - 3
     - feed decoder, ports 0 to 2
   * - 0x6
     - 0x60000
     - 2
     - instrument lookup, cash lanes 0 and 1
   * - 0x7
     - 0x70000
     - 1
     - index estimator
   * - 0x8
     - 0x80000
     - 1
     - futures book
   * - 0x9
     - 0x90000
     - 1
     - basis filter
   * - 0xA
     - 0xA0000
     - 1
     - decision
   * - 0xB
     - 0xB0000
     - 1
     - risk gate
   * - 0xC
     - 0xC0000
     - 1
     - order transmitter
   * - 0xD
     - 0xD0000
     - 1
     - event log
   * - 0xE
     - 0xE0000
     - 1
     - order session

An access to region 0xF, or to an instance that does not exist,
answers DECERR. An access to an unmapped offset within a region, or a
misaligned address, answers SLVERR. The software header ``sw/lpt_regs.h`` is
generated from the register tables below by ``sw/gen_regs.py``.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - loss of block lock or hi-BER
     - frames in flight get a bad verdict, every channel of the port is
       faulted, the event is logged
   * - bad FCS on a feed frame
     - orders it triggered leave with an inverted FCS, its channel's committed
       sequence is restored and its fault is set
   * - sequence gap, malformed packet
     - the channel's fault is set and the event is logged
   * - sequence gap on a channel of a port with a non-zero fill window
     - the channel's fill range opens and is logged, the packet is decoded at
       once and the channel is blocked as for a fault until the other line
       fills the range, which lifts the block without a fault. The channel
       faults, and the range closes, when the window expires, on a second
       gap, on a message lost on both lines, on a sequence load of the
       channel and on a bad verdict of a frame that delivered a record or
       changed the channel's sequence state. A bad verdict on a copy skipped
       whole is only counted. A gap of more than 65,535 messages opens no
       range and faults the channel at once.
   * - channel fault on a cash channel
     - trading is blocked on every index in the channel's index mask until
       the host reloads prices and clears the fault
   * - channel fault on a futures channel
     - both sides of the channel's contracts are emptied and trading on them
       is blocked until the host clears the fault. A gap empties the books
       before the records of the packet that shows it, and a bad verdict
       after the last record of its frame.
   * - bad IPv4 header, unsubscribed group
     - the frame is dropped before its payload and counted
   * - lookup miss
     - the message is dropped and counted
   * - bad TCP checksum on an order session segment
     - the frame's verdict is bad, so nothing of the segment is applied
   * - reset, FIN or sequence gap on the order session
     - trading is halted until the host clears it
   * - malformed order response stream
     - the segment's verdict is bad and trading is halted at it until the
       host clears it, because the venue sends the same bytes again
   * - order response naming a free entry or an older use of an entry
     - reported in a response record and otherwise ignored
   * - response queue full
     - the response is lost and counted, and trading halts until the host
       clears the queue-full halt
   * - event queue full
     - the event is dropped and counted

A fault is cleared by a command that carries the channel's fault count read
before the reload. The clear takes effect only if no fault has been set since,
so a second gap during a reload keeps trading blocked.

Units
-----

The sections below give each unit's behaviour at its ports and its registers.

.. include:: units/csr.rst
.. include:: units/time.rst
.. include:: units/rx_pcs.rst
.. include:: units/rx_mac.rst
.. include:: units/tx_idle.rst
.. include:: units/hdr_parser.rst
.. include:: units/feed_decoder.rst
.. include:: units/inst_lookup.rst
.. include:: units/index_est.rst
.. include:: units/fut_book.rst
.. include:: units/kalman.rst
.. include:: units/decision.rst
.. include:: units/session.rst
.. include:: units/risk_gate.rst
.. include:: units/order_tx.rst
.. include:: units/event_log.rst
.. include:: units/memories.rst
