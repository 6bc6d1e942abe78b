Feed decoder
~~~~~~~~~~~~

``lpt_feed_decoder`` turns the UDP payload of each accepted frame of its port
into trigger records. It frames the messages of the payload, selects a
host-loaded template by message type, extracts the fields at the template's
byte offsets and sends one record per cash or futures message, at most one per
cycle. It tracks the sequence number of each of the 16 channels of its port,
skips duplicates, flags gaps and malformed packets, and keeps a fault per
channel that blocks trading on the indices or contracts of that channel. On
port 2 it also decodes the order responses carried in the TCP payload of the
order session.

There is one instance per port, with parameter ``Port`` (0 to 2). Cycle
numbers in this section are cycles at the decoder's own pins, in the cycle
convention of the microarchitecture. A beat is *at the input in cycle n* when
it is on ``pbeat_i`` in cycle *n*.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``pbeat_i``
     - in
     - ``pbeat_t``
     - parser beat with payload bounds, channel, frame ID and time stamp
   * - ``segment_i``
     - in
     - ``seg_hdr_t``
     - session segment header from the parser of the decoder's own port,
       used on port 2 only (``trimmed`` and ``skip``)
   * - ``drop_i``
     - in
     - ``vflag_t``
     - segment dropped by the order session, used on port 2 only
   * - ``vbus_i``
     - in
     - ``vbus_t``
     - verdict broadcast of the decoder's own port
   * - ``vsb_i``
     - in
     - ``vsb_t``
     - verdict scoreboard of the decoder's own port
   * - ``link_up_i``
     - in
     - 1
     - block lock without hi-BER on the decoder's own port
   * - ``trig_o``
     - out
     - ``trig_t``
     - trigger record, from a register
   * - ``resp_o``
     - out
     - ``resp_t``
     - order response, from a register, held at zero on ports 0 and 1
   * - ``bad_o``
     - out
     - ``vflag_t``
     - frame found malformed, from a register
   * - ``inhibit_o``
     - out
     - 8 bits
     - OR of the masks of the faulted channels, from a register
   * - ``fault_pulse_o``
     - out
     - 8 bits
     - OR of the masks of the channels with a fault event, from a register
   * - ``event_o``
     - out
     - ``event_t``
     - event record, at most one per cycle, from a register
   * - ``lost_o``, ``lost_cause_o``
     - out
     - ``vflag_t``, 4 bits
     - order responses dropped for good, to the order session, from a
       register, held at zero on ports 0 and 1
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x5, instance ``Port``

``vbus_i`` and ``vsb_i`` carry the verdicts as broadcast to every consumer,
with the verdict flags merged in, so a frame that the decoder flags on
``bad_o`` reaches it again as a bad verdict.

Payload and packet format
^^^^^^^^^^^^^^^^^^^^^^^^^

A payload beat is a beat with ``valid``, ``pay`` and ``kind`` equal to
``PayUdp``. Lane *k* of a beat is ``data[8k+7:8k]``. The payload of a frame
starts in lane ``pay_start`` of the beat with ``pay_first`` and ends with lane
``pay_end`` of the beat with ``pay_last``, both inclusive, and every beat in
between holds eight payload bytes. Payload byte *j* is the *j*-th byte from
the first. A packet is the payload of one frame. ``channel``, ``frame_id`` and
``stamp`` are taken from the beat with ``pay_first``.

Every value is little-endian, so its lowest byte has the lowest payload byte
number.

.. list-table:: Packet header
   :header-rows: 1

   * - Payload bytes
     - Field
   * - 0 to 7
     - sequence number of the first message, 64 bits
   * - 8 and 9
     - message count, 16 bits

The messages follow from payload byte 10, one after the other with no gap.
Message *i* (counted from 0) has sequence number *seq* + *i*. Message byte *k*
is the *k*-th byte of the message.

.. list-table:: Message header
   :header-rows: 1

   * - Message bytes
     - Field
   * - 0 and 1
     - length of the whole message in bytes, header included, 8 at least
   * - 2
     - message type

.. list-table:: Field widths
   :header-rows: 1

   * - Field
     - Bytes
     - Record field
   * - instrument ID
     - 4
     - ``inst_id``
   * - price, signed ticks
     - 4
     - ``price``
   * - size
     - 4
     - ``size``
   * - side (0 buy, 1 sell, other values passed on)
     - 1
     - ``side``
   * - client order ID
     - 8
     - ``order_id`` (responses)
   * - leaves quantity
     - 4
     - ``leaves`` (responses)

A well-formed packet holds exactly *count* messages, every length is at least
8 and at least the extent of the message's template, and the last message ends
with the last payload byte. A packet of exactly 10 bytes with count 0 is
well-formed.

Templates and type lookup
^^^^^^^^^^^^^^^^^^^^^^^^^

Each decoder has 16 templates and a 16-entry type table. Entry *i* of the type
table holds a valid bit and a type value and selects template *i*. An entry
takes part in the lookup when its valid bit and the valid bit of template *i*
are both set. The message type is compared with every such entry and the
lowest-numbered matching entry wins. A message that matches no entry is a
type miss: it is counted and skipped, and its length still frames the next
message.

A template holds its kind (``msg_kind_e``) and, for each of the six fields,
an enable and the field's start offset (message byte of its lowest byte). Its
extent is the largest start offset plus width over the enabled fields, or 0
when none is enabled.

.. list-table:: Fields by kind
   :header-rows: 1

   * - Kind (value)
     - Required
     - Allowed
   * - ``KindIgnore`` (0)
     - none
     - none
   * - ``KindCash`` (1)
     - instrument ID, price
     - none other
   * - ``KindFutures`` (2)
     - instrument ID, side, price, size
     - none other
   * - ``KindAccepted`` (3), ``KindFill`` (4), ``KindDone`` (5),
       ``KindCancel`` (6), ``KindReject`` (7)
     - client order ID
     - price, size, leaves quantity

