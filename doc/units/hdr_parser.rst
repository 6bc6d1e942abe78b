Header parser
=============

``lpt_hdr_parser`` checks the Ethernet, VLAN, IPv4 and UDP headers of every
frame of one port as its beats pass, matches the frame against the multicast
group table, and marks the payload bytes of accepted frames. On port 2 it also
takes the TCP segments of order session 0, checks their TCP checksum and
passes the payload of the segments that the session admits. On port 3 it takes
only the TCP segments of order session 1 and has no group table. It never
holds or reorders a beat. Every beat on ``beat_i`` in cycle *m* leaves on
``pbeat_o`` in cycle *m* + 1 with the same ``valid``, ``sof``, ``eof``,
``data``, ``frame_id`` and ``stamp``. Only the payload fields depend on the
checks. There are four instances (parameter ``Port``, 0 to 3).

In trigger terms a beat of a block on the pins in cycle *t* leaves the parser
in cycle *t* + 4 (``OffPriceBeat``).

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
   * - ``beat_i``
     - in
     - ``beat_t``
     - frame beats from the MAC
   * - ``pbeat_o``
     - out
     - ``pbeat_t``
     - the same beats with payload bounds
   * - ``flag_o``
     - out
     - ``vflag_t``
     - session segment with a bad TCP checksum, to the MAC's verdict
   * - ``session_i``
     - in
     - ``sess_cfg_t``
     - session addresses, ports, enable, halt and speculative pointer, of
       session 0 on port 2 and of session 1 on port 3
   * - ``segment_o``
     - out
     - ``seg_hdr_t``
     - header of each session segment, to the session (and on port 3 to the
       response decoder)
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``req_t``, ``rsp_t``
     - register bus

Frame layout
------------

Byte *x* of a frame is in beat *x* / 8 (beat 0 has ``sof``), lane *x* mod 8.
Every beat counts as eight bytes, and lanes outside ``keep`` read as zero
(the MAC zeroes them). A beat with ``keep`` zero carries no bytes. It is never
examined and never carries payload.

Multi-byte fields are big-endian. The layout is found from these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Position
   * - destination address
     - bytes 0 to 5
   * - EtherType or tag protocol ID
     - bytes 12 and 13
   * - IPv4 header start E
     - 14 + 4 *v*, with *v* = 0, 1 or 2 VLAN tags
   * - version and IHL
     - byte E (version in bits 7:4)
   * - total length TL
     - bytes E + 2, E + 3
   * - flags and fragment offset
     - bytes E + 6, E + 7 (MF is bit 13 of the word, the offset bits 12:0)
   * - protocol
     - byte E + 9
   * - UDP header start U
     - E + 4 IHL
   * - UDP destination port
     - bytes U + 2, U + 3
   * - UDP length
     - bytes U + 4, U + 5
   * - first payload byte P
     - U + 8
   * - last payload byte
     - E + TL - 1

A tag is present when the protocol ID field is 0x8100 or 0x88A8. A first tag
puts its EtherType at bytes 16 and 17, and a second tag at bytes 20 and 21.
Either value is accepted for either tag. The field after two tags must be
0x0800 like any EtherType, so a third tag fails the EtherType check.

Checks
------

A frame is accepted when every check below passes. The checks are listed in
the order of their fields in the frame, and a frame is dropped by the first
one that fails. Once dropped, a frame is not checked further.

.. list-table::
   :header-rows: 1

   * - Order
     - Check
     - Passes when
     - Counter
   * - 1
     - EtherType
     - the field after zero, one or two tags is 0x0800
     - ``DROP_ETHERTYPE``
   * - 2
     - version, IHL
     - version is 4 and IHL is 5 or more
     - ``DROP_IP_HEADER``
   * - 3
     - total length
     - TL is at least 4 IHL + 8
     - ``DROP_LENGTH``
   * - 4
     - fragment
     - MF is 0 and the fragment offset is 0 (DF and the reserved bit are ignored)
     - ``DROP_FRAGMENT``
   * - 5
     - protocol
     - protocol is 17 (UDP) on ports 0 to 2, or 6 (TCP) on ports 2 and 3
     - ``DROP_PROTOCOL``
   * - 6
     - header checksum
     - the ones' complement sum of the 2 IHL header words, checksum field included, is 0xFFFF
     - ``DROP_CHECKSUM``
   * - 7
     - UDP length
     - UDP length equals TL - 4 IHL
     - ``DROP_UDP_LENGTH``
   * - 8
     - group
     - a valid entry of the group table holds the destination address and UDP destination port
     - ``DROP_GROUP``

