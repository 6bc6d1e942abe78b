Order transmitter
~~~~~~~~~~~~~~~~~

``lpt_order_tx`` turns each order passed by the risk gate into one Ethernet
frame on an order port. There are two instances, one per order session. The
instance with parameter ``Session`` = 0 sends on port 2, and the one with
``Session`` = 1 on port 3, and both have the same pipeline, registers and
timing. Each holds the orders in a four-entry queue, patches
a host-loaded template with the order's fields and the TCP session values,
completes the IPv4 and TCP checksums on the fly, and encodes and scrambles the
frame as 25GBASE-R blocks on ``tx_block_o``. The frame starts before the
verdicts of its trigger frames are known. After the template the transmitter
sends zero pad beats until every trigger verdict has arrived, and then the FCS,
inverted when a trigger frame was bad. With the port idle, an order on
``order_i`` in cycle *o* = *t* + 27 gives its start block on ``tx_block_o`` in
cycle *o* + 2 = *t* + 29. The host can also send frames of its own on the port
from a 256-byte buffer. They go out only while no order is queued or still in
the risk gate, and an order whose request meets one already started waits for
its end and the gap.

Ports
^^^^^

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
   * - ``order_i``
     - in
     - ``order_t``
     - passed order, ``order_i.req.valid`` for one cycle, taken only when
       ``order_i.session`` equals ``Session``
   * - ``order_req_valid_i``
     - in
     - 1
     - order request of the decision unit at the risk gate's input, for one
       cycle, whether or not the gate passes it
   * - ``kill_i``
     - in
     - 1
     - purge the orders that have not started
   * - ``fail_i``
     - in
     - 1
     - ``fail[Session]`` of the failover unit's ``fo_state_t``, the down cycle
       of the instance's session
   * - ``down_i``
     - in
     - 1
     - ``down[Session]`` of the failover unit's ``fo_state_t``
   * - ``vbus_i``
     - in
     - 3 x ``vbus_t``
     - verdict broadcast of each port
   * - ``vsb_i``
     - in
     - 3 x ``vsb_t``
     - verdict scoreboard of each port
   * - ``tod_i``
     - in
     - ``tod_t``
     - time of day
   * - ``rcv_ptr_i``
     - in
     - 32
     - receive pointer of the instance's session, from its session unit
   * - ``tx_block_o``
     - out
     - 66
     - transmitted block of port 2 (``Session`` = 0) or port 3, one every
       cycle, from a register
   * - ``order_room_o``
     - out
     - 1
     - the queue can take the order of the risk gate's next decision
   * - ``release_o``
     - out
     - ``release_t``
     - open quantity given back by a poisoned or purged order, from a register
   * - ``report_o``
     - out
     - ``order_rpt_t``
     - order report when a frame ends or a failure purges an order,
       ``report_o.order.req.valid`` for one cycle, from a register
   * - ``event_o``
     - out
     - ``event_t``
     - poisoned-order events, source 9 (``EvSrcOrderTx``) for session 0 and
       source 15 (``EvSrcOrderTx1``) for session 1, from a register
   * - ``host_rpt_o``
     - out
     - ``host_rpt_t``
     - host frame report when a frame ends, ``valid`` for one cycle, from a
       register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0xC, instance ``Session``

Cycle names
^^^^^^^^^^^

The following cycles describe one frame, an order or a host frame. Every
formula below uses them.

.. list-table::
   :header-rows: 1

   * - Name
     - Cycle
   * - *q*
     - the order's request is on ``order_req_valid_i`` (*t* + 25)
   * - *o* = *q* + 2
     - the order is on ``order_i``
   * - *d*
     - the order leaves the queue, or the host frame starts, and its start
       block is encoded
   * - *s* = *d* + 1
     - the start block is on ``tx_block_o``
   * - *e*
     - the Terminate block of the frame is on ``tx_block_o`` (the frame end)

With the port idle, *d* = *o* + 1 and *s* = *o* + 2.

Order queue
^^^^^^^^^^^