The key fields are every enabled field of a cash or futures template.

A template is written by a load command from the staging registers. The load
runs these checks in order and the first that fails rejects the template. A
rejected load clears the template's valid bit, keeps its stored contents,
acknowledges the command with ``err`` and leaves the check's code in
``TMPL_STATUS``. A load that
passes writes the template, sets its valid bit and leaves code 0.

.. list-table:: Template load checks
   :header-rows: 1

   * - Code
     - Rejected when
   * - 1
     - reserved, never returned (every kind value is defined)
   * - 2
     - a required field is disabled or a field that is not allowed is enabled
   * - 3
     - an enabled field ends after message byte 65534 (start + width - 1 >
       65534)
   * - 4
     - an enabled field starts before message byte 3, which overlaps the
       message header
   * - 5
     - two enabled fields share a message byte
   * - 6
     - cash or futures only, the price ends before message byte 10 (price
       start + 3 < 10)
   * - 7
     - cash or futures only, a key field ends more than 8 bytes after the last
       byte of the price (field start + width - 1 > price start + 11)

These checks keep the price fields of consecutive messages at least 11 bytes
apart, so the decoder never has more than one record to send in a cycle, and
they put every key field that follows the price into the beat after the price
beat at any alignment.

Message framing and sequence numbers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each channel has an expected sequence number in two copies, committed and
speculative. A packet is compared with the speculative copy of its channel as
it stands in the cycle after the packet's first payload beat is at the input.
Let *E* be that value, *S* the packet's sequence number and *N* its count. The packet
decides *K*, the number of leading messages that are skipped.

.. list-table:: Sequence cases
   :header-rows: 1

   * - Case
     - Condition
     - *K*
     - Effect
   * - in order
     - *S* = *E*
     - 0
     - every message is decoded
   * - duplicate
     - *S* + *N* <= *E*
     - *N*
     - no message is decoded
   * - overlap
     - *S* < *E* < *S* + *N*
     - *E* - *S*
     - decoding starts at message *E* - *S*
   * - gap
     - *S* > *E*
     - 0
     - every message is decoded, the channel's fault is set and
       ``EvSeqGap`` is logged

Sequence numbers run modulo 2^64. *A* lies after *B* when (*A* - *B*) modulo
2^64 is between 1 and 2^63, and every compare, difference and sum of this
section and the next is taken in that order and modulo 2^64. A packet whose
*S* lies exactly 2^63 after *E* lies both after and before it, and is a gap.
Skipped messages are framed and checked like the others, but produce no
record.

When the packet ends (the beat with ``pay_last``, or the beat with ``eof`` if
the frame ends first), the speculative copy of its channel is set to the
later of *E* and *S* + *D*, where *D* is *N* for a well-formed packet and the malformed index *m*
(defined below) for a malformed one. If the packet header was cut off, the speculative copy keeps
*E*. The new value is written at the edge that ends cycle *e* + 4, where *e*
is the cycle in which the ending beat was at the input.

In the same cycle *e* + 4 the decoder captures the frame ID and reads the
verdict scoreboard and the verdict broadcast of that cycle. When the frame's
verdict is known (not pending in ``vsb_i``, or a ``done`` or ``start`` with
that frame ID on ``vbus_i`` in that cycle), it is applied in cycle *e* + 4.
Otherwise the decoder holds the capture and applies the first ``done`` or
``start`` with that frame ID, in the cycle in which it is on ``vbus_i``. A
verdict applied in cycle *a* changes the sequence copies at the edge that ends
cycle *a*, and a restore overrides the write of the new speculative value to
the same channel in that cycle.

.. list-table:: Verdict of a packet's frame
   :header-rows: 1

   * - Verdict
     - Effect
   * - good (``done`` with ``good``, or resolved and not ``bad`` in the
       scoreboard)
     - the committed copy takes the value written to the speculative copy at
       *e* + 4
   * - bad (``done`` without ``good``, ``start`` with the same ID, or
       ``bad`` in the scoreboard)
     - the speculative copy takes the committed copy, the channel's fault is
       set and ``EvBadVerdict`` is logged

The decoder holds one capture at a time. The verdict of a frame always comes
before the next packet of the port ends, because the MAC sends it two cycles
after the Terminate block. If a capture is still held when the next packet
reaches *e* + 4 and its verdict is not on ``vbus_i`` in that cycle, the held
capture is applied as bad in that cycle.

Messages with records
^^^^^^^^^^^^^^^^^^^^^

A message of kind cash or futures that is decoded (its index is at least *K*)
and not dropped as malformed produces one trigger record. Messages of the
other kinds, skipped messages and type misses produce none.

The price beat of a message is the payload beat that holds the last byte of
its price, at the input in cycle *p*. The trigger beat is the first valid beat
after it. If the price beat has ``pay_last`` or ``eof`` set, the record is on
``trig_o`` in cycle *p* + 3. Otherwise it is on ``trig_o`` two cycles after the
trigger beat is at the input, which is *p* + 3 when no bubble follows the price
beat and *p* + 3 + *b* after a bubble of *b* cycles.

.. list-table:: Record fields
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1 in the record's cycle, 0 otherwise
   * - ``kind``
     - the template's kind
   * - ``port``
     - ``Port``
   * - ``channel``, ``frame_id``, ``stamp``
     - from the packet's ``pay_first`` beat
   * - ``inst_id``, ``price``, ``size``, ``side``
     - the message bytes at the template's offsets, 0 for a field that is not
       enabled

Fields may straddle beats at any alignment. Messages may start in any lane,
and several messages may share a beat. The decoder holds the fields of at most
two messages at once, which the template checks make sufficient at full rate.

Feed lines and gap fill
^^^^^^^^^^^^^^^^^^^^^^^

