Lapis-T2T interface specification
=================================

Lapis-T2T receives two cash-equity feeds and one futures feed on three of its
four 25GBASE-R ports, keeps exact index values and a futures book, and sends a
risk-checked futures order on the active order port (port 2 or port 3) a
constant number of cycles after the price field that triggers it. This
document defines what is seen at the ports and in the registers. The pipeline
behind it is described in the microarchitecture document.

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
     - 4 x 66
     - received 64b/66b block of port *p*, sync header in bits 1:0
   * - ``rx_block_valid_i[p]``
     - in
     - 4 x 1
     - block present; a cycle without it is a bubble
   * - ``rx_slip_o[p]``
     - out
     - 4 x 1
     - one-cycle request to the SerDes to shift the block boundary by one bit
   * - ``tx_block_o[p]``
     - out
     - 4 x 66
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
Port 3 is the second order port. It carries order session 1 to the venue,
beside session 0 on port 2, and its receiver takes only that session's TCP
segments. Port 3 carries no market data, and no frame received on it triggers
an order.

Ports 0 and 1 send idle blocks, or the remote-fault ordered set while their
receiver has no block lock. Ports 2 and 3 send the orders and host frames of
their sessions, and idle blocks between them. Each order leaves on the port of
the session that is active when it passes the risk gate (see Session
failover). While session 1 is never enabled and no host frame is sent on
port 3, port 3 sends only idle blocks, whatever it receives, and the engine
behaves exactly as the three-port release 1.1.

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
  scrambled idle blocks on ports 2 and 3 and idle or remote fault on ports 0
  and 1;
- ``m_axis_tvalid`` and ``irq_o`` are low.

Reset in the middle of traffic discards every frame, record, order and report
in flight. Registers return to their reset values, and no partial frame is
sent after reset. A frame that was being received when reset was released is
ignored up to its end, because the receiver needs block lock and a Start.

Latency
-------

The trigger cycle *t* of a price field is the cycle in which the block
completing that field is on ``rx_block_i``. The order's start block is on
``tx_block_o[p]`` in cycle *t* + L, where *p* is the port of the order's
session (port 2 for session 0, port 3 for session 1), with

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - L
     - 29 cycles (75.52 ns)
   * - requirement
     - at most 32 cycles, and the same for every trigger

Both order ports have the same transmit pipeline, so L is the same on port 2
and port 3 and the spread between them is zero. L holds for every port,
message alignment and load while the order's port is idle. A trigger whose
order request leaves the decision unit (cycle *t* + 25) while a frame is being
sent on the order's port waits for the rest of that frame and the inter-packet
gap. A host frame never starts on either order port while an order request is
in the risk gate, but it can start between *t* and *t* + 25, as the order
transmitter section gives. A bubble between the price block and the next block
delays the trigger by the length of the bubble.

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

Session failover
----------------

Each order session is down, standby or active, as the failover unit holds it,
and at most one session is active. After reset session 0 is active, session 1
is down and failover is disabled. An order goes to the session that is active
in the order's check cycle in the risk gate and leaves on that session's port.
The host opens the TCP connection of a session with host frames on its port,
loads the session's pointers, and then moves it from down to standby with the
``STANDBY`` command and makes it active with ``SWITCH`` (a planned switch,
after which the old active session is standby). Host frames can be sent on
either port in every session state. Failback is only by these commands.

A session fails only while its ``CONTROL.enable`` is set, on the first of a
venue reset (RST or SYN), a venue close (FIN), a gap in its receive stream, a
lost response, a receive timeout (``TIMEOUT`` cycles without a good segment of
the session, zero turns the timer off) and, for session 1, the loss of port
3's link (no block lock, or hi-BER). The order session section gives the down
cycle *d* of each cause. The loss of port 2's link is never a session failure.

With failover disabled a failure sets the failed session's halt, which halts
trading until the host clears it, and nothing else changes. With failover
enabled the session halt is still set, reads in the session's ``STATUS`` and
stops the session's segments, but it does not halt trading. The risk gate sees
the two session halts of a cycle only when the failover unit's
``CONTROL.enable`` is clear in that cycle, and the host must clear a session's
halt before it makes the session standby again. The failover unit takes the
failure in cycle *d* instead:

.. list-table::
   :header-rows: 1

   * - Failure in cycle *d*
     - Result
   * - the active session, with the other session standby and, when that is
       session 1, port 3's link up
     - failover: the old session is down and the other session takes every
       order that passes the risk gate from cycle *d* + 2 on
   * - the active session, with no session to take over
     - the old session is down and trading halts (the failover halt) for
       orders that pass from cycle *d* + 2 on, until the host's
       ``HALT_CLEAR``
   * - the standby session
     - it is down and the active session is unchanged
   * - both sessions in one cycle
     - both are down and trading halts

An order that passes the risk gate in cycle *d* + 1 or earlier still goes to
the old session, so K = 2. An order on either port leaves with the latency L
of the Latency section, before and after a failover alike, and waits only for
a host frame on its own port. A ``SWITCH`` acknowledged in cycle *w* acts at the
edge that ends cycle *w* + 1, and the first order on the new port is one that
passes in cycle *w* + 3. A failure in the effect cycle of a command is handled
as without the command, and the command is refused. The failover section gives
every case and its events.