An order with ``order_i.req.valid`` in cycle *o* enters the queue at the edge
that ends cycle *o*. The queue holds four orders and releases them in arrival
order. The oldest order starts in cycle *d* when all of the following hold:

* *d* >= *o* + 1,
* it is not marked for purge and ``kill_i`` is low in cycle *d*,
* the port is free in cycle *d*, that is no frame has started yet, or
  *d* >= *e*\ :sub:`prev` + *g*\ :sub:`prev` for the previous frame, with the
  gap *g* defined under Inter-packet gap.

Orders therefore start at *d*\ :sub:`i` = max(*o*\ :sub:`i` + 1,
*e*\ :sub:`i-1` + *g*\ :sub:`i-1`), and an order that meets a frame in progress
waits only for the rest of that frame and the gap.

``order_room_o`` is a function of the current cycle *x*. With *N* the number of
orders in the queue in cycle *x* and *A* = 1 when ``order_i.req.valid`` is set
in cycle *x* (else 0), it is high when *N* + *A* <= 3. The risk gate samples it
in the cycle before its order appears on ``order_i``, so a passed order always
finds room. ``order_room_o`` is low in reset and in the first cycle after
reset. An order on ``order_i`` while the queue is full is lost, and an
assertion flags it. Four entries are enough because orders are refused, not
lost, while the queue is full, and each frame occupies the port for at least 11
cycles.

Frame
^^^^^

The frame consists of the template (``TEMPLATE_LEN`` bytes, called *T*, with
the fields below patched in), then *P* pad beats of eight zero bytes each, then
the 4-byte FCS. Its length is *F* = *T* + 8 *P* + 4 bytes. The pad follows the
last template byte directly, so it need not start in lane 0, and the FCS
follows the pad (or the template when *P* = 0) in the same beat when it fits.
The pad lies outside the IPv4 total length, so the checksums and the sequence
space do not depend on it. The FCS is the IEEE 802.3 CRC-32 of bytes 0 to
*T* + 8 *P* - 1, sent least significant byte first. An inverted FCS is the
bitwise complement of the correct one.

Frame byte *b* is sent in beat *b* / 8 (integer division), lane *b* mod 8. Beat
*k* is on ``tx_block_o`` in cycle *s* + 1 + *k*. The blocks of one frame are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Block
   * - *s*
     - Start, type 0x78, lanes 1 to 7 carry 0x55 x 6 and 0xD5
   * - *s* + 1 to *s* + *F* / 8
     - data blocks of eight frame bytes, frame byte 8 *k* in lane 0
   * - *e* = *s* + 1 + *F* / 8
     - Terminate with the last *F* mod 8 bytes

The Terminate type is 0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1 or 0xFF for 0
to 7 data bytes. Its data bytes follow the type byte, and the control codes
after the Terminate are idle (0x00). In every other cycle an idle block is sent
(type 0x1E, eight idle codes 0x00, payload 0x0000_0000_0000_001E before
scrambling). A data block has sync header 2'b10 and a control block 2'b01.

The payload is scrambled with x^58 + x^39 + 1 over the payload bits in line
order, carried from block to block, as in the idle transmitter
(``s[k] = u[k] ^ s[k-39] ^ s[k-58]``). The scrambler state is all ones after
reset.

Because *T* is at least 60, a frame is at least 64 bytes and at least ten
blocks long.

Inter-packet gap
^^^^^^^^^^^^^^^^

After the Terminate block in cycle *e*, *g* idle blocks follow before the next
start block can leave. With the Terminate in lane *F* mod 8, *g* = 1 when
*F* mod 8 <= 3 (the Terminate block carries at least four idle codes) and
*g* = 2 otherwise. The next start block is therefore in cycle *e* + 1 + *g* at
the earliest, and the next order leaves the queue in cycle *e* + *g* at the
earliest. Since *F* mod 8 = (*T* + 4) mod 8, *g* depends on the template length
only.

Patched fields
^^^^^^^^^^^^^^