A venue publishes each channel twice, on line A and line B, as two multicast
groups that carry the same packets with the same sequence numbers. Both lines
arrive on the venue's port. The group filter entry of each line names the
same channel and its own line, and every parser beat carries the line of the
entry that accepted the frame (``line``, ``LineA`` or ``LineB``), so the
line of a packet is that of its ``pay_first`` beat. The sequence rule of the
section above arbitrates between the lines: the first copy of a message is
decoded and a later copy is skipped, whichever line brings it.

Each port has a fill window register ``FILL_WINDOW`` in cycles (0 to
2^24 - 1). With a window of zero, its reset value, the decoder behaves as
given in the sections above. The rules below apply from the first packet
that a non-zero window lets open a range, and a range once open follows them
until it closes, also when the window is written meanwhile.

Each channel has a fill state: an open bit, the lowest unfilled number *lo*,
the highest number of the range *hi*, the line that opened it and a deadline
counter. A channel is *blocked* while its fault is set or its range is open.
``inhibit_o`` is the OR of the masks of the blocked channels, so an open range
blocks trading on the channel's indices or contracts, and the basis filter
takes no observation on them, exactly as a fault does. An open range never
empties a book and gives no ``fault_pulse_o``.

A packet of channel *c* and line *L* is classified in the cycle in which a
gap of the section above would be found. Let *E* be the expected number as
above, *S* the packet's sequence number and *N* its count. The packet decides
three message indices *F0* <= *F1* <= *K*: message *i* is skipped when
*i* < *F0* or *F1* <= *i* < *K*, decoded as a fill when *F0* <= *i* < *F1*,
and decoded live when *i* >= *K*. A packet that fills nothing has
*F0* = *F1* = 0 and the *K* of the sequence cases. The open and fault bits of
the channel and ``FILL_WINDOW`` are taken as they stand in that cycle
(*h* + 2), and *lo*, *hi* and the range's line in the cycle in which *E* is
taken. A range cannot open or change between the two cycles, because only a
packet's compare opens a range and only its capture changes *lo*. The
conditions of the table below follow the order of the section above, and
*S* - *E* is the difference modulo 2^64.

.. list-table:: Sequence cases with a fill window
   :header-rows: 1

   * - Case
     - Condition
     - Effect
   * - open
     - no fault, no open range, ``FILL_WINDOW`` not 0, *S* > *E*,
       *S* - *E* <= 65,535
     - range [*E*, *S* - 1] opens with line *L* and a deadline of one window,
       every message is decoded live, ``EvRangeOpen`` is logged
   * - gap too long
     - no fault, no open range, ``FILL_WINDOW`` not 0, *S* - *E* > 65,535
     - the channel faults (cause 4), every message is decoded live
   * - second gap
     - range open, *S* > *E*
     - the channel faults and the range closes (cause 2), every message is
       decoded live
   * - fill
     - range open, *L* not the range's line, *S* <= *lo* < *S* + *N*
     - *F0* = *lo* - *S*, *F1* = min(*hi* + 1 - *S*, *N*), *K* as in the
       sequence cases
   * - lost on both lines
     - range open, *L* not the range's line, *lo* < *S* <= *E*
     - the channel faults and the range closes (cause 3), *K* as in the
       sequence cases
   * - duplicate or overlap
     - range open, any other packet with *S* <= *E*
     - *K* as in the sequence cases, nothing fills

Every other packet follows the sequence cases of the section above. The gap
count ``CNT_GAPS`` counts the packets of the open, gap too long and second
gap cases as well. On a channel whose fault is set no range opens, and a
packet after *E* is a gap as above. A fault event of the channel in cycle
*h* + 2 (link loss, a malformed finding of the same packet, or a bad verdict
of an earlier packet applied in *h* + 2) also keeps the range from opening:
``EvRangeOpen`` is not logged and ``CNT_OPENED`` does not count it, while
``CNT_GAPS`` still counts the packet. A finding of the packet
in cycle *h* + 1 has set the fault by cycle *h* + 2, so the packet is a gap as
on a faulted channel. A fault clear counts by the cycle in which it takes
effect. One that takes effect at the edge that ends cycle *h* + 1 or earlier
finds the channel without a fault, so the packet opens a range (or faults
with cause 4 when the gap is too long). A clear acknowledged in *h* + 1 and
refused by its own conditions, or one acknowledged in *h* + 2 or later,
leaves the packet a gap on a faulted channel. The gap's fault is then set on
the pins in *h* + 3 and refuses a clear acknowledged in *h* + 2.

A fill message is framed, checked, counted and extracted like a live message,
and a fill message of kind cash or futures produces a record with ``fill``
set. A fill record leaves only while its range is open, so a record that would
be on ``trig_o`` in cycle *t* is dropped when the range is already closed in
the cycle before. The message is still counted. This holds for every close,
also for the bad verdict of an earlier packet of the channel applied while the
fill packet is being decoded (a held capture, cause 6): the fill records up to
the cycle after the verdict leave, the later ones are dropped, and the fill
packet's capture finds the range closed and changes nothing. The verdict's
restore comes before that capture, which still sets the speculative copy as
above from the *E* of the fill packet's own compare, so the next in-order
packet of the channel is not a gap. When a fill
packet ends, its capture (cycle *e* + 4, as above) sets *lo* to the later of
*lo* and *S* + *D*, with *D* as for the speculative copy. When *lo* then lies
after *hi*, the range closes filled: the open bit is cleared at the
edge that ends cycle *e* + 4, the block lifts on ``inhibit_o`` in cycle *e* +
5 and ``EvRangeFilled`` is logged. When a fault event of the channel falls in the capture cycle, the
fault wins: the range closes with the fault's cause, *lo* keeps its value and
``EvRangeFilled`` is not logged. The range never grows, and *lo* never
moves back while it is open. The speculative and committed copies of *E* follow
the rules above, and *E* is not changed by fill messages, which lie before it.