Checks 1 to 5 are made in the beat that holds their field (the later byte of a
two-byte field). Checks 6 to 8 are made in the first payload beat *q* = P / 8,
in the order of the table. The frame is classified exactly once: accepted,
dropped by one cause, or short. A frame is *short* when it is still
unclassified after its ``eof`` beat has been examined, which happens when the
frame ends before beat *q*, or at beat *q* with ``keep`` zero, without an
earlier failure. ``FRAMES`` counts every ``sof`` beat, so once all
frames have ended ``FRAMES`` equals ``ACCEPTED`` plus the drop counters plus
``SHORT``.

The checksum and the total length check do not look at the end of the frame,
because the parser acts before the frame ends. An Ethernet pad after the IPv4
datagram is allowed. A frame that ends (``eof``) before its last payload byte
simply ends. Its payload has no ``pay_last``, and its verdict from the MAC is
bad, or the feed decoder finds it malformed.

On ports 0 and 1, protocol 6 counts in ``DROP_PROTOCOL`` like any other
protocol. TCP frames on ports 2 and 3 follow the next section, and port 3 has
a section of its own after it.

TCP on ports 2 and 3
--------------------

A TCP frame has the IPv4 layout above with these fields after the TCP header
start U = E + 4 IHL:

.. list-table::
   :header-rows: 1

   * - Field
     - Position
   * - source and destination IPv4 address
     - bytes E + 12 to E + 15 and E + 16 to E + 19
   * - source and destination TCP port
     - bytes U, U + 1 and U + 2, U + 3
   * - sequence number, acknowledgment number
     - bytes U + 4 to U + 7, U + 8 to U + 11
   * - data offset DO
     - byte U + 12, bits 7:4
   * - flags (CWR, ECE, URG, ACK, PSH, RST, SYN, FIN from bit 7 to bit 0)
     - byte U + 13
   * - first payload byte P
     - U + 4 DO
   * - last payload byte
     - E + TL - 1

Checks 1 to 5 are made as for UDP. Checks 6 to 8 are made in the decision
beat *q* = (U + 4 max(DO, 5)) / 8, which is the first payload beat of a
well-formed segment, and the frame is short if it ends before. Check 6 is the
IPv4 header checksum as for UDP, and the TCP checks below replace checks 7
and 8:

.. list-table::
   :header-rows: 1

   * - Order
     - Check
     - Passes when
     - Counter
   * - 7
     - TCP header
     - DO is 5 or more and 4 IHL + 4 DO is at most TL
     - ``DROP_TCP_HEADER``
   * - 8
     - session
     - the session is enabled, the source and destination addresses equal
       ``REMOTE_IP`` and ``LOCAL_IP`` and the source and destination ports
       equal ``REMOTE_PORT`` and ``LOCAL_PORT`` of the session
     - ``DROP_TCP``

A TCP frame that passes is a *session segment* and counts in ``ACCEPTED``.
Its header goes to the session on ``segment_o`` (below). The session's
registers are read as they are in the decision cycle, so a host write is seen
from the cycle after its ``ack`` cycle.

Admission
~~~~~~~~~

Let *S* be the speculative pointer on ``session_i`` in the decision cycle,
*L* the payload length TL - 4 IHL - 4 DO and *K* = *S* - *seq* modulo 2^32. A
session segment is *in order* when *seq* equals *S*, and *trimmed* when *K*
is at least 1 and below *L* + *F*, with *F* 1 when FIN is set and 0 otherwise. It
is *admitted* when, in its decision cycle, the session is not halted, RST and
SYN are clear and the segment is in order or trimmed. An admitted segment
carries payload when it has payload bytes at or above *S* (*L* above 0 in
order, *L* above *K* trimmed). Any other session segment has no payload beat.
The beats of a segment with payload are marked as for UDP with
P = U + 4 DO, ``kind`` PayTcp and ``channel`` 0, over the whole payload, also
for a trimmed segment. A segment with TL = 4 IHL + 4 DO has no payload beat.

Segment header
~~~~~~~~~~~~~~

``segment_o`` is a register output, valid for one cycle in the cycle after
the decision cycle (with the decision beat on ``pbeat_o``). It carries the
frame ID and stamp, the sequence and acknowledgment numbers, the flags byte,
the payload length TL - 4 IHL - 4 DO, and these values of the decision
cycle: ``in_order``, ``trimmed``, ``skip`` (*K* for a trimmed segment, 0
otherwise) and ``halted``.

TCP checksum
~~~~~~~~~~~~