Each field has an offset register with a 7-bit byte offset and an enable bit.
An enabled field of length *n* at offset *a* replaces frame bytes *a* to
*a* + *n* - 1. A field may start at any byte and cross beats. Bytes at or
beyond *T* are never sent, and a disabled field changes nothing.

.. list-table::
   :header-rows: 1

   * - Field
     - Register
     - Bytes
     - Byte order
     - Value
   * - 0
     - ``FIELD_ORDER_ID``
     - 8
     - little-endian
     - ``order_id``
   * - 1
     - ``FIELD_INSTRUMENT``
     - 4
     - little-endian
     - ``INSTRUMENT_c`` of the order's contract *c*
   * - 2
     - ``FIELD_SIDE``
     - 1
     - one byte
     - 0x00 for a buy, 0x01 for a sell (the feed's bid and ask codes)
   * - 3
     - ``FIELD_PRICE``
     - 4
     - little-endian
     - ``req.price``
   * - 4
     - ``FIELD_QTY``
     - 4
     - little-endian
     - ``req.qty``
   * - 5
     - ``FIELD_IP_ID``
     - 2
     - big-endian
     - IPv4 identification
   * - 6
     - ``FIELD_TCP_SEQ``
     - 4
     - big-endian
     - TCP sequence number
   * - 7
     - ``FIELD_TCP_ACK``
     - 4
     - big-endian
     - TCP acknowledgment number
   * - 8
     - ``FIELD_IP_CSUM``
     - 2
     - big-endian
     - IPv4 header checksum
   * - 9
     - ``FIELD_TCP_CSUM``
     - 2
     - big-endian
     - TCP checksum

Where enabled fields overlap, the lowest-numbered field gives the byte.

The session values of an order are read in cycle *d*. The IPv4 identification
is the value of ``IP_ID``, the sequence number is ``SEND_PTR`` and the
acknowledgment number is ``rcv_ptr_i``, each as held in cycle *d*, so the
sequence number is the send pointer when the start block is launched.
``IP_ID`` becomes ``IP_ID`` + 1 (modulo 2^16, so 0xFFFF wraps to 0x0000) at
the edge that ends cycle *d*. Its reset value 0x0000 is the first
identification after reset, and the host can load any start value.

Checksums
^^^^^^^^^

The host loads ``IP_CSUM_BASE`` and ``TCP_CSUM_BASE`` with the 16-bit ones'
complement sums (end-around carry, folded to 16 bits) of the IPv4 header and
of the TCP pseudo header and segment, computed with the checksum fields and
every patched field of the sum set to zero. The TCP length of the pseudo header
excludes the pad.

The IPv4 checksum adds field 5. The TCP checksum adds fields 0, 1, 2, 3, 4, 6
and 7. Only enabled fields are added, and every byte of an enabled field is
added, including bytes at or beyond *T*. A byte *v* at frame byte *b* adds
256 *v* when *b* is even and *v* when *b* is odd. Every Ethernet layout places
the IPv4 header at an even byte (14 plus 4 per VLAN tag), so this is the
big-endian word alignment relative to the IPv4 header and to the TCP segment.
With *S* the base plus every added byte, folded as long as *S* > 0xFFFF by
*S* = (*S* mod 2^16) + (*S* / 2^16), the checksum is the complement of *S* in
16 bits, so *S* = 0xFFFF gives 0x0000.

The IPv4 checksum is ready for beats built from cycle *d* + 2 and the TCP
checksum for beats built from cycle *d* + 4. Beat *k* is built in cycle
*d* + *k*, so the IPv4 checksum field must start at byte 16 or later and the
TCP checksum field at byte 32 or later. The shortest layout (Ethernet without
VLAN, IPv4 without options) places the IPv4 checksum at bytes 24 and 25 (beat
3) and the TCP checksum at bytes 50 and 51 (beat 6), and every other layout
places them later. A checksum field placed earlier than the limits above
carries an unspecified value.

Trigger verdicts
^^^^^^^^^^^^^^^^

Each order carries up to three trigger frames, ``req.trig[p]`` for port *p*
with ``valid`` and ``frame_id``. When the order enters the queue in cycle *o*,
each valid trigger reads ``vsb_i[p]`` of cycle *o* at its frame ID. It is
pending when ``pending`` is set, and otherwise resolved and bad when ``bad`` is
set. The broadcast ``vbus_i[p]`` of cycle *o* is then applied. From cycle
*o* + 1 on, every cycle's broadcast is applied while the order is queued or
being sent. A pending trigger is resolved:

* by ``done`` with ``done_id`` equal to its frame ID, as bad when ``good`` is
  low,
* as bad by ``start`` with ``start_id`` equal to its frame ID, because the ID
  was reused,
* by ``done`` when both name its ID in one cycle.

A resolved trigger never changes. Let *V* be the latest cycle in which one of
the order's triggers was resolved by a broadcast (a trigger resolved by the
scoreboard counts as resolved before *o*). An order without pending triggers
has no *V*.