A range opens at the edge at which the gap's fault would have been set, so it
is open on the pins from cycle *o* = *h* + 3, *h* being the input cycle of the
beat holding payload byte 9, and *W* is the window in cycle *h* + 2. Its deadline counter is loaded with the window and
counts down once per cycle. If the range is still open in cycle *o* + *W* - 1,
the fault is set on the pins in cycle *o* + *W* (cause 1). A range that closes
filled at the edge that ends cycle *o* + *W* - 1 closes without a fault.
``FILL_DEADLINE`` shows the counter, which is *W* in cycle *o* and 1 in cycle
*o* + *W* - 1.

The channel faults and its range closes, in the cycle that the cause gives,
on each of these causes:

.. list-table:: Range fault causes
   :header-rows: 1

   * - Cause
     - Case
     - Fault and close on the pins in cycle
   * - 1
     - deadline passed
     - *o* + *W*
   * - 2
     - second gap
     - *h* + 3
   * - 3
     - lost on both lines
     - *h* + 3
   * - 4
     - gap too long (no range opens)
     - *h* + 3
   * - 5
     - sequence load of the channel (``SEQ_CMD``)
     - the cycle after the load is applied
   * - 6
     - bad verdict on a packet of the channel that is not skipped whole
     - the cycle after the verdict is applied
   * - 7
     - malformed packet of the channel
     - the cycle of the finding plus 1
   * - 8
     - link loss
     - *n* + 1, as for the link loss fault

A fault that closes an open range, and the faults of causes 1 to 5, log
``EvRangeFault`` with the cause in place of the event that the fault would
otherwise log (``EvSeqGap``, ``EvMalformed`` or ``EvBadVerdict``), except
link loss, which closes every range without a decoder event. When the deadline
passes in the cycle in which another fault of the channel reaches the pins,
both are fault events of that cycle. The fault count goes up once, and the
deadline's ``EvRangeFault`` of cause 1 meets the other event by the order of
the Events section, so it is dropped and counted in ``CNT_EVENT_DROPS``. Beside
a link loss, which logs nothing, it is sent. Every range
fault counts as a fault event: the fault bit is set, the fault count goes up
and ``fault_pulse_o`` carries the channel's mask, so the futures books of the
channel are emptied as for any other fault. A range ends without a fault only
when it is filled.

A packet is *skipped whole* when *S* < *E*, *S* + *N* <= *E* and it fills
nothing. While ``FILL_WINDOW`` is not 0 in the cycle in which the verdict of
a packet skipped whole is applied, a bad verdict on it is only counted in the
``CNT_SKIPPED_BAD`` counter of its line: it restores nothing, sets no fault,
logs no event and is not counted in ``CNT_BAD_VERDICTS``. Such a packet
delivered no record and changed no sequence state. A bad verdict on any
other packet acts as in the section above, and on a channel with an open
range it is cause 6.

Records carry the message's sequence number in ``seq`` (*S* + *i* modulo
2^64 for message *i*), ``fill`` for a fill message and, in ``load_count``,
the channel's load count as it stands when the record leaves. The load count
is an 8-bit per-channel counter that goes up by one, and wraps, on every
sequence load of the channel, and the estimator and book use it to treat
numbers stored before the channel's last load as older. A fill record is
never a trigger. It reaches the estimator and the book in the cycles of a
live record and starts no decision and no filter observation.

Every instrument must be published on one channel of its port, because the
estimator and book compare the numbers of one row or book side only with
each other. The group entries of a channel's two lines name the same
channel.

Each port counts, per line, the packets that delivered at least one record
(live or fill, ``CNT_DELIVERED``), the packets skipped whole
(``CNT_SKIPPED``), the ranges the line opened (``CNT_OPENED``), its fill
records (``CNT_FILLS``) and the bad verdicts on its packets skipped whole
(``CNT_SKIPPED_BAD``). A packet is counted in ``CNT_DELIVERED`` or
``CNT_SKIPPED`` in cycle *e* + 5, an opened range in cycle *o*, a fill record
in the cycle after it is on ``trig_o`` and a bad verdict in the cycle after it
is applied. Packets skipped whole are counted whatever the window, and two
bad verdicts applied in one cycle (a held capture and the capture of the
next packet) are both counted.

The host reads a channel's fill state by writing the channel into
``FILL_SELECT`` and reading ``FILL_STATE`` (open bit, line and the length
*hi* - *lo* + 1 of the unfilled part), ``FILL_LOW_LO`` and ``FILL_LOW_HI``
(*lo*, the low word read latching the high word) and ``FILL_DEADLINE``. Every
read returns the state of its acknowledge cycle. While the channel has no open
range, the length and ``FILL_DEADLINE`` read 0, ``FILL_LOW`` keeps the last
value of *lo*, and ``LINE`` keeps the line of the last range (0 after reset).
The high word of ``FILL_LOW`` is latched apart from that of the
``SEQ_*`` registers. ``FILL_OPEN`` and ``BLOCKED`` show every channel at once.

A write of ``FILL_WINDOW`` takes effect at the edge that ends its acknowledge
cycle. Ranges already open keep their deadlines, and the new value applies to
ranges opened later. A write of 0 stops new ranges and the rule for packets
skipped whole, while open ranges still fill, expire or fault by their rules.
Reset closes every range and clears the fill states, load counts, counters
and the window, so the first packet of a channel after reset is compared with
an expected number of 0 as before.

Order responses
^^^^^^^^^^^^^^^