The parser forms the ones' complement sum of the 16-bit words of frame bytes
U to E + TL - 1 (lanes outside ``keep`` read as zero, and an odd last byte is
padded with a zero byte), the four address words, the protocol 6 and the TCP
length TL - 4 IHL. The segment passes when the folded sum is 0xFFFF. The check
cycle *c* is the later of the decision cycle and the cycle in which the beat
holding E + TL - 1 is on ``beat_i``. If the ``eof`` beat is on ``beat_i``
before that beat has been examined (the frame is cut short), *c* is the cycle
of the ``eof`` beat and the segment fails. A failed session segment raises
``flag_o`` with its frame ID for one cycle in cycle *c* + 3, which is within
the MAC's flag window, so its verdict is bad. Every session segment is
checked, admitted or not, and no other frame raises ``flag_o``. On ports 0
and 1 ``flag_o`` is always low.

Port 3
------

Port 3 carries only the segments of order session 1, so its parser is built
with the TCP path alone. It admits a frame only when it is an IPv4 TCP segment
of session 1's four-tuple, and every other frame is dropped in its decision
beat or earlier, before any payload flag is set. The checks of the table above
run in the same order, with these differences:

- Check 5 passes only protocol 6, so UDP and every other protocol count in
  ``DROP_PROTOCOL``.
- Checks 6 to 8 are those of a TCP frame (IPv4 header checksum, TCP header,
  session), made in the decision beat *q* as on port 2. A TCP frame whose
  addresses and ports are not session 1's, and every TCP frame while session
  1 is disabled, counts in ``DROP_TCP``.
- There is no group table and no UDP check, so ``DROP_UDP_LENGTH`` and
  ``DROP_GROUP`` stay 0, and the group entry offsets 0x1000 to 0x13FC are
  unmapped and answer ``err`` (SLVERR at the host).

Admission, the segment header, the TCP checksum and ``flag_o`` follow the
rules for port 2, with ``session_i`` carrying session 1's settings. The
payload beats of an admitted segment carry ``kind`` PayTcp, ``channel`` 0 and
``line`` LineA, and they go to the response decoder of port 3. Port 3's
counters obey the rules of every instance, so ``FRAMES`` equals ``ACCEPTED``
plus the drop counters plus ``SHORT``. A frame without an IPv4 EtherType, a
UDP frame and a foreign TCP segment therefore each leave exactly one count,
in ``DROP_ETHERTYPE``, ``DROP_PROTOCOL`` and ``DROP_TCP``.

Group table
-----------

Ports 0 to 2 have a group table of 64 entries of {valid, destination address
(48 bits), UDP destination port (16 bits), channel (4 bits), line (1 bit)},
written by the host as plain registers. The destination address register holds frame byte 0
in bits 47:40. The match is made in the beat that holds the UDP destination
port, against the table as it is in that cycle. Every valid entry whose
address and port both equal the frame's is a hit, and the lowest-numbered hit
gives the channel and the line. A miss drops the frame. The line bit takes no
part in the match. It names the feed line of the entry (0 for ``LineA``, 1
for ``LineB``), and the two entries of a channel's lines differ in address or
port.

A host write changes an entry at the edge that ends its ``ack`` cycle, so a
port beat in the ``ack`` cycle sees the old value and a port beat in any later
cycle sees the new one. An entry spans three registers, so the host clears
``valid`` before it changes an entry in use and sets it last, to avoid a
match on a half-written entry.

Payload marking
---------------

For an accepted frame, a beat with ``keep`` not zero carries payload
(``pay`` set) when its bytes 8b to 8b + 7 include any byte from P to
E + TL - 1. Of the session segments, only those that carry payload under
Admission have such beats.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pay``
     - the beat carries payload as above
   * - ``pay_first``, ``pay_start``
     - set in the beat holding P, with ``pay_start`` = P mod 8, and zero elsewhere
   * - ``pay_last``, ``pay_end``
     - set in the beat holding E + TL - 1, with ``pay_end`` = (E + TL - 1) mod 8, and zero elsewhere
   * - ``kind``, ``channel``
     - ``PayUdp`` and the entry's channel (``PayTcp`` and 0 for a session
       segment) where ``pay`` is set, ``PayNone`` and 0 elsewhere
   * - ``line``
     - the entry's line where ``pay`` is set on a UDP frame, ``LineA``
       elsewhere (session segments included)

An accepted frame with TL = 4 IHL + 8 has no payload and no ``pay`` beat.
Lanes of the ``eof`` beat beyond ``keep`` can be marked as payload when TL
runs past the end of the frame. The FCS and any Ethernet pad are never payload
of a well-formed frame, because the payload ends where the total length ends.

Because E is 14, 18 or 22 and the IPv4 and UDP headers are whole 4-byte
words, P mod 8 is always 2 or 6. The UDP destination port sits in lanes 0 and 1
or 4 and 5 and never straddles two beats.