Pad and FCS
^^^^^^^^^^^

Let *K* = *T* / 8 (integer division), the beat that holds frame byte *T*. The
transmitter decides in cycle *d* + *K* + *j*, for *j* = 0, 1, 2 and so on,
whether the FCS follows after *j* pad beats. It places the FCS when every
trigger was resolved in an earlier cycle, or when *j* = *P*\ :sub:`max`, and
sends another pad beat otherwise. The maximum pad is

*P*\ :sub:`max` = (``MAX_FRAME_LEN`` - *T* - 4) / 8 (integer division) when
``MAX_FRAME_LEN`` >= *T* + 4, else 0,

so that the frame never exceeds ``MAX_FRAME_LEN`` bytes, counted from the
destination address through the FCS. The pad length is therefore

*P* = min(*P*\ :sub:`max`, max(0, *V* + 2 - *s* - *K*)),

and *P* = 0 for an order without *V*. The FCS is inverted when a trigger was
resolved bad, or when a trigger is still pending at *j* = *P*\ :sub:`max`
(*V* > *s* + *K* + *P*\ :sub:`max` - 2 or never resolved). In the second case
the report's verdict-missing count advances. A bad verdict does not cut the
pad short, because the FCS waits for every trigger.

Frame end
^^^^^^^^^

In cycle *e* of each order, from registers:

* ``report_o`` carries the order (``order.req.valid`` set), ``tx_stamp`` equal
  to ``tod_i`` of cycle *s*, ``tcp_seq`` equal to the sequence number of the
  order, ``pad_beats`` = *P* and ``fcs_inverted``.
* For a poisoned order (inverted FCS), ``release_o`` carries the order's
  ``entry``, ``req.contract``, ``req.side`` and ``req.qty``, and ``event_o``
  carries ``EvOrderPoisoned`` with the unit's source and the data below.

Every ``release_o`` carries ``session`` equal to ``Session``. The ``resolve``
field of ``release_o`` and ``report_o`` is ``ResolveNone`` except for the
orders of a failed session (see Session failover).

At the edge that ends cycle *e* - 1, ``SEND_PTR`` advances by
``TCP_PAYLOAD_LEN`` (modulo 2^32) when the FCS is good, and ``ORDERS_SENT``,
``ORDERS_POISONED``, ``PAD_BEATS`` and ``VERDICT_MISSING`` count. A host write
to ``SEND_PTR`` acknowledged in cycle *e* - 1 wins over the advance, which is
then lost. These counters count orders only.

.. list-table:: ``EvOrderPoisoned`` data
   :header-rows: 1

   * - Bits
     - Content
   * - 5:0
     - ``entry``
   * - 10:8
     - ``req.contract``
   * - 16
     - a verdict was missing at the maximum frame length
   * - 17
     - the FCS was inverted because the session failed
   * - 31:24
     - *P*
   * - other
     - zero

Kill
^^^^