On port 2 the decoder reads the order session's TCP payload beats (``kind``
equal to ``PayTcp``), which the parser passes only for segments that it
admits against its speculative receive pointer. Their payload forms one byte
stream of response messages in the message format above, back to back and
without a packet header. A segment's payload bounds are given as for a
packet, and its ``frame_id``, ``channel`` and ``stamp`` are taken from its
``pay_first`` beat. The segment's ending beat is its ``pay_last`` beat, or its
``eof`` beat if the frame ends first. After reset or a ``RESP_RESET`` write,
the next TCP payload byte taken by the stream is byte 0 of a message. On
ports 0 and 1 TCP payload beats and ``segment_i`` are ignored and ``resp_o``
stays zero.

A segment is trimmed when ``segment_i.valid`` and ``segment_i.trimmed`` are
set in the cycle of its ``pay_first`` beat, which is always the cycle of the
segment's header. The stream then drops payload bytes 0 to *K* - 1, with *K*
equal to ``segment_i.skip``, and takes payload byte *K* as the next byte after
the last byte of the segment before. A dropped byte is neither decoded nor
checked. Every other rule of this section holds for a trimmed segment as it
stands, with its bytes in the beats and lanes in which they arrive: response
and finding cycles follow from the beats holding bytes *K* onward, and the
ending beat, capture and verdict are those of the whole segment, also when
the frame ends before byte *K*. A segment that is not trimmed is taken from
payload byte 0.

A message can be split across any number of segments, and the longest
response is the longest message, 65,535 bytes. The decoder keeps the position
in the current message and the fields gathered so far (the stream state), not
the bytes, so a split message costs nothing.

A message whose type selects a template of kind ``KindAccepted``,
``KindFill``, ``KindDone``, ``KindCancel`` or ``KindReject`` produces exactly
one response. Type misses and messages of other kinds produce none but still
frame the next message. The message is decoded with the type table and
template in force when its type byte is at the input, and a later change of
that template does not affect it.

The response is on ``resp_o`` in cycle *n* + 3, where *n* is the input cycle of
the beat holding the message's last byte. Every length is at least 8, so at
most one message ends in a beat, ``resp_o`` carries at most one response per
cycle, and responses leave in stream order.

.. list-table:: Response fields
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1 in the response's cycle, 0 otherwise
   * - ``kind``
     - the template's kind
   * - ``frame_id``, ``stamp``
     - from the segment holding the message's last byte
   * - ``order_id``, ``price``, ``size``, ``leaves``
     - the message bytes at the template's offsets, 0 for a field that is not
       enabled

The stream state is kept in two copies, live and committed, like the
sequence numbers. Each segment is captured in cycle *e* + 4 for its ending
beat at *e*, and its verdict is found and applied with the rules of the packet
verdict (scoreboard and broadcast in the capture cycle, otherwise the first
``done`` or ``start`` with its frame ID). The response capture is held
separately from the packet capture.

.. list-table:: Verdict of a segment
   :header-rows: 1

   * - Verdict
     - Effect
   * - good
     - the committed copy takes the stream state at the end of the segment
   * - bad
     - the live stream state takes the committed copy at the edge that ends
       the cycle in which the verdict is applied

