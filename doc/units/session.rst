Order session
~~~~~~~~~~~~~

``lpt_tcp_session`` keeps the receive state of one order session. It holds
the expected sequence number of the venue's byte stream in two copies, a
speculative pointer that decides which segments the header parser admits and
a committed pointer (the receive pointer) that advances only with a good
verdict. The committed pointer is the acknowledgment number of later
orders. The unit classifies every session segment, reports it, and halts
trading when the venue resets or closes the session, a segment shows a gap or
its decoder loses an order response, and it reports each failure of the
session to the failover unit. A segment that starts below the pointer and ends
above it is trimmed: its new bytes are admitted from the pointer, as a venue's
retransmission cut at other boundaries needs.

There are two instances, set by the parameter ``Session``. Session 0 takes the
segments of port 2 and the responses lost by the port 2 feed decoder, and its
events carry source ``EvSrcSession``. Session 1 takes the segments of port 3
and the responses lost by the response decoder, watches port 3's link, and
its events carry source ``EvSrcSession1``. In the rest of this section *its
port* is port 2 for session 0 and port 3 for session 1, and *its decoder* is
the port 2 feed decoder or the response decoder. Session 0 with ``TIMEOUT`` at
0 behaves exactly as the single session of release 1.1.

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
   * - ``segment_i``
     - in
     - ``seg_hdr_t``
     - header of each session segment from the header parser of its port
   * - ``vbus_i``
     - in
     - ``vbus_t``
     - verdict broadcast of its port
   * - ``lost_i``, ``lost_cause_i``
     - in
     - ``vflag_t``, 4 bits
     - responses lost by its decoder, with the segment's frame ID and the
       cause
   * - ``link_up_i``
     - in
     - 1
     - session 1: block lock without hi-BER on port 3 (``status_o`` of port
       3's PCS). Session 0 ignores it.
   * - ``session_o``
     - out
     - ``sess_cfg_t``
     - enable, addresses, ports, halt and speculative pointer, to the parser
   * - ``rcv_ptr_o``
     - out
     - 32
     - committed receive pointer
   * - ``halt_o``
     - out
     - 1
     - trading halted by the session
   * - ``fail_o``
     - out
     - ``sess_fail_t``
     - failure of the session and its cause, from a register, to the
       failover unit
   * - ``drop_o``
     - out
     - ``vflag_t``
     - admitted segment dropped by a ``RCV_PTR`` write, to its decoder
   * - ``seg_rpt_o``
     - out
     - ``seg_rpt_t``
     - segment records
   * - ``event_o``
     - out
     - ``event_t``
     - session events
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``req_t``, ``rsp_t``
     - register bus

Sequence numbers are 32 bits and wrap. A difference *x* - *y* is taken modulo
2^32 and read as a signed 32-bit number.

Classification
^^^^^^^^^^^^^^

The header parser decides on a session segment in its decision cycle *d* and
puts the header on ``segment_i`` in cycle *d* + 1 (see the header parser). The
session gives it exactly one kind, the first that applies, with *S* the
speculative pointer in cycle *d*, *L* the payload length and *F* 1 when FIN
is set and 0 otherwise. The segment's end *E* is *seq* + *L* + *F*, the
sequence number that follows it.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Condition
     - Effect
   * - ``SegDropped``
     - 6
     - the session was halted in cycle *d*
     - none
   * - ``SegReset``
     - 4
     - RST or SYN is set
     - halt at a good verdict
   * - ``SegFin``
     - 5
     - *seq* equals *S* and FIN is set
     - admitted, then halt at a good verdict
   * - ``SegInOrder``
     - 0
     - *seq* equals *S*
     - admitted
   * - ``SegOutOfOrder``
     - 1
     - *seq* - *S* is positive
     - halt at a good verdict
   * - ``SegDuplicate``
     - 2
     - *E* - *S* is zero or negative
     - none
   * - ``SegTrimmed``
     - 3
     - otherwise (*seq* is below *S* and *E* above it)
     - admitted from *S*, and with FIN set, halt at a good verdict

Code 7 is ``SegCommitted``, used by verdict records only.

An admitted segment (``SegInOrder``, ``SegFin`` or ``SegTrimmed``) sets the
speculative pointer to *E* at the edge that ends cycle *d* + 1. A segment of
any other kind changes no pointer and passes no payload. A segment with no
payload (a pure acknowledgment) is classified in the same way and, in order,
leaves the pointer where it is.

The payload of an admitted segment is passed to the feed decoder
(``PayTcp``). Of a trimmed segment, whose first *K* = *S* - *seq* payload bytes
are below the pointer, the parser passes the whole payload with
``segment_i.trimmed`` set and ``skip`` equal to *K*, and the feed decoder
drops those *K* bytes, so the response stream takes exactly the bytes from
*S* to *seq* + *L* - 1. A trimmed segment whose new part is only its FIN
(*seq* + *L* equal to *S*) passes no payload. Apart from the dropped bytes, a
trimmed segment is treated like an in-order one in every cycle: the parser's
payload beats, the response decode, the verdict and the pointer updates.

A SYN on the session is taken as a reset, because the venue has restarted its
side. A RST counts whatever its sequence number. A FIN counts only in order or
at the end of a trimmed segment, and a FIN segment of another kind is
classified by its sequence like any other. Urgent data and the other flags
are ignored.

Verdict
^^^^^^^

The session follows each session segment from its header to its verdict,
the first ``done`` or ``start`` on ``vbus_i`` that names its frame ID, in
cycle *v*. A ``start`` means that the ID has been reused before the frame's
own ``done`` reached the session, so it is a bad verdict, as for every unit
that follows a frame ID (see the receive MAC). At the edge that ends cycle
*v*:

.. list-table::
   :header-rows: 1

   * - Segment
     - Good verdict
     - Bad verdict
   * - ``SegInOrder``, ``SegTrimmed`` without FIN
     - the committed pointer takes the speculative pointer
     - the speculative pointer takes the committed pointer
   * - ``SegFin``, ``SegTrimmed`` with FIN
     - as ``SegInOrder``, and halt is set
     - as ``SegInOrder``
   * - ``SegReset``, ``SegOutOfOrder``
     - halt is set
     - nothing
   * - other kinds
     - nothing
     - nothing

A bad verdict covers a bad FCS, a bad TCP checksum (the parser's flag) and a
malformed payload (the decoder's flag), so a corrupted RST, FIN or sequence
number never halts the session.

A segment's decision cycle is at least nine cycles after the Terminate word of
the previous frame of the port reaches the MAC, and that frame's verdict is on
``vbus_i`` six cycles after it. Every earlier segment's verdict has therefore
been applied before the next segment is classified, the speculative pointer
is never more than one segment ahead of the committed one, and no segment is
admitted behind a segment whose verdict is outstanding. The unit holds one
segment at a time and asserts this.

Lost responses
^^^^^^^^^^^^^^

Its decoder pulses ``lost_i.valid`` for one cycle *p* when it drops
order responses for good, either because the response stream of a segment is
malformed (cause 5 or 6) or because the stream has stopped (cause 7). A lost
fill or done leaves the position and open quantity wrong, so the session
treats the pulse like a gap and halts trading.

If in cycle *p* the session follows an admitted segment (``SegInOrder``,
``SegFin`` or ``SegTrimmed``) whose frame ID is ``lost_i.frame_id``, and no ``RCV_PTR`` write is taken in
*p*, the segment is marked lost. A later pulse for a segment already marked
changes nothing, and its halt event carries the cause of the first pulse. The halt is then set at the edge that ends
its verdict cycle *v*, whether the verdict is good or bad, and the pointers
follow the verdict as in the table above. The verdict can be in cycle *p*
itself. Any other pulse sets the halt at the edge that ends cycle *p*.

A malformed stream is found no later than two cycles before its segment's
verdict, and the decoder's flag makes that verdict bad. Its segment is
therefore always marked, and at the edge that ends *v* the speculative
pointer returns to the committed pointer (the segment's first byte, or *S*
for a trimmed segment) and the halt is set together.
The session cannot tell this case from a corrupted segment whose bad bytes
happen to look malformed, because both end in a bad verdict, so such a
segment halts trading as well.

Halt
^^^^

``halt_o`` is the ``halted`` bit of ``STATUS``. It is set at the edges given
above for a verdict and for a lost response, and at the edges given below for
a receive timeout and for the loss of port 3's link, and stays set until the
host writes 1 to ``CONTROL.halt_clear``. If a set and a clear fall on the same
edge, the halt stays set. While the session is halted every session segment is classified
``SegDropped``, so nothing is admitted and the pointers keep their values.
With failover disabled the risk gate stops trading while ``halt_o`` of either
session is high.

Receive timeout
^^^^^^^^^^^^^^^

The timer halts a session whose venue has gone silent. Let *T* be the value
of ``TIMEOUT``. The timer restarts in cycle *r* when any of these holds in
*r*:

- the verdict of a followed segment is good, whatever the segment's kind
  (a heartbeat, a pure acknowledgment and a duplicate all count);
- a write to ``TIMEOUT`` is acknowledged;
- a write to ``CONTROL`` with ``enable`` 1 is acknowledged;
- ``CONTROL.enable`` is clear;
- the halt is set (``halt_o`` high, ``STATUS.halted`` reads 1).

A segment dropped by a ``RCV_PTR`` write has no verdict and does not restart
the timer. With *T* above 0, the timer expires in cycle *e* = *r* + *T*, *r*
being the last restart, if no restart falls in cycles *r* + 1 to *e*. A restart
in *e* wins over the expiry. The value of *T* is the one in force after the
edge that ends *r*, so a write of ``TIMEOUT`` counts its new value from its
own acknowledge cycle. With *T* equal to 0 it never expires. An expiry sets
the halt at the edge that ends *e*, so ``halt_o`` reads set from cycle *r* +
*T* + 1.

The timer is held restarted while the session is halted, whatever the cause
of the halt, and never expires while halted. A halt clear takes effect at the
edge that ends its acknowledge cycle *c*, which is the last cycle in which
``STATUS.halted`` is set. Without a later restart the timer then expires in
cycle *c* + *T*.

Link of port 3
^^^^^^^^^^^^^^

Session 1 watches ``link_up_i``, which is high while port 3's PCS reports
block lock without hi-BER. The link is lost in cycle *n* when
``CONTROL.enable`` is set in *n*, ``link_up_i`` is low in *n*, and in cycle
*n* - 1 ``link_up_i`` was high, ``CONTROL.enable`` was clear or the unit was
in reset. An outage is one loss however long it lasts, and enabling the
session while the link is down is a loss in the first enabled cycle. A loss
sets the halt at the edge that ends *n*, so ``halt_o`` reads set from *n* +
1, the cycle after the one in which ``status_o`` of the PCS first shows no
block lock or hi-BER. Session 0 never takes this cause, because the loss of
port 2's link is handled by the feed decoder of port 2 and is not a session
failure.

Failures
^^^^^^^^

Every cause of a halt is a failure of the session. The down cycle *d* of a
failure is the first cycle in which ``halt_o`` reads set, and ``fail_o``
carries ``valid`` and the cause in cycle *d* only. A failure is reported only
when the halt was clear before the edge that sets it and ``CONTROL.enable``
was set in the cycle that ends with that edge. An edge that sets a halt that is
already set therefore reports nothing, and a session that is disabled never
fails.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Set by
     - *d*
   * - ``FailReset``
     - 1
     - the good verdict of a ``SegReset`` segment
     - *v* + 1
   * - ``FailClose``
     - 2
     - the good verdict of a ``SegFin`` segment, or of a ``SegTrimmed``
       segment with FIN
     - *v* + 1
   * - ``FailGap``
     - 3
     - the good verdict of a ``SegOutOfOrder`` segment
     - *v* + 1
   * - ``FailLost``
     - 4
     - the verdict of a segment marked lost, or a lost response without a
       marked segment
     - *v* + 1, or *p* + 1
   * - ``FailTimeout``
     - 5
     - an expiry of the receive timer
     - *r* + *T* + 1
   * - ``FailLink``
     - 6
     - a loss of port 3's link, session 1 only
     - *n* + 1

When causes set the halt at the same edge, ``fail_o`` carries the one with the
lowest code. ``fail_o.cause`` is ``FailNone`` while ``valid`` is low. With
failover disabled the halt is all that a failure does, and the host clears it
as before. The halt and ``fail_o`` do not depend on the failover unit, so with
failover enabled the session still halts and freezes its pointers, and the
host opens it again with ``RCV_PTR`` and ``CONTROL.halt_clear`` before it makes
the session standby.

Records and events
^^^^^^^^^^^^^^^^^^

``seg_rpt_o`` carries one record per session segment and one more per
admitted segment. Each record has the segment's frame ID, start-of-frame
stamp, sequence and acknowledgment numbers, flags byte and payload length as
received, also for a trimmed segment.

.. list-table::
   :header-rows: 1

   * - Record
     - Kind
     - Cycle
   * - classification
     - the kind above
     - *d* + 2
   * - verdict of an admitted segment (``SegInOrder``, ``SegFin``,
       ``SegTrimmed``)
     - ``SegCommitted`` for a good verdict, ``SegDropped`` for a bad one
     - *v* + 1

``event_o`` carries these events, of source ``EvSrcSession`` for session 0 and
``EvSrcSession1`` for session 1. Their data holds
the kind in bits 42:40, the cause in bits 39:36, the frame ID in bits 35:32
and the sequence number in bits 31:0.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - Cycle
   * - 0x50
     - ``EvSegment``
     - a segment classified ``SegOutOfOrder`` or ``SegDuplicate``
     - *d* + 2
   * - 0x51
     - ``EvSessionHalt``
     - halt set by a verdict, with the kind of the segment that set it
     - *v* + 1
   * - 0x51
     - ``EvSessionHalt``
     - halt set by a lost response without a marked segment, with kind
       ``SegDropped``, the frame ID of ``lost_i`` and the committed pointer
       of cycle *p* in place of the sequence number
     - *p* + 1
   * - 0x51
     - ``EvSessionHalt``
     - halt set by the receive timer, with kind ``SegDropped``, frame ID 0 and
       the committed pointer of cycle *e* in place of the sequence number
     - *e* + 1
   * - 0x51
     - ``EvSessionHalt``
     - halt set by a loss of port 3's link, with kind ``SegDropped``, frame
       ID 0 and the committed pointer of cycle *n* in place of the sequence
       number
     - *n* + 1

The cause is ``lost_cause_i`` for a halt by a lost response, 8 for a halt by
the receive timer, 9 for a halt by the link and 0 otherwise.
An edge that sets the halt logs an event also when the halt is set already.

A record or event never meets another of the unit in one cycle, because *v*
is at least *d* + 5 and the next segment's *d* is at least *v* + 3. A lost
response of a marked segment is logged at its verdict, so it meets no other
event either. Should a halt without a marked segment fall in the cycle of an
``EvSegment`` event or of another halt event, the ``EvSegment`` event or the
event of the verdict is sent and the other is not. Of the halts without a
segment, a lost response takes precedence over the receive timer and the timer
over the link, and only the first event of that order is sent in a cycle.

Host access
^^^^^^^^^^^

The host sets the session's addresses and ports and its pointer, and then
sets ``CONTROL.enable``. While the session is disabled, the parser of its port
drops every TCP frame in ``DROP_TCP``. To open a session, the host enables it
before the venue's SYN-ACK arrives. That segment is classified ``SegReset``
and halts the session, and its record gives the venue's initial sequence
number *I*. The host then writes *I* + 1 to ``RCV_PTR`` and clears the halt.

After a halt for a malformed stream (cause 5 or 6) the committed pointer is
at the first new byte of the segment whose responses were lost. After a stop
(cause 7) it can be past the lost responses, because the segment's verdict
can be good. The lost responses are never applied, so the host reconciles the
positions and open orders with the venue before it clears the halt. A clear alone lets the venue's retransmission in
again, which halts once more if the venue sends the same malformed bytes. To
move past them, the host writes the first byte of the next whole message to
``RCV_PTR``, writes ``RESP_RESET`` of its decoder and then clears the
halt. A stopped stream always needs ``RESP_RESET``. A clear does not remove
the mark of a segment whose verdict is still to come, so the halt is set again
at that verdict.

A write to ``RCV_PTR`` is taken only while the session is halted or disabled
in its ``ack`` cycle, and is ignored otherwise. No segment is then admitted,
so the speculative copy never runs ahead of a pointer that the host has
just set. A taken write sets both copies, with byte strobes applied to the
committed value, at the edge that ends the ``ack`` cycle. It also drops the
segment the session is following, or whose header is on ``segment_i`` in the
``ack`` cycle. The verdict of a dropped segment changes nothing and produces
no record or event. When the dropped segment is admitted (``SegInOrder``,
``SegFin`` or ``SegTrimmed``), ``drop_o`` carries its frame ID with
``valid`` for one cycle, the cycle after the ``ack`` cycle, and the response
stream takes nothing more of it and commits nothing of it (see the feed
decoder). ``drop_o`` is low in every other cycle. ``RCV_PTR`` reads the committed pointer and
``SPEC_PTR`` the speculative pointer of the request cycle.

Registers
^^^^^^^^^

.. csv-table::
   :file: ../regs/session.csv
   :header-rows: 1

Each counter counts the records of one kind in the cycle they are on
``seg_rpt_o``, so ``SEG_TRIMMED`` counts the trimmed segments and
``SEG_IN_ORDER`` only the segments that start at the pointer. Counters are 32 bits, saturate at 0xFFFF_FFFF and are cleared
by ``COUNTER_CLEAR``. A counter increments at the edge that ends its record
cycle, and a clear at the same edge wins. Register access follows the rules of
the receive PCS (acknowledge in the cycle after the request, writes at the end
of the ``ack`` cycle, byte strobes on RW fields, writes to read-only registers
ignored, ``err`` for unmapped offsets).

Reset
^^^^^

Reset clears every register, both pointers and the halt, disables the session,
stops the receive timer and drops the segment being followed with its lost
mark. ``fail_o.valid`` is low from reset until the first failure. ``seg_rpt_o.valid`` and
``event_o.valid`` are low from reset until the first session segment.