``kill_i`` high in cycle *c* marks for purge every order in the queue in cycle
*c* and the order on ``order_i`` in cycle *c*. An order that has started
(cycle *d* at or before *c*) is sent in full. Marked orders never start. They
leave the queue oldest first, one per cycle, from cycle *c* + 1 on, and each
appears on ``release_o`` in the cycle after it leaves. ``release_o`` carries at
most one order per cycle, and the release of a poisoned frame end takes
precedence, so the oldest marked order does not leave in cycle *e* - 1 of a
poisoned frame and leaves one cycle later. ``ORDERS_PURGED`` counts at the edge
where the order leaves the queue. A purged order gives no report and no event.
Orders that arrive after cycle *c* are not marked unless ``kill_i`` is high
again, and start behind the marked ones once those have left.

Host frames
^^^^^^^^^^^

The host writes a frame of *H* bytes (60 to 256, without its FCS) into the
host frame buffer ``HOST_BUF_i``, its length into ``HOST_LEN``, and starts it
by writing 1 to ``HOST_SEND``. ``HOST_BUF_i`` holds frame bytes 4 *i* to
4 *i* + 3, byte 4 *i* in bits 7:0. The buffer is 2,048 bits of flip-flops, and
there is one, so the host writes the next frame only after the previous one
has gone. A write to ``HOST_LEN`` stores the written field (bits 8:0 of
``HOST_LEN``) limited to the range 60 to 256 (after the byte strobes).

A host frame is one frame on the port like an order, with *T* replaced by *H*
and no pad. It has *F* = *H* + 4 bytes, and its blocks, its Terminate and the
gap *g* after it follow the frame and inter-packet gap rules above. The
previous frame in the order queue rule can be a host frame. ``MAX_FRAME_LEN``
does not apply. The FCS is the CRC-32 of bytes 0 to *H* - 1, inverted when
``HOST_CTRL.invert`` is set. Frame bytes come from the buffer, or from the
patched fields below.

.. list-table:: Host frame state
   :header-rows: 1

   * - Bit
     - Set at the edge that ends
     - Cleared at the edge that ends
   * - ``HOST_STATUS.pending``
     - the acknowledge cycle of a write of 1 to ``HOST_SEND.send``
     - cycle *d* of the host frame
   * - ``HOST_STATUS.busy``
     - the acknowledge cycle of a write of 1 to ``HOST_SEND.send``
     - cycle *e* - 1 of the host frame

While ``busy`` is set, the host frame registers (``HOST_SEND``,
``HOST_CTRL``, ``HOST_LEN``, ``HOST_PAYLOAD_LEN``, ``HOST_IP_CSUM_BASE``,
``HOST_TCP_CSUM_BASE``, ``HOST_FIELD_*`` and ``HOST_BUF_i``) refuse writes. A
write whose request is first presented in a cycle with ``busy`` set is
acknowledged with ``err`` and changes nothing. Reads are served as usual. A
send command is a write with byte strobe 0 set and bit 0 equal to 1, and any
other write to ``HOST_SEND`` with ``busy`` low does nothing.

Host frame start
""""""""""""""""

The host frame starts in cycle *d* (its start block is on ``tx_block_o`` in
cycle *s* = *d* + 1) when all of the following hold in cycle *d*:

* ``HOST_STATUS.pending`` is set,
* the port is free, by the rule of the order queue,
* the order queue is empty,
* ``order_i.req.valid`` is low,
* ``order_req_valid_i`` is low in cycle *d* - 1 and in cycle *d*.

The last condition holds a host frame back while a request is in the risk
gate, because its order can reach ``order_i`` in cycle *d* + 1 or *d* + 2. It
applies to every request, passed or refused, since the gate's verdict is not
known in time. An order therefore never waits for a host frame that had not
started when its request left the decision unit, and a host frame waits for as
long as requests keep arriving. Orders purged by a kill are in the queue until
they leave it, so a host frame waits for them too.

A host frame can still start between an order's trigger cycle *t* and its
request cycle *q* = *t* + 25, and that order then waits for it. Holding host
frames back for every trigger in flight would keep them off the port whenever
a feed frame carries prices, which starves them on a busy feed, so the
transmitter looks ahead only as far as the risk gate's input.

Session patching
""""""""""""""""