Orders of a session that goes down are resolved by the cycle in which their
start block is encoded, one cycle before the block is on ``tx_block_o``:

.. list-table::
   :header-rows: 1

   * - Order of the failed session
     - Outcome
     - ``resolve`` in its report
   * - start block encoded after *d*
     - purged, never starts, quantity released
     - purged (1), no TX stamp
   * - start block encoded at or before *d*, first FCS byte encoded at or
       after *d*
     - sent in full with an inverted FCS, quantity released
     - poisoned (2)
   * - FCS encoded good before *d*
     - orphan
     - orphaned (3) when the report follows *d*, otherwise none (0)

From cycle *d* + 1 every order that reaches the failed session's transmitter
is purged, so no order starts on its port after cycle *d* + 1. An orphan stays
open in the order table and its quantity stays reserved against the limits,
because the venue may still fill it. No response applies to it. The host
resolves it by its client order ID with a host fill (quantity and price) or a
host close, which go through the response queue of the orphan's session in
order with that queue's responses, or frees it with a host release. A kill
purges the unstarted orders of both ports, and an order that a kill and a
failure purge in the same cycle is purged once and counted as purged by the
failure.

Each order port has its own response queue of 256 entries with its own frame
groups and verdicts, and each queue applies one response per cycle, so two
responses (of different entries) can be applied in one cycle. A response that
the queue of session *s* captures in or after the down cycle of *s* is
reported with ``not_applied`` set and is never applied. A response that names
an entry of the other session is an unknown order, and one that names an
orphan is reported with outcome 6 and not applied. A full queue on either port
sets the queue-full halt.

A reset of the engine in the middle of a failover returns every unit to its
reset values (session 0 active, session 1 down, failover disabled, every queue
and the order table empty, no orphan), and an access in the first cycle after
the reset is answered as after any reset.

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
     - 4
     - receive PCS, ports 0 to 3
   * - 0x3
     - 0x30000
     - 4
     - receive MAC and verdicts, ports 0 to 3
   * - 0x4
     - 0x40000
     - 4
     - header parser, ports 0 to 3 (group filter on ports 0 to 2, session
       filter on ports 2 and 3)
   * - 0x5
     - 0x50000
     - 4
     - feed decoder, ports 0 to 2 (instances 0 to 2), and the response decoder
       of port 3 (instance 3)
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
     - 2
     - order transmitter, port 2 (instance 0) and port 3 (instance 1)
   * - 0xD
     - 0xD0000
     - 1
     - event log
   * - 0xE
     - 0xE0000
     - 3
     - order session 0 (instance 0) and session 1 (instance 1), failover
       (instance 2)

The base of instance *i* is the region's base plus 0x4000 x *i*, so the units
of port 3 are at 0x2C000 (PCS), 0x3C000 (MAC), 0x4C000 (header parser) and
0x5C000 (response decoder), the transmitter of port 3 at 0xC4000, order
session 1 at 0xE4000 and the failover unit at 0xE8000. Instances of one unit
have the same register layout. The response decoder has the offsets of the
response-stream registers of a feed decoder, and every other feed decoder
offset answers SLVERR there. The header parser of port 3 has no group table,
so the group entry offsets answer SLVERR on that instance.

An access to region 0xF, or to an instance that does not exist,
answers DECERR. An access to an unmapped offset within a region, or a
misaligned address, answers SLVERR. The software header ``sw/lpt_regs.h`` is
generated from the register tables below by ``sw/gen_regs.py``. It gives the
base of each unit's first instance, and of the response decoder and the
failover unit, and the instance stride.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - loss of block lock or hi-BER
     - frames in flight get a bad verdict, every channel of the port is
       faulted, the event is logged. On port 2 this is never a session
       failure. On port 3 it is a failure of session 1 while session 1 is
       enabled.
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
   * - session failure (venue reset or FIN, receive gap, lost response,
       receive timeout, and for session 1 the loss of port 3's link) with
       failover disabled
     - the session halt of the failed session is set and trading is halted
       until the host clears it, for either session
   * - session failure with failover enabled
     - the session goes down in its down cycle *d*. Its unstarted orders are
       purged, started ones leave with an inverted FCS and sent ones become
       orphans. If it was active and the other session is standby (for
       session 1 with port 3's link up), the other session takes the orders
       that pass from *d* + 2 on. If it was active with no standby, trading
       halts until the host clears the failover halt
   * - response of a session decoded in or after its down cycle
     - reported with ``not_applied`` set, never applied
   * - response naming an entry of the other session
     - reported as an unknown order, no state change
   * - response naming an orphan
     - reported with outcome 6 (orphan), not applied
   * - malformed order response stream
     - the segment's verdict is bad and trading is halted at it until the
       host clears it, because the venue sends the same bytes again
   * - order response naming a free entry or an older use of an entry
     - reported in a response record and otherwise ignored
   * - response queue of either order port full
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
.. include:: units/resp_decoder.rst
.. include:: units/inst_lookup.rst
.. include:: units/index_est.rst
.. include:: units/fut_book.rst
.. include:: units/kalman.rst
.. include:: units/decision.rst
.. include:: units/session.rst
.. include:: units/failover.rst
.. include:: units/risk_gate.rst
.. include:: units/order_tx.rst
.. include:: units/event_log.rst
.. include:: units/memories.rst