A bad verdict applied in cycle *v* drops the TCP beats at the input in cycles
*v* - 2 to *v*, so none of their responses leaves. The beats at *v* - 2 and
*v* - 1 are still checked, and a finding in them is reported in full, with
``EvMalformed``, ``bad_o``, ``lost_o``, ``CNT_MALFORMED`` and
``RESP_STATE.MALFORMED`` up to the restore. The beat at *v* is neither decoded
nor checked. After a bad segment the session's
receive pointer returns to the first byte that the segment added (its first
byte, or *S* for a trimmed segment), and the decoder's stream returns to the
same point. From the ports of the engine, the next segment's ``pay_first``
beat is at the input in cycle *v* + 3 or later, because a verdict is applied
at most six cycles after the word that closes the frame (a Terminate, or the
next frame's Start), and the next frame's first payload beat reaches the
decoder at least nine cycles after that word.

A segment that is open across the restore, or that the parser admitted in
cycle *v* against the pointer of before the restore, does not follow the
committed state, and the decoder stops the stream rather than decode the rest
of it from there. The case is a segment whose ``pay_first`` beat is at the
input in cycle *v* + 1 or earlier and whose ending beat is at the input after
cycle *v*. The stream is then stopped in cycle *s*, which is *v*, or *v* + 1
when the ``pay_first`` beat is in *v* + 1, as for a capture with a held
verdict (below): no beat after *v* is decoded, ``RESP_STATE.STOPPED`` is set
at the edge that ends cycle *s* and ``lost_o`` reports the stop in cycle
*s* + 1 with that segment's frame ID. A ``RESP_RESET`` acknowledged in cycle
*s* wins, and the stream is not stopped. The segment's capture and verdict
are applied as for any other segment, so the stream keeps the committed
state. A segment whose ``pay_first`` beat is at the input in cycle *v* + 2 or
later was admitted against the restored pointer and is decoded from the
committed state. The stop does not arise from the engine's ports.

A segment dropped by the session is treated as bad. Let ``drop_i.valid`` be
set in cycle *x* with the frame ID of a segment whose ``pay_first`` beat is
at the input in cycle *x* or earlier and whose ending beat is in cycle
*x* - 4 or later. Its TCP beats at the input in cycle *x* or later are then
not decoded, and its capture, in cycle *x* or later, applies a bad verdict
whatever the scoreboard and broadcast show and is never held. If instead the
frame ID is that of the held capture in cycle *x*, a bad verdict is applied
in cycle *x* and the capture is no longer held. Any other ``drop_i`` changes
nothing. The rules above for a bad verdict hold for each of these restores.

A partial message at the end of a good segment waits for the next segment
that reaches the decoder, however late. A segment that is lost or out of order
never reaches the decoder, so the partial message is completed by the
retransmitted segment once it arrives in order. After a session reset the host
must write ``RESP_RESET`` before the new session's first segment, because the
new stream starts at a message boundary. A ``RESP_RESET`` acknowledged in
cycle *a* drops the TCP beats at the input in cycles *a* - 2 to *a* and the
captures of segments whose ending beat was at the input in cycles *a* - 4 to
*a*. The findings of the beats at *a* - 2 and *a* - 1 are reported as for a
restore (above), and the next byte taken is byte 0 of a message, also when it
belongs to the segment that was open across the reset.

The TCP and IPv4 headers put at least six beats between the ending beat of
a segment and the first payload beat of the next, and the decoder relies on
at least three, so a segment's stream state has settled when it is
captured.

The held capture's verdict is applied in the cycle in which it is on
``vbus_i``, also when that cycle lies between the next segment's ending beat
and its capture. If a response capture is still held when the next segment is
captured in cycle *c* and its verdict is not on ``vbus_i`` in that cycle, the
stream is stopped: no response leaves until ``RESP_RESET``, and
``RESP_STATE.STOPPED`` is set at the edge that ends cycle *c*. The verdict of a segment always comes
before the next segment ends, so this is a guard rather than a case of normal
operation. A ``RESP_RESET`` acknowledged in cycle *c* wins, and the stream is
not stopped.

The decoder holds one response capture at a time. A capture whose verdict is
not known in its own cycle takes the place of the held one, whose verdict is
then no longer awaited. A capture whose verdict is known in its own cycle
applies it at once and leaves the held one in place. This holds in the cycle
of a stop as in any other. When the held capture's verdict is on ``vbus_i`` in
the cycle of a capture whose own verdict is known, a good verdict of the
capture commits the capture's stream state over the held one's, and a bad
verdict of either restores the committed copy that results. A stopped stream decodes no beat, but its segments
are still captured, and their verdicts and that of the held capture still
commit or restore the stream state.

.. list-table:: Malformed response stream
   :header-rows: 1

   * - Cause
     - Condition
     - Found in cycle
   * - 5
     - a message length is below 8
     - *n* + 1, *n* the input cycle of the beat holding message byte 1
   * - 6
     - the message's type matches a template and its length is below the
       template's extent
     - *n* + 1, *n* the input cycle of the beat holding message byte 2

A finding stops decoding of the stream, so neither the malformed message nor
any later one produces a response, until a bad verdict restores the
committed copy or the host writes ``RESP_RESET``. The segment's frame ID is put
on ``bad_o`` in the cycle after the finding, ``EvMalformed`` is logged in that
cycle with *m* = 0 and the cause, and ``CNT_MALFORMED`` counts it. No channel
fault is set. Because the flag makes the segment bad, its verdict always
restores the stream, and the receive pointer of the session does not pass it.

A malformed response stream loses its responses for good, because the venue
sends the same bytes again after the restore and they meet the same finding.
A stopped stream loses every later response until ``RESP_RESET``. Both are
reported to the order session by one cycle of ``lost_o.valid``, and the
session halts trading on them.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycle
     - ``frame_id``
     - ``lost_cause_o``
   * - malformed response stream
     - the cycle of the finding
     - the segment's frame ID
     - the malformed cause, 5 or 6
   * - stopped stream
     - *c* + 1
     - the frame ID of the segment captured in cycle *c*
     - 7
   * - stream stopped behind a bad verdict
     - *s* + 1
     - the frame ID of the segment open across the verdict
     - 7

A finding and a stop never fall in one cycle, because a finding is reported
no later than the cycle after its beat and a stop comes after the last beat
that the stream decoded. When both kinds of stop fall in one cycle, one pulse
is sent, with the frame ID of the captured segment. Only the first
stop is reported, so a stream that is already stopped gives no pulse until
``RESP_RESET``. ``lost_o`` is low in every other cycle.

A read of ``RESP_STATE`` acknowledged in cycle *r* returns the stream state
of cycle *r*. The stream state after a TCP payload beat at the input in cycle
*n* is shown from cycle *n* + 1. A restore applied in cycle *v* shows the
committed copy from *v* + 1, and a ``RESP_RESET`` acknowledged in cycle *a*
clears every bit from *a* + 1, over any beat at the input up to that cycle.

.. list-table:: Response stream state
   :header-rows: 1

   * - Bit
     - Set
   * - ``PARTIAL``
     - while the stream has taken at least one byte of a message and not its
       last
   * - ``HELD``
     - from *c* + 1 for a capture in cycle *c* whose verdict is not known in
       *c*, through the cycle in which the verdict of the held capture is
       applied
   * - ``MALFORMED``
     - from the cycle of a finding until a restore or ``RESP_RESET``
   * - ``STOPPED``
     - from *c* + 1 for a stop at the capture in cycle *c* until
       ``RESP_RESET``

A finding freezes the stream state, so while ``MALFORMED`` is set,
``PARTIAL`` keeps the value it had before the beat holding the byte of the
finding.

Malformed packets
^^^^^^^^^^^^^^^^^

The earliest of these findings in a packet makes it malformed. The malformed
index *m* is the index of the message at which it was found.

.. list-table:: Malformed causes
   :header-rows: 1

   * - Cause
     - Condition
     - *m*
     - Found in cycle
   * - 1
     - a message length is below 8
     - the message's index
     - *n* + 1, *n* the input cycle of the beat holding message byte 1
   * - 2
     - the message's type matches a template and its length is below the
       template's extent
     - the message's index
     - *n* + 1, *n* the input cycle of the beat holding message byte 2
   * - 3
     - the payload ends before the end of the packet header or of a message
     - the index of the cut message, 0 for a cut header
     - *n* + 1, *n* the input cycle of the ending beat
   * - 4
     - a message starts at index *N*
     - *N*
     - *n* + 1, *n* the input cycle of the beat holding message byte 0
   * - 4
     - the payload ends at the end of a message, or of the header, after
       fewer than *N* messages
     - the number of messages
     - *n* + 1, *n* the input cycle of the ending beat

When findings coincide in one cycle the one with the smallest *m* is taken,
and on equal *m* the lowest cause. A malformed packet drops every message from
index *m* on, so no record of those messages is on ``trig_o`` after the cycle
of the finding, and the rest of the packet is framed but not checked again.
Records of messages before *m* leave normally. The channel's fault is set and
``EvMalformed`` is logged.

A malformed frame must be bad for every consumer, as for a bad FCS, because a
record of an earlier message may already have triggered an order. The decoder
therefore puts the packet's frame ID on ``bad_o`` with ``valid`` for one cycle,
the cycle after the finding, which is also the cycle in which the fault is set
on the pins. Every finding is made no later than cycle *e* + 1 for the
packet's ending beat at *e*, and the ending beat is never after the frame's
``eof`` beat, so the flag is on ``bad_o`` no later than two cycles after the
``eof`` beat is at the input. This is inside the verdict flag window
(``FlagWindow``, 3 cycles), so the flag always joins the frame's verdict. The
packet's own capture then applies the bad verdict like any other (sequence
restore, ``EvBadVerdict``).