A host frame is patched when ``HOST_CTRL.patch`` is set. It then takes the
session values of cycle *d* exactly as an order does (``IP_ID``, ``SEND_PTR``
and ``rcv_ptr_i``), and ``IP_ID`` steps at the edge that ends cycle *d*. Five
fields are placed by the ``HOST_FIELD_*`` registers, each with an 8-bit byte
offset and an enable bit.

.. list-table::
   :header-rows: 1

   * - Register
     - Bytes
     - Value
   * - ``HOST_FIELD_IP_ID``
     - 2
     - IPv4 identification
   * - ``HOST_FIELD_TCP_SEQ``
     - 4
     - TCP sequence number
   * - ``HOST_FIELD_TCP_ACK``
     - 4
     - TCP acknowledgment number
   * - ``HOST_FIELD_IP_CSUM``
     - 2
     - IPv4 header checksum
   * - ``HOST_FIELD_TCP_CSUM``
     - 2
     - TCP checksum

Every field is big-endian. Placement follows the patched field rules of the
order template with *H* in place of *T*, and where enabled fields overlap, the
field higher in the table gives the byte. Frame bytes 0 to 7 are never patched,
whatever the offsets. The checksums follow the checksum rules of the order
template, with ``HOST_IP_CSUM_BASE`` plus the identification field for IPv4
and ``HOST_TCP_CSUM_BASE`` plus the sequence and acknowledgment fields for
TCP, and the same earliest bytes (16 for the IPv4 checksum field, 32 for the
TCP checksum field).

An unpatched host frame leaves exactly as written in the buffer, with its FCS.
It changes neither ``IP_ID`` nor ``SEND_PTR``.

Host frame end
""""""""""""""

At the edge that ends cycle *e* - 1 of a host frame, ``HOST_SENT`` counts, and
for a patched frame whose FCS is good ``SEND_PTR`` advances by
``HOST_PAYLOAD_LEN`` (modulo 2^32). A host write to ``SEND_PTR`` acknowledged
in that cycle wins, as for orders. In cycle *e*, ``host_rpt_o`` carries the
fields below from registers.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1, in cycle *e* only
   * - ``tx_stamp``
     - ``tod_i`` of cycle *s*
   * - ``length``
     - *H*
   * - ``patched``
     - ``HOST_CTRL.patch``
   * - ``tcp_seq``, ``tcp_ack``
     - the sequence and acknowledgment numbers taken in cycle *d*, zero for an
       unpatched frame
   * - ``fcs_inverted``
     - ``HOST_CTRL.invert``

A host frame gives no ``report_o``, ``release_o`` or ``event_o``, and the
``ORDERS_*``, ``PAD_BEATS`` and ``VERDICT_MISSING`` counters ignore it. A
poisoned order between two patched host frames consumes no sequence space, so
the second host frame carries the sequence number that follows the first.

Wait of an order
""""""""""""""""

The wait is counted from the order's request cycle *q*. Take a host frame
that starts in cycle *d*\ :sub:`h`, so its start block is on ``tx_block_o`` in
cycle *d*\ :sub:`h` + 1. An order with *q* <= *d*\ :sub:`h` (requested before
that start block) is never delayed by it. An order with *q* > *d*\ :sub:`h`
and no other order ahead of it is on ``order_i`` in cycle *o* = *q* + 2 and
leaves the queue in cycle max(*o* + 1, *e*\ :sub:`h` + *g*\ :sub:`h`). Its
extra wait over an idle port is

*W* = max(0, *e*\ :sub:`h` + *g*\ :sub:`h` - *q* - 3) cycles,

which is less than the rest of the host frame after cycle *q* plus the gap.
*W* is largest for *q* = *d*\ :sub:`h` + 1, where it is (*H* + 4) / 8 (integer
division) plus *g*\ :sub:`h` - 2. The longest wait is 32 cycles, for
*H* = 256 (*F* = 260, 32 data blocks and a Terminate in lane 4, so *g* = 2).

Kill and reset of host frames
"""""""""""""""""""""""""""""