Timing of the decision
----------------------

Everything needed for the decision is known in the first payload beat *q*,
and the only work left for that beat is combinational, so one register stage
is enough. The table below gives every layout by *h* = *v* + IHL. The last
header byte is U - 1 = P - 9, at least 9 bytes before P, so it is always in
beat *q* - 1 and the checksum sum is complete in a register at the start of
beat *q*, where only its fold and compare remain. When P mod 8 is 6 the UDP
destination port and UDP length are in beat *q* itself, so the group match
and the length compare are combinational in that beat. When P mod 8 is 2 they
are in beat *q* - 1 and are registered. Checks 1 to 5 end by beat 3, and *q*
is at least 5.

.. list-table::
   :header-rows: 1

   * - *h*
     - P
     - beat *q*
     - ``pay_start``
     - last header byte beat
     - port beat
   * - 5
     - 42
     - 5
     - 2
     - 4
     - 4
   * - 6
     - 46
     - 5
     - 6
     - 4
     - 5
   * - 7
     - 50
     - 6
     - 2
     - 5
     - 5
   * - 8
     - 54
     - 6
     - 6
     - 5
     - 6
   * - 9
     - 58
     - 7
     - 2
     - 6
     - 6
   * - 10
     - 62
     - 7
     - 6
     - 6
     - 7
   * - 11
     - 66
     - 8
     - 2
     - 7
     - 7
   * - 12
     - 70
     - 8
     - 6
     - 7
     - 8
   * - 13
     - 74
     - 9
     - 2
     - 8
     - 8
   * - 14
     - 78
     - 9
     - 6
     - 8
     - 9
   * - 15
     - 82
     - 10
     - 2
     - 9
     - 9
   * - 16
     - 86
     - 10
     - 6
     - 9
     - 10
   * - 17
     - 90
     - 11
     - 2
     - 10
     - 10

The checksum is accumulated four words per beat. Header words start at even
frame positions (E is even), so each beat holds four candidate words in lanes
0-1, 2-3, 4-5 and 6-7. In beats 1 and 2 the layout is decided by the tag
fields in the same beat, and from beat 3 on by registers.

Submodules
----------

``lpt_hdr_parser`` keeps the frame state, makes the decision and drives the
output register. The other modules below are instantiated in it. The header
walk hands the frame layout (``hdr_layout_t``) and the result of the header
checks of the current beat (``hdr_check_t``) to the parser, and both structs
are defined in ``lpt_hdr_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lpt_hdr_parser``
     - beat count, frame state, port beat registers, checks 6 to 8, payload
       marking and output register
   * - ``lpt_hdr_walk``
     - checks 1 to 5, layout registers and the IPv4 header checksum
   * - ``lpt_hdr_groups``
     - group table and its match, not built on port 3
   * - ``lpt_hdr_tcp``
     - TCP fields, TCP checksum, session match and admission
   * - ``lpt_hdr_regs``
     - register decode and counters
   * - ``lpt_hdr_pkg``
     - counter classes and the two structs

The parser was a single module up to commit 6e4cd3c. ``make eq-rtl
EQ_REV=6e4cd3c`` proved the split parser equal to that module for ``Port`` 0
and 2 at the default build, through a netlist of the split parser that the
equivalence checker found equal to both versions of the RTL. After port 3 was
added, ``make eq-rtl EQ_REV=2e07a1a`` proved the parser equal to that of
release 1.1 for ``Port`` 0 and 2 in the same way.

Registers
---------

.. csv-table::
   :file: ../regs/parser.csv
   :header-rows: 1

Counters are 32 bits, saturate at 0xFFFF_FFFF and are cleared by
``COUNTER_CLEAR``. A frame's counter increments at the edge that ends the
cycle in which the beat that classifies it is on ``beat_i`` (``FRAMES`` at its
``sof`` beat), and a clear at the same edge wins. On ports 0 to 2 group
entry *i* has its three registers at 0x1000 + 16 *i*, 0x1004 + 16 *i* and
0x1008 + 16 *i*, and offset 0x100C + 16 *i* is unmapped. Register access
follows the rules of the receive PCS (acknowledge in the cycle after the
request, writes at the end of the ``ack`` cycle, byte strobes on RW fields,
writes to read-only registers ignored, ``err`` for unmapped offsets).

Reset
-----

Reset clears the counters and every group entry (all invalid, all fields
zero, ports 0 to 2), ends any frame in progress and drops a TCP check in progress. ``pbeat_o.valid`` is low from reset
until the next beat. A beat that arrives without a frame in progress and
without ``sof`` is passed with no payload flags.