The ending beat of a packet is its ``pay_last`` beat. A frame can end
(``eof``) before ``pay_last`` after loss of lock or a truncated frame. The
``eof`` beat is then the ending beat, and the payload is taken to end with the
last byte of the last payload beat, so such a packet is malformed with cause 3
when that byte is inside the header or a message and with cause 4 when it ends
a message before the *N*-th.

Channel faults
^^^^^^^^^^^^^^

Each channel has a fault bit, an 8-bit fault count and an 8-bit mask. The mask
is an index mask on ports 0 and 1 and a contract mask on port 2. A fault event
on a channel sets its fault bit and adds one to its fault count, which wraps.
This happens whether or not the fault is already set, and at most once per
cycle however many events coincide. The fault stays set until the host clears
it.

.. list-table:: Fault events
   :header-rows: 1

   * - Event
     - Channels
     - Fault set on the pins in cycle
   * - sequence gap
     - the packet's channel
     - *h* + 3, *h* the input cycle of the beat holding payload byte 9
   * - malformed packet
     - the packet's channel
     - the cycle of the finding plus 1
   * - bad verdict
     - the packet's channel
     - the cycle in which the verdict is applied, plus 1
   * - link loss, ``link_up_i`` low in cycle *n* and high in cycle *n* - 1
       (or *n* - 1 in reset)
     - every channel, once per outage
     - *n* + 1

The fault bits, ``inhibit_o``, ``fault_pulse_o`` and ``event_o`` all change
together in the cycle given above. ``inhibit_o`` is the OR of the masks of
every channel whose fault bit is set, and ``fault_pulse_o`` is the OR of the
masks of every channel that had a fault event, in the same cycle.

A bad verdict is applied at *e* + 4 at the earliest, and the last record of a
packet is on ``trig_o`` by *e* + 3, so its fault pulse is always at least two
cycles after the last record of the frame. A gap's fault pulse comes before
the first record of the packet. A malformed finding leaves the records of
earlier messages in their own cycles, so such a record can be on ``trig_o`` in
the cycle of the fault pulse or later. When a record and a fault pulse share a
cycle, the record is to be applied first.

The decision unit samples ``inhibit_o`` in its decision stage. A trigger whose
price beat is at the decoder input in cycle *p* sees every fault set on the
pins in cycle *p* + 14 or earlier.

An outage is one fault event however long it lasts, so the fault count tells
the host whether anything happened since it read the count.

The host clears a fault by writing ``FAULT_CLEAR`` with the channel and the
fault count it read before reloading the channel. The clear takes effect at
the edge that ends its acknowledge cycle *a*, only if ``link_up_i`` is high in
cycle *a*, the count in cycle *a* equals the written value and no fault of the
channel is set on the pins in cycle *a* + 1, which wins over the clear. A clear
is therefore refused while the link is down, because the prices it would vouch
for are stale. A clear that does not take effect changes nothing and is
acknowledged without ``err``.

Events
^^^^^^

``event_o`` carries ``source`` = ``EvSrcDecoder`` + ``Port`` and one of the
codes below. ``data[3:0]`` is the channel and ``data[7:4]`` the frame ID of the
packet.

.. list-table::
   :header-rows: 1

   * - Code
     - ``data[47:8]``
   * - ``EvSeqGap``
     - bits 39:0 of the packet's sequence number *S*
   * - ``EvMalformed``
     - bits 23:8 hold *m*, bits 27:24 the cause (1 to 6), the rest 0
   * - ``EvBadVerdict``
     - 0
   * - ``EvRangeOpen``
     - bits 23:8 hold the gap length *S* - *E*, bit 24 the line, the rest 0
   * - ``EvRangeFilled``
     - bit 8 holds the line of the filling packet, the rest 0
   * - ``EvRangeFault``
     - bits 11:8 hold the cause (1 to 7), bit 12 the range's line (the
       packet's line for cause 4), bits 31:16 the unfilled length
       *hi* - *lo* + 1 (0 for cause 4), the rest 0. For causes 1 and 5 the
       frame ID field is 0.

When events coincide, the one highest in this list is sent and the others are
dropped and counted in ``CNT_EVENT_DROPS``: gap (``EvSeqGap``,
``EvRangeOpen`` or an ``EvRangeFault`` of cause 2, 3 or 4), malformed (of a
packet or of the response stream, or cause 7), bad verdict of a held capture
(or cause 6), bad verdict applied at *e* + 4 (or cause 6), ``EvRangeFilled``,
deadline (cause 1), sequence load (cause 5). Deadlines of several channels in
one cycle send the lowest channel's event and count the others as dropped. An ``EvMalformed`` of the response stream is thus sent in place of a
bad verdict event of its cycle, and is dropped and counted when a gap event
falls in its cycle. A packet and the response stream are never found
malformed in the same cycle, because their payload beats never share a cycle
and each finding is made at most one cycle after its beat.