``kill_i`` does not act on host frames. A pending host frame stays pending and
starts once the purged orders have left the queue, and a started one is sent in
full, so the host can send a cancel right after a kill. Reset clears
``pending`` and ``busy``, forgets a host frame in flight, and returns the
buffer and every host frame register to its reset value.

Session failover
^^^^^^^^^^^^^^^^

The failover unit marks the down cycle *D* of the instance's session with
``fail_i``, and ``down_i`` is set from *D* + 1 until
the host makes the session standby again. In cycle *D* the transmitter
resolves every order that it holds by the cycle *d* in which the order's start
block is encoded, the cycle in which it leaves the queue. Its start block is on
``tx_block_o`` in cycle *s* = *d* + 1. Let *c* be the cycle in which the block
carrying the first FCS byte is encoded, so *c* = *e* - 1 when *F* mod 8 >= 4
(the whole FCS is in the Terminate block) and *c* = *e* - 2 otherwise.

.. list-table::
   :header-rows: 1

   * - Order in cycle *D*
     - Outcome
     - ``resolve``
   * - in the queue and not leaving in *D*, or on ``order_i`` (*d* > *D*)
     - purged, never starts
     - ``ResolvePurged``
   * - *d* <= *D* <= *c*
     - sent in full with an inverted FCS
     - ``ResolvePoisoned``
   * - *c* < *D* <= *e*, FCS good
     - sent in full with a good FCS
     - ``ResolveOrphaned`` (report only)
   * - *c* < *D* <= *e*, FCS inverted by a bad or missing verdict
     - a poisoned order as in the release
     - ``ResolveNone``

An order that leaves the queue in cycle *D* therefore starts and is poisoned,
and every order of the session that reaches ``order_i`` while
``down_i`` is set is purged, so no order starts on the port after
cycle *D*. Host frames are not affected. A host frame in progress is sent as
written, and host frames start in any state of the session by the rules of
Host frame start.

Purge
"""""

``fail_i`` in cycle *D* marks every order that is in the queue in
cycle *D* and does not leave it in *D*, and the order on ``order_i`` in cycle
*D*. In every cycle with ``down_i`` set, the orders in the queue and the
order on ``order_i`` are marked in the same way, and no order leaves the queue
to start, so ``down_i`` alone (failover enabled while the session was down)
purges as well. An order carries one mark, kill or failure,
given by the first cycle that marks it, and a failure mark when ``kill_i`` and
the failure mark it in the same cycle. It is then purged once and counted as
purged by the failure.

Marked orders leave the queue oldest first, one per cycle, from cycle *D* + 1
on, by the rule of Kill. An order with a failure mark also does not leave the
queue in cycle *e* - 1 of any order, because its report would meet that
order's report, and it leaves one cycle later. In the cycle after an order with
a failure mark leaves the queue:

* ``release_o`` carries its ``entry``, ``req.contract``, ``req.side`` and
  ``req.qty`` with ``resolve`` = ``ResolvePurged``,
* ``report_o`` carries the order with ``order.req.valid`` set, ``resolve`` =
  ``ResolvePurged`` and ``tx_stamp``, ``tcp_seq``, ``pad_beats`` and
  ``fcs_inverted`` zero.

``FAIL_PURGED`` counts at the edge where the order leaves the queue. Such an
order gives no event and is not counted in ``ORDERS_PURGED``, ``ORDERS_SENT``
or ``ORDERS_POISONED``. An order purged by kill gives a release with
``resolve`` = ``ResolveNone`` and no report, as in the release.

Poison
""""""

An order with *d* <= *D* <= *c* is sent with the pad that its verdicts give,
and its FCS is inverted. Its frame end is that of a poisoned order:
``report_o`` with ``fcs_inverted`` set, ``release_o``, ``EvOrderPoisoned``
with data bit 17 set, ``ORDERS_SENT`` and ``ORDERS_POISONED`` count, and
``SEND_PTR`` does not advance. ``report_o`` and ``release_o`` carry ``resolve``
= ``ResolvePoisoned``, and ``FAIL_POISONED`` counts with ``ORDERS_POISONED``
at the edge that ends cycle *e* - 1. The order counts here also when a bad
trigger verdict would have inverted its FCS anyway.

Orphan
""""""

An order whose good FCS was encoded before *D* is left to the risk gate. When
*D* falls between *c* + 1 and *e*, its report in cycle *e* carries ``resolve``
= ``ResolveOrphaned``, which is the only field of ``report_o`` that
``fail_i`` of cycle *e* itself can change. An order reported before *D*
carries ``ResolveNone``.

Requests around a switch
""""""""""""""""""""""""

Both instances take the same ``order_req_valid_i``, the request of the decision
unit, whatever session its order will go to. A request in cycle *q* can pass
in cycle *q* + 2 to either session, because the active session is taken in
cycle *q* + 1 by the risk gate. Every request therefore holds back the host
frames of both ports for the cycles given in Host frame start, before and
after a switch or failover alike. An order never waits for a host frame on
its own port that had not started when its request left the decision unit,
and its wait is bounded on its own port as under Wait of an order.

Both instances have the same pipeline and the same rules, so an order on
``order_i`` in cycle *o* has its start block on ``tx_block_o`` of its port in
cycle *o* + 2 on an idle port. The latency L = 29 therefore holds on port 2 and
port 3 with a spread of zero between them.

Registers
^^^^^^^^^

.. csv-table:: Order transmitter registers
   :file: ../regs/order_tx.csv
   :header-rows: 1

Register access follows the register bus protocol in the microarchitecture
description. The unit acknowledges each request in the cycle after it first
sees it. A read returns the value the register held in the cycle of the
request, and a write takes effect at the edge that ends the ``ack`` cycle.
Byte strobes apply to RW fields. A write to a read-only register is
acknowledged and ignored. An access to an unmapped offset, including
``INSTRUMENT_c`` for *c* >= ``NumContracts``, is acknowledged with ``err``.
Address bits 1:0 are ignored. Every register is 32 bits wide, so no read
latches a shadow. Counters are 32 bits and wrap.

``TEMPLATE_i`` holds frame bytes 4 *i* to 4 *i* + 3, byte 4 *i* in bits 7:0. A
write to ``TEMPLATE_LEN`` stores the written field (bits 7:0 of
``TEMPLATE_LEN``) limited to the range 60 to 128 (after the byte strobes), and
reads return the stored value.

The host must not change the template, ``TEMPLATE_LEN``, the field registers or
the checksum bases while an order is queued or being sent. Such a change can
give that order a wrong frame or checksum, but it never changes the frame
length or the timing of a frame that has started, because the length, *K* and
*P*\ :sub:`max` are taken in cycle *d*. ``IP_ID`` and ``SEND_PTR`` may be
written at any time with the effects given above. ``RECV_PTR`` reads
``rcv_ptr_i`` of the request cycle, and writes to it are ignored.

Reset
^^^^^

Reset empties the queue, forgets the frame in progress (an order or a host
frame), returns every register and the host frame buffer to its reset value and
sets the scrambler state to all ones. ``tx_block_o`` holds an unscrambled
idle block (sync header 2'b01, payload 0x0000_0000_0000_001E as sent) in reset
and in the first cycle after it, and scrambled idle blocks follow. The
unscrambled blocks do not enter the scrambler state, so the first scrambled
block is scrambled from all ones. The sync
header stays valid through a reset of any length, so the link partner keeps
block lock. Its descrambler gives errored blocks for the unscrambled ones and
for the first scrambled block, and descrambles every later block correctly.
``release_o.valid``, ``report_o.order.req.valid``, ``host_rpt_o.valid`` and
``event_o.valid`` are low in reset and in the first cycle after it. Orders in
the queue at reset are lost without a release, because the risk gate is reset
at the same time. Reset also forgets the failure marks and the failure
outcome of the frame in progress.