Counters
^^^^^^^^

Every counter is 32 bits wide and wraps. Whether a message is counted is
decided in the cycle after its type byte is at the input. It is not counted
when its packet was found malformed at that message or an earlier one no later
than that cycle. Otherwise it is counted once,
as a duplicate if its index is below *K*, and otherwise as a message when its
type matches a template and as a type miss when it does not.

A fill message is counted as a message or a type miss, and only the skipped
messages of a packet that fills (*i* < *F0* or *F1* <= *i* < *K*) as
duplicates.

Only the messages of packets are counted in ``CNT_MESSAGES``,
``CNT_DUPLICATES`` and ``CNT_TYPE_MISSES``. The messages of the response
stream are not, because the order session counts its segments and responses
in its own counters. Of the response stream, the decoder counts only the
responses on ``resp_o`` and each finding of a malformed stream. A segment
verdict is never counted in ``CNT_BAD_VERDICTS``, whether good or bad.

A counter read returns the value of the read's acknowledge cycle. A message
is added in cycle *n* + 4, where *n* is the input cycle of its type byte. A
record is added in the cycle after it is on ``trig_o``. A gap, a malformed
packet or a bad verdict is added in the cycle in which its fault is set on the
pins, a malformed response stream in the cycle in which its frame ID is on
``bad_o``, and a dropped event in the cycle after the event that took its
place is on ``event_o``.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``CNT_MESSAGES``
     - decoded messages that matched a template
   * - ``CNT_DUPLICATES``
     - messages skipped because their index is below *K*
   * - ``CNT_TYPE_MISSES``
     - decoded messages that matched no template
   * - ``CNT_GAPS``
     - packets in the gap case
   * - ``CNT_MALFORMED``
     - malformed packets and malformed response streams
   * - ``CNT_RECORDS``
     - records on ``trig_o``
   * - ``CNT_BAD_VERDICTS``
     - packets whose frame got a bad verdict
   * - ``CNT_EVENT_DROPS``
     - events dropped because another took the cycle
   * - ``CNT_RESPONSES``
     - responses on ``resp_o``, added in the cycle after the response

Host commands and traffic
^^^^^^^^^^^^^^^^^^^^^^^^^

Every register access is acknowledged in the cycle in which its request is
first on ``reg_req_i``, or one cycle later when the cycle before had an
acknowledge, whatever the traffic. No access waits for the decoder.

Template loads (operation 0) and invalidations (operation 2), type table
writes and sequence loads (``SEQ_CMD``) change tables that a packet in flight
reads, so they are deferred. A deferred command takes its contents in its
acknowledge cycle *a*: a load takes the staging registers and the result of
the load checks, a sequence load the values of ``SEQ_LOAD_LO`` and
``SEQ_LOAD_HI``, and a type table write its data. The check code of a load is
in ``TMPL_STATUS.CODE`` from the edge that ends cycle *a*, and the acknowledge
carries ``err`` if the code is not 0. The command then waits in a one-entry
buffer and is applied in the first cycle after *a* in which the decoder is
idle, taking effect at the edge that ends that cycle. ``TMPL_STATUS.PENDING``
is set while the command waits.

The decoder is idle in a cycle in which no packet is open and no payload beat
(UDP or TCP) is at the input. A packet is open from the cycle its ``pay_first``
beat is at the input until its verdict has been applied. Every packet is
therefore decoded with one set of tables, a sequence load lands between
packets after the commit of the packet before it, and the header beats of
every frame give idle cycles.

A deferred command acknowledged while another one waits is refused: it is
acknowledged with ``err`` and changes nothing, and the staging registers keep
their contents. Software writes a deferred command after reading
``TMPL_STATUS.PENDING`` as 0, or writes it again after an ``err``. Reads of
``TMPL_VALID``, the type table and the sequence copies show the tables without
the waiting command. A template read back (operation 1) is copied at once
from the table as it stands.

A sequence load writes both copies of the channel named by ``SEQ_CMD``. Every
write that is not deferred takes effect at the edge that ends its acknowledge
cycle. A ``RESP_RESET`` write returns the response stream to a message
boundary and drops both copies of the stream state and any held response
capture.

Byte strobes are ignored and every write is a whole word. Writes to read-only
registers are acknowledged and ignored. Reads of write-only registers return
0. An access to an offset outside the table below is acknowledged with
``err``, as is a template command with operation 3. The read of a
``SEQ_*_LO`` register latches the matching high word, which the next read of
any ``SEQ_*_HI`` register returns.

Template commands are written to ``TMPL_CMD``: operation 0 loads template
``INDEX`` from staging, operation 1 copies it into the staging registers (an
invalid template reads back as it was last written, zero after reset), and
operation 2 clears its valid bit. ``TMPL_EXTENT`` shows the extent of the
staging contents. ``TMPL_EXTENT`` has no meaning while an enabled field ends
after message byte 65534 (a load rejects such a template).

Registers
^^^^^^^^^

.. csv-table:: Feed decoder registers
   :file: ../regs/decoder.csv
   :header-rows: 1

The register bus, the template words (``TMPL_*`` and the type table), the
staging registers and the one-entry command buffer are held with the template
table in ``lpt_tmpl_regs``, which the response decoder uses as well. The other
words are decoded in ``lpt_feed_regs``, and a sequence load waits in the same
buffer as the template commands.

Reset
^^^^^

Reset clears every template and type table entry (contents and valid bits),
both sequence copies of every channel, the faults, fault counts, masks,
counters, any held capture, the waiting deferred command and both copies of
the response stream state. Register accesses are answered from the cycle after the first clock
edge at which reset is released. Beats at the input during reset are ignored,
and a packet whose first payload beat came during reset is ignored up to its
end.
