Reference model
---------------

The reference model is a transaction-level C model of the whole engine, written
from this specification alone. The top-level testbench gives it every block
presented on ``rx_block_i`` and every AXI4-Lite write, each with its cycle, and
the model predicts every frame on ``tx_block_o[2]`` and ``tx_block_o[3]`` with its start cycle,
its pad and its FCS, and every record on the report stream. Its sources are in
``dv/model``. They are C99, compile without warnings at ``-O2`` as C and as
C++, and are linked into the simulator through DPI-C.

Register offsets and fields are not typed into the model. It includes
``lpt_regs.h``, which ``sw/gen_regs.py`` generates from the register tables, so
a register that moves in a table moves in the model. ``dv/model/model.mk``
builds the header (target ``model-regs``) and gives a simulator build its file
list in ``MODEL_SIM_FILES``: the model sources and ``-isystem`` of the header's
folder.

Cycles are the testbench's own cycle count, the same for every call. A call
that carries cycle *n* means that every input of the cycles below *n* has been
given. Calls must therefore come in cycle order, while the calls of one cycle
(three ports and a host write) may come in any order.

Structure
~~~~~~~~~

The model keeps one front end per port, one back end for the shared units and
a cycle-by-cycle model of the event log's queues and stream.

The front end steps every port one cycle at a time, bubbles included. It runs
the descrambler, block lock with its slips and the hi-BER monitor of the
receive PCS, decodes each block into its XGMII lanes, and frames, checks and
stamps every frame as the receive MAC does, with its early closes. It then
classifies each frame as the header parser does and decodes the packet as the
feed decoder does: the sequence cases, skipped messages, malformed findings
with their cycles, template extraction, and the record cycle of every cash and
futures message, including the delay of a bubble after the price block. The
verdict of each frame is kept with its broadcast cycle, ``VerdictDelay``
cycles after the MAC's own verdict, and a decoder flag (a malformed packet,
raised in the cycle after the finding) makes it bad when it falls in the flag
window of the receive MAC section. Every holder (a decoder capture, an order
entry) asks for the verdict as seen from its capture cycle, which gives the
same answer as the scoreboard and the broadcast together, including the bad
verdict of a reused frame ID. A frame takes the ID counter at its Start and
advances it with the word that takes its length past 40 bytes, so the frame
that reuses an ID is found by its ID among the held frames and can follow an
unclaimed frame at once. Other flags are given through
``front_verdict_flag``, before the frame's own verdict is processed. A
packet capture whose verdict is still unknown when the next packet is
captured in cycle *u* takes a bad verdict in *u*, unless its own verdict is on
the broadcast by then, with the event priority of a held capture, and its
restore of the channel's speculative copy wins over the next packet's write
to the same channel.

The back end is an event queue ordered by cycle. Each state change is placed in
the first cycle in which it is visible, which is the cycle after the edge that
makes it. Within one cycle the events run in this order: register writes,
bucket commands, channel faults, lookups, contract matches and fault clears,
estimator lane operations, book writes, decisions, risk checks and the
transmitter. A decision of cycle *d* therefore sees every state change of
cycles up to *d* and no later one, which is the ordering rule. Every offset is taken from the unit
sections and the microarchitecture, never from the RTL.

.. list-table:: Stage offsets used by the model
   :header-rows: 1

   * - Point
     - Cycle
   * - price beat at the decoder input
     - *t* + 4
   * - trigger record *r*
     - *t* + 7, or two cycles after a delayed trigger beat
   * - lookup, contract match
     - *r*
   * - lane entry of a feed update
     - *r* + 3
   * - index and book seen by the decision
     - *r* + 11 = *t* + 18
   * - risk operands
     - *d* + 7 and *d* + 8
   * - order on ``order_i``
     - *d* + 9
   * - start block
     - *d* + 11 = *t* + 29 with the port idle

Host operations that wait are placed where their sections put them: a decoder
table write in the first idle decoder cycle, a bucket command after a cycle
without a looked-up record, an estimator operation in the first cycle without
a feed update of its lane (and, for a weight write, with the write buffer
drained), and a swap after the earlier host operations have left stage 6.

Order session and responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end of port 2 classifies TCP frames as the header parser does and
hands each session segment to the session model (``dv/model/model_session.c``)
in its decision cycle *d*, the cycle before the decision beat leaves the
parser. The session model keeps the speculative and committed pointers, the
halt and the followed segment. A segment's verdict is the frame verdict that a
holder capturing in cycle *d* + 1 learns. The segment record of the
classification is placed at *d* + 2 and the record and halt event of the
verdict at *v* + 1 as soon as the verdict is known and the model has every
input of cycle *v* - 3, which holds every ``RCV_PTR`` write that can still drop
the segment, while the pointer and
halt changes are applied in cycle order together with the session's register
writes. The decision unit takes the session halt through the risk gate's
``halt_o``, one cycle after the session sets it, so the decision of cycle *d*
is blocked by the session halt of cycle *d* - 1. A halt clear and a halt set at one edge leave the halt set. The
committed pointer and the halt are kept as a history by cycle, because the
front end runs a few cycles ahead of the back end, which reads the pointer in
the transmitter's cycle *d* and the halt in the risk check. The TCP checksum is
summed when the beat with the last segment byte arrives, and a failure joins
the verdict through the flag of cycle *c* + 3.

A segment that starts below the speculative pointer *S* and whose end
*seq* + *L* + *F* lies above it is classified ``SegTrimmed``. The model opens
its payload at byte *K* = *S* - *seq*, so the stream takes the bytes from *S*
on in the beats and lanes in which they arrive, while the segment keeps the
payload beats, ending beat, capture and verdict of its whole payload. A
trimmed segment whose only new number is its FIN opens no payload. Its
pointer, verdict and records follow those of an in-order segment, and a FIN
halts at its good verdict. A verdict that becomes known while a
``RCV_PTR`` write of a cycle no later than the verdict is still queued is
placed only after that write, which may drop the segment. A segment decided
in the verdict cycle of the segment before is classified against the
pointers of that cycle, and the verdict's edge is applied before the new
segment's admission. A taken ``RCV_PTR`` write in cycle *a* that drops an
admitted segment is passed to the response stream for cycle *a* + 1: if
that segment is open, none of its beats from *a* + 1 on is decoded and its
capture applies a bad verdict in its own cycle and is not held, and if it is
the held capture, that capture takes a bad verdict in *a* + 1.

The response stream of an admitted segment is decoded beat by beat as the
beats arrive, as one stream of messages across segments. Each message keeps
the template that its type byte selected, and a TCP payload beat keeps a
deferred decoder command waiting, as a UDP payload beat does. Each response goes
to the queue in cycle *n* + 3 of the beat with its last byte. The held
capture's verdict is checked at each beat of the next segment. A good one
commits the capture's copy. A bad one applied in cycle *v* restores the
committed copy at the edge that ends *v*. Beats of cycles *v* - 2 and *v* - 1
then give no response but still give their findings, which come by cycle *v*,
and the beat of *v* gives nothing. A segment whose payload beats started by
*v* + 1 and which has a beat after *v* stops the stream in *v*, or in *v* + 1
when its payload beats start there, as a capture with a held verdict does,
and its capture holds the committed copy. A segment whose payload beats start
later is decoded from the committed copy. A capture whose verdict is still
unknown when the next segment is captured in cycle *c* stops the stream. The model then reports the lost responses to the
session in cycle *c* + 1 with cause 7 and the frame ID of the segment
captured in *c*, decodes nothing more until ``RESP_RESET`` and shows
``STOPPED`` from *c* + 1.

The front end decodes a beat a few cycles before the inputs that can still
drop its response have reached the model, and ends a segment before its
capture. The model therefore puts a response of the beat at *n* in the queue
only once it has stepped port 2 to cycle *n* + 1, and settles the capture of
cycle *c* once it has stepped port 2 to *c* - 1. By then it has every verdict
on the broadcast up to *c* (a ``start`` of a reused ID included) and every
host write that acts on the capture, so a held capture's verdict that comes
between the ending beat and the capture is applied in its own cycle, and a
``drop_i`` from the session up to *c* makes the capture bad.

A ``RESP_RESET`` acknowledged in cycle *a* drops the responses of the beats at
*a* - 2 to *a*, while the findings of the beats at *a* - 2 and *a* - 1 stand,
and the beat at *a* is not decoded. It drops the captures of ending beats from
*a* - 4 to *a*, and the stream, the committed copy, the held capture and a
stop are cleared at the edge that ends *a*, so the next byte taken is byte 0
of a message, also inside a segment. The beat at *a* comes from a block of
cycle *a* - 2, the handshake cycle of the write, which the testbench may give
before the write. A finding of the beat at *n* is therefore reported only once
the model has every input of cycle *n* - 2, and a flag of the response stream
may join its frame's verdict after the model has closed the frame.

A verdict can only be missing, or come late, when the testbench takes a ``done`` off the broadcast (``lpt_model_drop_done``) and
perhaps puts it back in a later cycle (``lpt_model_late_done``), because every
frame that carries a segment gets one in time. An ``EvMalformed`` of the
response stream joins the decoder events of port 2 with the priority of a
malformed packet, so it is sent in place of a bad verdict event of its cycle
and is dropped and counted in ``CNT_EVENT_DROPS`` beside a gap event. The queue
model counts the responses still held in each capture cycle (a response
leaving in that cycle still counts), the frame groups, the losses, the
queue-full halt and its alert, and gives each response its cycles *v*, *r* and
*u*. The back end's state at event cycle *x* is what a check of cycle *x* sees,
so a judgment of cycle *u* is run at *u* + 1 ahead of that cycle's releases,
and the totals change at *u* + 2. The order table keeps the open and
in-transmitter flags of each entry, with its remaining quantity and order
counter, and the transmitter's report clears the in-transmitter flag one
cycle after it is on the report input. An entry released in cycle *x*
(``release_i`` or the host's) is kept busy, with its quantity, for the checks
of cycle *x*, since the event of cycle *x* runs before them. A host release
compares the ID's counter with the entry's and counts a mismatch, a stray
release or a release, and a ``release_i`` of the same entry in the same cycle
takes the count. The open quantity check of the model
counts the quantity whose totals change at the next edge.

Port 2 counters and response state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model counts every counter of the parser and the feed decoder of port 2
as an event that a read sees from a given cycle on. Register reads in the
testbench name their acknowledge cycle, and the model is asked for that
cycle.

A parser counter moves at the edge that ends the cycle in which the beat that
classifies the frame is on ``beat_i``, so a read sees it from the cycle in
which that beat leaves the parser. ``FRAMES`` moves with the ``sof`` beat.
The drop counter is the one of the first check that fails, in the order of
the header parser section, and ``SHORT`` moves with the ``eof`` beat of a
frame that ends unclassified. ``COUNTER_CLEAR`` wins over a count at its
edge, and the counters saturate.

The decoder counters follow the counters section of the feed decoder, and
they wrap.

.. list-table::
   :header-rows: 1

   * - Counter
     - Read from cycle
   * - ``CNT_MESSAGES``, ``CNT_DUPLICATES``, ``CNT_TYPE_MISSES``
     - *n* + 4 of the message's type byte at *n*, unless a finding at that
       message or an earlier one was made by *n* + 1
   * - ``CNT_RECORDS``
     - the cycle after the record is on ``trig_o``
   * - ``CNT_GAPS``, ``CNT_MALFORMED``, ``CNT_BAD_VERDICTS``
     - the cycle in which the packet's fault is set on the pins
   * - ``CNT_EVENT_DROPS``
     - the cycle after the event that took the cycle
   * - ``CNT_MALFORMED`` of a response stream
     - the cycle of the flag on ``bad_o``, *n* + 2 for a finding in *n* + 1

Messages of the response stream are counted in none of the three message
counters, and segment verdicts are not counted in ``CNT_BAD_VERDICTS``, as
the section specifies.

``RESP_STATE`` is kept as a history of its bits, so that a read during a
segment is predicted as well as one between segments.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set
     - Cleared
   * - ``PARTIAL``
     - from *n* + 1 for a beat at *n* after which the stream is inside a
       message
     - from *n* + 1 for a beat at *n* that ends a message, from *v* + 1 by a
       restore in *v*, or from *a* + 1 by ``RESP_RESET``
   * - ``HELD``
     - from *c* + 1 for a capture in *c* whose verdict was not known in *c*
     - from *v* + 1 for the verdict of the held capture applied in *v*, from
       *a* + 1 for ``RESP_RESET`` acknowledged in *a*
   * - ``MALFORMED``
     - from *n* + 1 for the beat at *n* holding the byte of the finding
     - from *v* + 1 for a restore in *v*, or *a* + 1 for ``RESP_RESET``
   * - ``STOPPED``
     - from *c* + 1 for a stop at the capture in *c*
     - from *a* + 1 for ``RESP_RESET``

A restore in *v* gives ``PARTIAL`` and ``MALFORMED`` of the committed copy from
*v* + 1. A finding keeps ``PARTIAL`` at its value before the beat of the
finding, and the copies carry that value with them. Each capture keeps its
own copy of the stream state, which a good verdict commits. A capture whose
verdict is not known in its cycle takes the place of the held one, also in the
cycle of a stop and while the stream is stopped, and the held capture's entry
then ends. A capture whose verdict is known in its cycle, while another one is
held, applies its verdict at once. The testbench compares every bit of each read.

Feed lines and gap fill
~~~~~~~~~~~~~~~~~~~~~~~

The parser model takes the line of each group entry with its channel, and
every packet carries the line of the entry that accepted it. The decoder
model keeps the fill state of each channel (open bit, *lo*, *hi*, line, the
opening cycle *o* and the deadline cycle *o* + *W*) and classifies each packet
when its header is in, against the range and the window as they stand in
cycle *h* + 2 and the fault bit as set on the pins in that cycle. The
classification gives *F0*, *F1* and *K*, so every message is skipped, decoded
as a fill or decoded live, and fill and live messages are counted in
``CNT_MESSAGES`` or ``CNT_TYPE_MISSES`` while skipped ones are duplicates.
Records carry the line, the fill flag, the number *S* + *i* and the load
count of the record's cycle.

The front end runs a few cycles ahead of the back end, so the model keeps the
window, the load counts and the fill state as histories by cycle and answers
a read of cycle *x* from them. A range whose deadline falls in cycle *x* is
faulted when the front end reaches cycle *x* - 2, or earlier when a packet, a
capture, a verdict, a finding or a sequence load of the channel reaches a
cycle at or after the deadline. A range is open in the cycles *o* to
*o* + *W* - 1 unless it closes before.

.. list-table::
   :header-rows: 1

   * - Change
     - Cycle
   * - range opens, ``EvRangeOpen``, block, ``CNT_OPENED``
     - *o* = *h* + 3
   * - *lo* moved by a fill packet's capture
     - read from *e* + 5
   * - range closes filled, ``EvRangeFilled``, block lifted
     - *e* + 5
   * - range fault of cause 1
     - *o* + *W*
   * - range fault of causes 2, 3 and 4
     - *h* + 3
   * - range fault of cause 5
     - the cycle after the sequence load is applied
   * - range fault of cause 6
     - the cycle after the bad verdict is applied
   * - range fault of cause 7
     - the cycle of the finding plus 1
   * - range closed by link loss, without an event
     - *n* + 1
   * - ``CNT_DELIVERED``, ``CNT_SKIPPED``
     - *e* + 5
   * - ``CNT_FILLS``
     - the cycle after the record is on ``trig_o``
   * - ``CNT_SKIPPED_BAD``
     - the cycle after the verdict is applied
   * - load count
     - the cycle after the sequence load is applied

A bad verdict on a packet skipped whole is only counted when the window of
the cycle in which it is applied is not 0. Any other bad verdict restores the
sequence copy and counts as before, and one applied while the channel's range
is open faults with cause 6 in place of ``EvBadVerdict``. A malformed packet
of a channel with an open range faults with cause 7 in place of
``EvMalformed`` and is still counted in ``CNT_MALFORMED``, and its own bad
verdict then follows as in release 1.0. The range events take the priorities
of the events section, and deadlines of several channels in one cycle leave
the lowest channel's event.

The back end blocks a channel from the cycle its range opens to the cycle it
closes, through the same mask as a fault. Each estimator price row keeps the
number and load count of its last write. A live record always writes them, a
fill writes only when the load counts differ or its number is above the row's,
and a host price write (plain or reload, when it writes) stores ``STG_SEQ``
and ``STG_LOAD_COUNT``. An applied fill is a feed update in every other
respect, so it sets the row's tag and fresh flag. Each book side keeps number,
load count and a known bit, a live record always writes it, a fill writes a
side that is not known, has another load count or holds a lower number, and a
clear by a fault pulse or by the host forgets both sides. A fill record takes
the lane and book stages of a live record, changes the state that later
decisions read, and starts no decision and no filter observation. A fill
record whose range is no longer open in the cycle before its record cycle is
dropped and not counted in ``CNT_FILLS``. The model sees the closes that it
knows when the record leaves its queue (the deadline and faults of earlier
cycles), and not a close by the held verdict of the packet before that falls
in the middle of a fill packet.

The model reads the following points of the specification in its own way,
and the testbench depends on them.

- The fault that "no fault" refers to in the open and gap too long cases is
  the fault bit on the pins in cycle *h* + 2. A fault clear that is still
  waiting to be judged at that point is not seen.
- A fill packet's capture moves *lo* in *e* + 4 only when its bad verdict is
  not applied in that cycle. A bad verdict applied in *e* + 4 finds the range
  still open and faults with cause 6, and no ``EvRangeFilled`` is logged.
- ``EvRangeFilled`` is on ``event_o`` in *e* + 5, together with the lifted
  block.
- Cause 5 applies only to a channel with an open range. A sequence load of a
  channel without one changes no fault, as in release 1.0, and still counts a
  load.
- ``CNT_SKIPPED`` counts packets skipped whole whatever the window, and a
  packet that delivered a record is never counted as skipped.
- ``FILL_STATE.LENGTH`` and ``FILL_DEADLINE`` read 0 while no range is open,
  and ``FILL_LOW`` keeps the last *lo*.
- ``FILLS_APPLIED<l>``, ``FILLS_REFUSED<l>`` and ``UPDATES<l>`` of the
  estimator are read from *e* + 4 of the lane operation, as ``SKIPS<l>``, and
  the book's ``FILLS_APPLIED`` and ``FILLS_REFUSED`` from the cycle after the
  book write. ``UPDATES<l>`` counts the live records and the applied fills
  that touched an index.

Arithmetic
~~~~~~~~~~

Accumulators are two's complement 80-bit values held in 128-bit integers and
wrapped after every addition. After every estimator operation the model
recomputes every index in full from the stored prices, weights and slot
records and reports an error when an incremental value differs. This costs one
multiply and add per membership of every constituent, so a full-size build
with many updates runs noticeably slower than a small one. Fair value follows
the decision section bit for bit: the index read modulo 2^80, ``sat_48`` of the
floor shift, the floor shift of the product by 24 and ``sat_64`` of the sum.
Order checksums are computed the way the transmitter computes them, from the
host-loaded bases and the patched bytes, and are then checked against full
IPv4 and TCP checksums of the patched frame. The FCS is the CRC-32 of the
template and the pad. Two more checks guard the invariants: when an order
passes, the open quantity of its contract must equal the sum of its busy order
table entries and stay within the limit, and no order may leave with a good
FCS unless every trigger frame's verdict is known and good.

Basis filter
~~~~~~~~~~~~

The decision of cycle *d* hands each observation to the filter with its
capture cycle *d* + 6, value, stamp and frame. The filter is stepped one edge
at a time while an observation waits or an update runs, and skips idle
stretches. At each edge it takes the observations of that cycle and builds
the wait set of each from the frames that the scoreboard held pending in the
decision cycle, each ID taken as the scoreboard of the capture cycle shows
it. An ID resolved bad by then discards the observation, one resolved good is
dropped from the set, and one still pending is waited for, which is the
frame that took the ID over when an unclaimed frame handed it on. The filter
then applies the verdict and start broadcasts up to that cycle, and moves
observations between the pending and ready slots as the basis filter section
gives. The update engine then starts in round-robin order, host writes of the
edge are applied (freeze, noise parameters, initialization with its
cancellation, capture), the update that ends at the edge writes the state, the
interval, the innovation and the snapshot, and the observations that became
ready are written to their slots last, so an engine start of the same cycle
does not take them. A decision of cycle *d* brings the filter to the start of
cycle *d* first, so it sees exactly the snapshots written at edges before *d*.

Each update runs twice on the same observation and interval: once in the
specification's fixed point, step by step with its rounding and saturation,
and once in double precision with the reference equations. An initialization
sets the double state to the nearest doubles of the initialized fixed-point
state. The model keeps the largest difference between the published snapshot
and the double filter's level rounded to Q48.16, and, at every evaluated
contract of every decision, between the fair value and the same index term
plus the double filter's published basis. Both are in Q48.16 LSB.

Host frames
~~~~~~~~~~~

Host frames are modelled in ``dv/model/model_host.c``, beside the order
transmitter of the back end. A write to a host frame register is judged in its
request cycle. While a host frame is pending or being sent it changes nothing,
as the ``err`` answer does. A send makes the frame pending from the cycle after
its acknowledge, and the frame starts in the first cycle *d* in which the port
is free, no order is queued or being purged, none is on ``order_i``, and no
order request of the decision unit, passed or refused, was at the risk gate's
input in *d* - 1 or *d*. The
model then builds the frame from the buffer with the patched fields and the
checksums of cycle *d*, places it among the order frames in start order, so
the testbench compares it as it compares an order, and moves the port's free
cycle to *e* + *g*. An order that arrives later starts from that cycle, which
gives the exact wait of an order behind a host frame. The host frame report of
cycle *e* goes to its own queue of the stream, which the model keeps with the
response and segment record queues at their depths, with the one-cycle read
latency and the order between queues of the event log section.

The review findings that change the engine's timing are followed as the unit
sections give them: a link outage is one fault event, a fault clear
acknowledged while the link is down changes nothing, a deferred decoder
command is acknowledged in its request cycle and refused while another one
waits, and the kill event is on the risk gate's alert input in cycle *w* + 2
whatever the refusals of that cycle.

Second order port and failover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model holds two order sessions. Session 0 belongs to port 2 and session 1
to port 3, and each has its own session unit, response stream, response queue,
order transmitter and host frame buffer, all built from the same code as the
release session and transmitter with an instance number. The failover unit
(``dv/model/model_failover.c``) keeps the session states, the active session,
the failover halt, the stored causes and its counters as a history by cycle.
It decides each cycle *x* that has a failure input or a command in one event
that runs after the transmitters of *x*, and every change is seen from *x* + 1
on, as the failover section specifies. The risk gate routes an order to
``fo_o.active`` of its check cycle *q* + 1 and takes the room of that
session's queue, so an order checked in *d* + 1 passes in *d* + 2 on the new
port (K = 2). Both transmitters run the release pipeline, so an order on
``order_i`` of either port starts on the pins two cycles later on an idle port
and L is 29 on both. A kill purges the queued orders of both transmitters.

A session reports a failure when its halt rises with the halt clear in the
cycle before and ``CONTROL.enable`` set in that cycle, with the down cycle
*d* equal to the first cycle in which the halt reads set. Causes that set the
halt at one edge give the lowest code. The receive timer restarts in the cycle
of a good verdict of a followed segment, of the acknowledge of a ``TIMEOUT``
write or of a ``CONTROL`` write with ``enable`` set, and expires in
*r* + ``TIMEOUT`` when nothing restarts it in between, so its halt reads set
and *d* falls in *r* + ``TIMEOUT`` + 1. The timer is held restarted in every
cycle in which the halt reads set. It never expires while halted, and a
segment whose verdict falls in a halted cycle adds nothing. The halt clear is
itself a ``CONTROL`` write, so the next expiry is ``TIMEOUT`` cycles after its
acknowledge cycle. The model finds a release halt only
when its segment's verdict is known, so once a failover register, ``TIMEOUT``
or session 1 has been written it looks at both sessions in every cycle before
the back end reaches it, and a failure found after its down cycle is reported
as a model error. A failure is taken when failover is enabled in *d* and the
session is not down, and the failures and command of one cycle are decided by
the tables of the failover section. With failover enabled the session halts
still read set but stop no order and no decision, and the failover halt does.

.. list-table:: Cycles of a taken failure in *d* (transmitter cycles as in the order transmitter section)
   :header-rows: 1

   * - Rule
     - Cycle
   * - ``fo_o.fail``, purge and poison in the transmitter, orphan flags
     - *d*
   * - new states, ``active``, halt, ``FAILOVERS`` and ``DOWN`` counts
     - *d* + 1
   * - first order on the new port, first order refused by the halt
     - passes in *d* + 2
   * - order with start block encoded in *d* or earlier and first FCS block *c* >= *d*
     - poisoned, ``FAIL_POISONED`` from *e*
   * - order in the queue in *d* or on ``order_i`` in a down cycle
     - purged one per cycle from *d* + 1, report and release in the next cycle
   * - first failover event
     - *d* + 2, one per cycle after it
   * - response captured in *d* or while the session is down
     - judged and reported with ``not_applied``, never applied

The orphan flag of an entry is taken by the judgments from *d* + 1 on, and
``ORPHANED`` counts an entry two cycles after the first cycle in which it is
open, flagged and out of the transmitter. A response of queue *s* that names
an entry of the other session is an unknown order and one that names an
orphan has outcome 6, unless it is early. The model takes the latest down
cycle *D* of the queue's session before the judgment cycle, and a response
captured before *D* is early. Because the queue keeps arrival order, these are
exactly the responses that the risk gate's early count covers. An early
response reads the flag as clear when the entry was flagged at *D*, so its
fill, done, cancel or reject is applied and counted like any other. At a
second failure an orphan of the first keeps its flag, the cycle of the flag
and its ``ORPHANED`` count, so it carries no early mark. Both queues are judged in every cycle, and their totals
reach the contract at the same edge. A host fill or close acknowledged in *x*
takes cycle *x* + 1 of its entry's queue, so a response that would leave
there leaves one cycle later, and the command is judged in *x* + 3. The stream
keeps one queue per session for order reports, host frame reports, response
records and segment records and takes the two queues of a kind by the turn
of the kind, so the records of both sessions are predicted in stream order.

The model does not model these parts of the feature:

- the receive lane of port 3 (PCS, MAC, the parser's four-tuple filter and its
  counters, the response decoder), because the front end steps ports 0 to 2
  only. Blocks of port 3 are accepted and dropped, so session 1 receives no
  segment and no response, its link loss is never raised, and the failover
  unit takes port 3's link as up,
- register reads of the failover unit other than ``STATUS`` and its
  counters,
- the order of the queue-full alert when both queues lose a response in one
  cycle, which follows the order in which the model captures them,
- position and open quantity by cycle. ``lpt_model_risk_total`` gives the
  values of the last cycle the model has run.

DPI-C interface
~~~~~~~~~~~~~~~

The SystemVerilog import of each function uses the types below. ``frame`` and
``beats`` are fixed-size arrays, which both simulators pass as C pointers.

.. list-table::
   :header-rows: 1

   * - Function
     - Arguments
     - Use
   * - ``lpt_model_reset_at``
     - ``longint cycle``, ``int`` indices, constituents, contracts
     - once per reset, with the first cycle *r* in which the internal reset
       is released (``tod_o`` is zero in that cycle)
   * - ``lpt_model_reset``
     - ``int`` indices, constituents, contracts
     - the same with cycle 0
   * - ``lpt_model_ready``
     - ``longint cycle``
     - a cycle in which ``STATUS.ready`` was seen high. A cycle before the
       end of the clearing is an error, except *r* itself, which skips the
       clearing for the self-test
   * - ``lpt_model_rx_block``
     - ``longint cycle``, ``int port``, ``int sync_header``, ``longint
       payload``
     - every cycle with ``rx_block_valid_i[port]``, the block as on the pins
       (``sync_header`` is bits 1:0, ``payload`` bits 65:2 before
       descrambling)
   * - ``lpt_model_rx_block_plain``
     - as above
     - the same with the payload already descrambled
   * - ``lpt_model_host_write``
     - ``longint cycle``, ``int address``, ``int data``
     - every AXI4-Lite write, at the cycle of the later of its AW and W
       handshakes, with all four byte strobes set
   * - ``lpt_model_host_write_strobe``
     - ``longint cycle``, ``int address``, ``int data``, ``int strobe``
     - the same for a write with its byte strobes in bits 3:0. The order
       session's registers take the strobed bytes and the feed decoders
       every write whole, as their sections specify. A write with partial
       strobes to any other unit changes nothing in the model
   * - ``lpt_model_advance``
     - ``longint cycle``
     - every input of cycles below ``cycle`` has been given
   * - ``lpt_model_next_order``
     - ``longint now``, ``output byte unsigned frame[2048]``, ``output int
       length``, ``output longint tx_cycle``, ``output int pad_beats``,
       ``output int fcs_inverted``
     - returns 1 and the oldest order not yet taken once its pad is decided,
       else 0
   * - ``lpt_model_next_report``
     - ``longint now``, ``output longint beats[16]``, ``output int count``,
       ``output longint cycle``
     - returns 1 and the next order report (14 beats) of a frame that ended
       before ``now``
   * - ``lpt_model_next_event``
     - as ``lpt_model_next_report``
     - returns 1 and the next event record (3 beats), in queue order
   * - ``lpt_model_axis_tready``
     - ``longint cycle``, ``int tready``
     - ``m_axis_tready`` of a cycle, with the other inputs of that cycle; taken
       as high in every cycle for which it is not given
   * - ``lpt_model_drops``
     - ``int reports``
     - events (0) or order reports (1) dropped by a full queue so far
   * - ``lpt_model_tx_queue_count``
     - ``longint now``
     - orders waiting in the transmitter queue, as ``STATUS.queue_count``
   * - ``lpt_model_fault_count``, ``lpt_model_fault``
     - ``longint now``, ``int port``, ``int channel``
     - fault count and fault bit of a channel, for comparison with register
       reads
   * - ``lpt_model_errors``, ``lpt_model_last_error``
     - none
     - number of failed internal checks and the text of the last one
   * - ``lpt_model_index_value``
     - ``int index``, ``int bank``, ``int word``
     - accumulator bits 63:0 (``word`` 0) or 79:64 (``word`` 1)
   * - ``lpt_model_counter``
     - ``int id``
     - orders passed (0) and refused (1), index checks (2), decoder records
       (3), good (4) and bad (5) frames, lookup misses (6), and
       ``HOST_RELEASED`` (7), ``STRAY_RELEASES`` (8) and ``RELEASE_MISMATCH``
       (9) as totals so far
   * - ``lpt_model_kalman_basis``
     - ``longint now``, ``int contract``
     - snapshot of a contract as decisions of cycle ``now`` use it
   * - ``lpt_model_kalman_state``
     - ``longint now``, ``int contract``, ``int value``, ``int word``
     - word 0 to 2 of the level, drift, P00, P01 or P11 (``value`` 0 to 4),
       or of the capture words (``value`` 5 to 9)
   * - ``lpt_model_kalman_counter``
     - ``longint now``, ``int id``
     - ``TAKEN``, ``DISCARDED``, ``REPLACED``, ``READY``, ``FROZEN_DROPS``,
       ``UPDATES`` or ``CANCELLED`` (``id`` 0 to 6)
   * - ``lpt_model_kalman_obs_status``
     - ``longint now``, ``int contract``
     - ``OBS_STATUS`` of a contract
   * - ``lpt_model_kalman_value``
     - ``longint now``, ``int contract``, ``int which``
     - cycle of the last snapshot write (0), ``INTERVAL`` (1), ``INNOVATION``
       (2), start cycle of the update running on the contract or -1 (3), and
       the cycle in which the last applied observation became ready (4)
   * - ``lpt_model_kalman_accuracy``
     - ``int which``
     - largest basis (0) and fair value (1) difference to the double filter in
       LSB, updates (2) and decisions (3) measured, as ``real``
   * - ``lpt_model_next_record``
     - ``longint now``, ``int`` type, ``output longint beats[16]``, ``output
       int count``, ``output longint cycle``
     - returns 1 and the next host frame report (type 0x05), response record
       (0x03) or segment record (0x04), in the order in which the records
       start on the model's stream, and a record not started yet after those
       in placement order
   * - ``lpt_model_record_drops``
     - ``longint now``, ``int`` type
     - host frame reports (type 0x05), response records (0x03) or segment
       records (0x04) dropped by a full queue before ``now``, as
       ``HOST_DROPS``, ``RESP_DROPS`` and ``SEG_DROPS`` count them
   * - ``lpt_model_host_status``
     - ``longint now``
     - ``HOST_STATUS`` (``pending`` in bit 0, ``busy`` in bit 1) as a read
       with its request in cycle ``now`` returns it
   * - ``lpt_model_session_counter``
     - ``longint now``, ``int id``
     - as a read in cycle ``now`` returns it: the session's ``SEG_*``
       counters in record kind order (``id`` 0 to 7), ``RESP_APPLIED``,
       ``RESP_DROPPED``, ``RESP_IGNORED``, ``RESP_LOST``, ``CNT_RESPONSES``
       of port 2, ``RESP_LEVEL``, and ``DROP_TCP`` and ``DROP_TCP_HEADER`` of
       port 2 (``id`` 8 to 15), the number of responses judged in the
       cycle of a kill pulse (``id`` 16), ``FRAMES`` to ``SHORT`` of the
       parser of port 2 in table order (``id`` 17 to 27), ``CNT_MESSAGES`` to
       ``CNT_EVENT_DROPS`` of the decoder of port 2 in table order (``id`` 28
       to 35), and the number of queue-full
       alerts moved to the next cycle by a kill or release mismatch event
       (``id`` 36). Ids 16 and 36 are no register
   * - ``lpt_model_resp_state``
     - ``longint now``
     - ``RESP_STATE`` of port 2 as a read in cycle ``now`` returns it
   * - ``lpt_model_drop_done``
     - ``int port``, ``int id``
     - the ``done`` of the next frame of the port that closes with frame ID
       ``id`` is taken as missing from the broadcast, so that holders of that
       frame are resolved only by the reuse of its ID
   * - ``lpt_model_late_done``
     - ``int port``, ``int id``, ``longint cycle``
     - the ``done`` taken off for the last frame of the port with frame ID
       ``id`` is on the broadcast in ``cycle``, bad, as the testbench forces
       it. The scoreboard keeps the frame's own ``done``, so a holder that
       captures the frame after that ``done`` reads the frame's own verdict
   * - ``lpt_model_done_cycle``
     - ``int port``, ``int id``
     - the cycle of the ``done`` of the last frame of the port with frame ID
       ``id``, whether or not it was taken off, or -1 while the frame is open
   * - ``lpt_model_risk_total``
     - ``longint now``, ``int contract``, ``int which``
     - the position (``which`` 0), open buy quantity (1) or open sell
       quantity (2) of a contract as a read in cycle ``now`` returns it
   * - ``lpt_model_recv_ptr``
     - ``longint now``
     - the session's committed receive pointer in cycle ``now``
   * - ``lpt_model_fill_state``
     - ``longint now``, ``int port``, ``int channel``, ``int which``
     - fill state of a channel in cycle ``now``: open (``which`` 0), line (1),
       unfilled length (2), *lo* (3), *hi* (4), deadline counter (5), blocked
       (6), load count (7), and the port's ``FILL_WINDOW`` (8)
   * - ``lpt_model_line_counter``
     - ``longint now``, ``int port``, ``int line``, ``int id``
     - ``CNT_DELIVERED``, ``CNT_SKIPPED``, ``CNT_OPENED``, ``CNT_FILLS`` or
       ``CNT_SKIPPED_BAD`` (``id`` 0 to 4) of a line (0 for A) as a read in
       cycle ``now`` returns it
   * - ``lpt_model_fill_counter``
     - ``longint now``, ``int id``
     - the estimator's ``FILLS_APPLIED0``, ``FILLS_APPLIED1``,
       ``FILLS_REFUSED0``, ``FILLS_REFUSED1``, ``UPDATES0`` and ``UPDATES1``
       (``id`` 0 to 5) and the book's ``FILLS_APPLIED`` and ``FILLS_REFUSED``
       (6 and 7) in cycle ``now``
   * - ``lpt_model_price_row``
     - ``longint now``, ``int lane``, ``int row``, ``int which``
     - price (``which`` 0), number (1) and load count (2) of a price row after
       the operations of the cycles before ``now``
   * - ``lpt_model_book_side``
     - ``longint now``, ``int contract``, ``int side``, ``int which``
     - price (``which`` 0), size (1), number (2), load count (3) and known bit
       (4) of a book side (0 bid, 1 ask) after the records of the cycles
       before ``now``
   * - ``lpt_model_next_tx``
     - ``longint now``, ``int port``, the outputs of ``lpt_model_next_order``,
       ``output int host``
     - the next frame of ``tx_block_o[port]`` (2 or 3), an order or a host
       frame, in start order. ``lpt_model_next_order`` is this call for port 2
       and shares its frames
   * - ``lpt_model_next_tx_any``
     - ``longint now``, ``output int port``, then as ``lpt_model_next_tx``
     - the next frame of either order port in start order, with its port
   * - ``lpt_model_tx_line``
     - ``longint now``, ``int port``
     - 0 while a frame is on an order port (start block to Terminate), 1 for
       idle, -1 for ports 0 and 1
   * - ``lpt_model_session_state``, ``lpt_model_active_session``,
       ``lpt_model_failover_halt``, ``lpt_model_fail_cause``,
       ``lpt_model_failover_status``
     - ``longint now`` (and ``int session``)
     - the failover unit in cycle ``now``: a session's state, ``fo_o.active``,
       ``fo_o.halt``, a session's stored cause and ``STATUS``
   * - ``lpt_model_down_cycle``
     - ``int session``, ``int nth``
     - *d* of the session's *n*-th taken failure since reset, -1 if none
   * - ``lpt_model_failover_counter``
     - ``longint now``, ``int session``, ``int id``
     - ``FAILOVERS`` of the session (0), ``DOWN`` of the session (8),
       ``SWITCHES`` (9), ``REFUSED`` (10), ``EVENTS_DROPPED`` (11)
   * - ``lpt_model_session_counter_of``, ``lpt_model_session_value_of``,
       ``lpt_model_resp_state_of``
     - ``longint now``, ``int session``, ``int id`` or ``which``
     - the calls without ``_of`` for either session, and counter ids from 40:
       ``FAILOVERS``, ``FAIL_PURGED``, ``FAIL_POISONED``, ``ORPHANED``,
       ``NOT_APPLIED`` (40 to 44), four-tuple drops of port 3 (45),
       ``HOST_RESOLVED`` and ``HOST_UNKNOWN`` (46, 47). Values 2 and 3 are
       ``TIMEOUT`` and the cycles since the timer's restart
   * - ``lpt_model_next_report_of``, ``lpt_model_next_record_of``
     - ``longint now``, (``int type``,) ``int session``, then as
       ``lpt_model_next_report``
     - the next order report or record of one session's queue, in that
       queue's order. A record is given once, by this call or the one without
       a session
   * - ``lpt_model_host_status_of``, ``lpt_model_tx_queue_count_of``
     - ``longint now``, ``int session``
     - ``HOST_STATUS`` and the queue count of the transmitter of a session
   * - ``lpt_model_entry_state``
     - ``longint now``, ``int entry``, ``int which``
     - open (0), session (1), orphan flag (2), remaining quantity (3), order
       counter (4) and in-transmitter flag (5) of an order table entry

``frame`` holds the whole frame from the destination address through the FCS,
``length`` bytes. ``tx_cycle`` is the cycle in which the start block is on
``tx_block_o`` of the frame's port. The testbench compares each order frame and report with the
next prediction, and a frame the model did not predict is a failure.

Every entry point takes one recursive lock, because a simulator may call DPI
imports from more than one thread. Setting the environment variable
``LPT_MODEL_TRACE`` prints the model's records, fires, order starts and
events. Setting ``LPT_MODEL_RECORD`` to a file name writes every call of a run
to that file, and ``test_model replay FILE`` plays it back outside the
simulator, where a debugger or a sanitizer can follow the model.

Reset
~~~~~

``lpt_model_reset_at`` discards the whole model and starts a new one at cycle
*r*, the first cycle out of reset. The time of day is zero in *r*. The engine
is taken as ready from cycle *r* + max(4,096, ``NumIndices`` x
``NumConstituents``), when the index estimator has cleared its last row, and
the receive PCS ignores every block before that cycle. The model therefore
knows the ready cycle before the blocks of that cycle arrive, and a link that
stays up across the reset locks again once 64 blocks accepted from the ready
cycle on have been tested. The interface section gives the length of the
clearing but not the cycle in which ``ready`` rises, so this cycle is the
model's reading. The test ``reset_model_compare`` checks it on the design
through a read that is held until ready.

Predictions that the testbench has not taken when ``lpt_model_reset_at`` is
called are dropped. A test that resets in traffic therefore takes the records
that ended before the reset first, while the old model still answers.
``reset_model_compare`` also checks that no order predicted to end before the
reset is left over. No record starts on the report stream before the ready
cycle, as ``m_axis_tvalid`` stays low until ``ready``. The interface section
does not give the first cycle in which a record may start, and the model takes
the ready cycle itself, so the first beat is on the stream one cycle later. A
record placed during the clearing waits in its queue and can fill it.

Calling rules
~~~~~~~~~~~~~

The prediction is exact only when the testbench keeps to these rules, each of
which follows from a timing that the specification leaves to the host.

- A write is given with the cycle of its handshake and starts in the next
  cycle, so the previous access must have completed its response first.
- The event and record queues, the stream output register and
  ``report_room_o`` follow the event log section cycle by cycle. They depend
  on ``m_axis_tready``, which the testbench gives for every cycle after the
  model's reset cycle, at the edge that ends it. A cycle for which it is not
  given counts as ready, and one given after the stream has passed it is an
  error of the model.
- Template, field and checksum base registers of the order transmitter are
  not written while an order is queued or being sent.
- A channel fault is cleared with the count read from the engine. A link that
  is down from reset counts one fault, because the link is taken as up
  during reset.
- A basis filter query answers for cycle ``now`` or for the cycle before the
  last one whose inputs the model has, whichever is earlier, and is not
  written to the record file. The testbench asks for two cycles back, so that every write
  acknowledged before has reached the model.

Not modelled
~~~~~~~~~~~~

The model predicts no register read other than the fault state, the
transmitter queue count, the basis filter's snapshots, state, interval,
innovation, observation status and counters, the order session's counters
and ``RESP_STATE``, and the fill state, line counters, fill counters, price
row numbers and book sides named in the table above, and no interrupt. The
decoder counters of ports 0 and 1 other than the line counters are not
modelled. A range of a packet whose own malformed finding sets the fault
before the range would open is still opened by the model. The double
filter does not saturate its innovation, so it departs from the fixed-point
filter when an observation lies more than 2^31 ticks from the level.
A holder that captures a frame ID after the ID has been reused takes a bad
verdict at once, where the engine would wait for the verdict of the frame that
took the ID over. This cannot arise: the frame ID section of the receive MAC
shows that every capture of an ID comes before the next ``start`` of that ID,
and a ``done`` taken off the broadcast moves no capture.

Self-test
~~~~~~~~~

``make -C dv/model test`` builds and runs ``test_model``, which checks the
model against directed cases whose expected values are written in the test
before it is trusted.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - arithmetic
     - hash worked examples of the instrument lookup section, CRC-32 check
       value and receive residue, a known IPv4 header checksum, fair values
       with both saturations and floor shifts, 80-bit wrapping
   * - blocks
     - lanes and control bits of the block types worked out from the
       receive PCS field table, and every error-block condition
   * - stream
     - twenty events in two cycles with the stream held: sixteen placed by
       input number, four dropped; twenty events during the clearing with
       ``tready`` high: sixteen kept until ready, four dropped
   * - end to end
     - block lock, configuration through register writes and scrambled
       blocks, a futures book, a cash trigger, the order at *t* + 29 with its
       fields, checksums, FCS and report
   * - scenarios
     - a bubble after the price block, pad and inverted FCS from the verdict
       cycle of a bad long trigger frame, poisoned release, channel fault and
       clear, a gap blocking its own packet, a refusal event
   * - decision paths
     - arbitration of two contracts, cooldown, bank B weight write and swap,
       reload epoch, a reload after 65,536 increments of a row the feed wrote
       and after 65,535 of a row a plain write wrote, futures gap emptying
       the book before the packet's own record, kill
   * - decoder cases
     - overlap, duplicate, malformed causes 1, 3 and 4 with their event
       cycles, a frame cut by a Start word, a gap event cycle
   * - sequence wrap
     - a cash channel loaded with 2^64 - 2 and packets of three messages
       from 2^64 - 2 and then from 1: the speculative copy is 1 after the
       first, and each later packet is in order; a fill packet on line B
       from 2^64 - 10 with twelve messages against a range [2^64 - 10,
       2^64 - 9] of line A: the range closes filled, *lo* is 2 and the next
       packet of line A from 2 is in order
   * - sequence order across the wrap
     - with the channel loaded near 2^64 - 1: a packet from 1 after three
       lost messages is a gap and the next packets are in order; line B's
       copy of the packet that passes 2^64 - 1 is skipped whole; a range
       open while line A carries *E* past 2^64 - 1 is filled by line B and
       *E* stays 3; fill records numbered after 2^64 - 1 apply in the
       estimator and the book against a row and a side numbered before it;
       a packet exactly 2^63 after *E* is a gap and one 2^63 - 1 before it
       a duplicate
   * - link
     - loss of lock after 16 invalid headers, slips, relock after 64 valid
       headers, one fault event for the whole outage
   * - time
     - set time at *a* + 2 with the carry into seconds, a negative offset
       against an independent computation
   * - random engine
     - random cash traffic on both lanes, futures books and bad frames,
       checked by the model's invariants (full index sums, open quantity
       against the order table, limits, no good FCS from a bad trigger,
       checksums) and by the port's frame spacing
   * - kill
     - a kill with three orders queued behind a frame on the wire: one order
       sent, the others purged with their quantity released, then host
       releases of the busy entry by an older ID (mismatch and its event), by
       its own ID and by its own ID again (stray)
   * - host frames
     - a 256-byte unpatched frame at *h* + 5 on an idle port with its bytes,
       FCS and report, a length write refused while busy, an order requested
       one cycle after a host frame's start that waits 32 cycles, and a
       request in the cycle the host frame would start, which holds it until
       the order's frame and gap are over
   * - random decode
     - 300 frames with random VLAN tags, IPv4 options, messages and bubbles,
       every record's fields and cycle against an independent computation
   * - order session
     - TCP segments of port 2 through the whole front end: an in-order
       segment across the wrap of the pointer with its classification record
       at *d* + 2 worked from the block cycles, a duplicate and a segment
       2^31 ahead (read as behind) with their events, a bad TCP checksum
       admitted and then dropped by its verdict, a FIN that takes one
       sequence number and halts, a segment dropped while halted, an
       out-of-order segment that halts with the pointer kept, and a segment
       whose ``done`` is taken away: the capture is held, the pointer write
       that lets the session go of the segment gives the capture a bad
       verdict, and the next segment is committed without a stop or halt,
       the record counters, and a segment that ends inside a message, with
       one change of ``PARTIAL``
   * - response stream
     - A segment holds a fill, a type miss and five bytes of a second fill.
       ``PARTIAL`` is set five cycles before ``CNT_RESPONSES`` moves (beat
       6 + 1 against beat 8 + 4), and neither message counts in
       ``CNT_MESSAGES`` or ``CNT_TYPE_MISSES``. The next segment holds the
       rest of the fill and a message of length 4 in one beat. ``MALFORMED``
       is set three cycles before the response is counted, with ``PARTIAL``
       kept, ``CNT_MALFORMED`` moves one cycle later, the verdict restores
       the partial message and ``CNT_BAD_VERDICTS`` stays. After
       ``RESP_RESET`` a message of length 4 at a segment's start leaves
       ``PARTIAL`` at 0
   * - trimmed segments
     - a fill template of extent 12 and a stream of 12-byte fills: overlaps of
       one byte, of a whole message and with the trim point inside a message,
       each classified ``SegTrimmed`` at *d* + 2 and committed, with the pointer
       at the segment's end and exactly the responses of the new bytes, a
       segment that ends at the pointer (duplicate), a trimmed segment with a
       bad TCP checksum (dropped, pointer kept, its response judged bad) and
       its copy decoded again, a trimmed FIN that takes one number and halts,
       a segment dropped while halted, and the ``SEG_TRIMMED`` count
   * - held verdict
     - segment A with a bad TCP checksum loses its ``done``, B, A's copy
       followed by six more fills, comes right behind it, and A's ``done``
       comes back in B's decision cycle: A is dropped by its verdict, B is
       trimmed against the pointer of before the restore and committed, only
       A's two responses leave, B stops the stream and halts the session
       with one halt event of cause 7 and kind ``SegTrimmed``, and after
       ``RESP_RESET`` the next segment is decoded from a message boundary
   * - held verdict edge
     - the case above with A's ``done`` back four to one cycles before B's
       first payload beat: B stops the stream and halts the session only
       with the ``done`` in B's decision cycle, and is otherwise in order and
       decoded
   * - capture drop
     - ``RCV_PTR`` writes while the session is disabled whose ``drop_i`` is
       one, four and five cycles after the segment's ending beat, the last
       acknowledged in the verdict cycle: no verdict record, the pointer
       written and the fill of the segment leaving each time, and the
       partial message dropped with the bad capture by the first two only
   * - held verdict at the capture
     - segment A with a bad TCP checksum loses its ``done``, B with a bad TCP
       checksum completes A's partial fill, and A's ``done`` is put back, five
       cycles ahead, in B's capture cycle: the stream does not stop and
       returns to the state before A. B is classified while the session still
       waits for A, so the check expects the one model error of that rule
   * - reset in a segment
     - ``RESP_RESET`` acknowledged with the beat holding the end of a third
       fill: the fills ending in the two beats before and in that beat give no
       response, the first fill and a fill starting with the next beat do. In
       another segment a message of length 4 has byte 1 in the beat before
       the reset: no response leaves, and its ``EvMalformed``, count,
       ``MALFORMED`` bit up to the reset and session halt stand. With byte 1
       in the beat of the reset, whose write is given after the blocks of its
       handshake cycle, there is no finding, and the next beat starts a
       message
   * - template in a segment
     - a template load acknowledged with a segment's first payload beat waits
       for the bubble after the beat of a fill's type byte: that fill takes
       the old order ID offset and the next fill the new one
   * - write strobes
     - ``RCV_PTR`` written with strobes 0101 merges bytes 0 and 2 into the
       pointer, ``CONTROL.enable`` written without byte 0 is not taken (the
       parser drops the segment) and with byte 0 alone it is, and
       ``RESP_RESET`` with strobes 0010 clears a partial message
   * - held packet capture
     - a futures packet of port 2 loses its ``done`` and the next packet's
       capture applies it as bad: its ``EvBadVerdict``, ``CNT_BAD_VERDICTS``
       and channel fault, and a gap found by a third packet in sequence,
       because the restore won over the second packet's write
   * - scoreboard capture
     - a segment cut by the maximum frame length loses its ``done``, and its
       capture, one cycle after the frame's own ``done``, reads the bad
       verdict in the scoreboard and is never held
   * - session reuse
     - a segment loses its ``done`` and the sixteenth futures packet after it
       reuses its ID: the session records it dropped at that ``start`` with
       the pointer kept, and the venue's copy is in order and committed
   * - event order
     - a response stream ``EvMalformed`` and a bad verdict event in one cycle,
       and a gap event and an ``EvMalformed`` in another: the malformed and
       the gap event are sent and ``CNT_EVENT_DROPS`` moves by two
   * - port 2 counters
     - a packet of two futures messages and a type miss, the same packet as a
       duplicate, a gap, a count one short, a message cut in the beat of its
       type byte (not counted), one frame for each parser drop and a runt,
       every parser and decoder counter of port 2 against hand-counted
       values
   * - filter
     - the reciprocal at both ends of every seed interval and at 200,001
       mantissas spread over the range: every value of steps 6 to 9 within
       its specified range and *x* x *r2* within 2^32.2 of 2^64 (2^-31.8
       relative), ties of the snapshot rounding, a gain of one half,
       an update with zero covariance that moves the level by the drift alone,
       and the DR-7 case (gain near 1/32, observation 15 LSB above the level)
       converging with the double filter
   * - fill range
     - window 1000 with lines A and B on channel 0: line A jumps from 3 to 6
       and opens [3, 5] in *h* + 3 with ``EvRangeOpen``, the block and
       ``CNT_OPENED_A``, line B from 2 skips 2 and fills 3 and 4 (refused by
       the price row of number 7), line B from 5 fills 5, skips 6 and 7,
       decodes 8 live and closes the range in *e* + 5 with ``EvRangeFilled``,
       a packet skipped whole with a bad FCS is only counted, and with the
       window at 0 the same packet faults with ``EvBadVerdict``. A range
       opened before a window write of 0 keeps its deadline and fills, and a
       later gap faults with ``EvSeqGap``
   * - fill faults
     - causes 4, 2 and 3 in *h* + 3 and cause 1 in *o* + *W* (window 50,
       deadline 50 in *o* and 1 in *o* + 49), causes 6, 7 (with the
       packet's own ``EvBadVerdict`` after it) and 5 (frame ID 0, load count
       2) by their events, each with its line and unfilled length, and a
       link outage that closes the range without a decoder event. The cycles
       of causes 5, 6 and 7 are not checked
   * - fill rows
     - a host price write of number 1000 refuses the older fill of 2, a host
       price write and a weight write of that row then give 60 x 2.0, a
       sequence load makes the load count 2 without a fault, so a fill of 5
       below the row's 1001 is applied, a fill at 200 starts no decision and
       the live record after the range closes fires at *t* + 29
   * - fill book
     - a fill bid older than the live bid is refused, a bad verdict on
       channel 1, whose mask holds the contract, empties the book and
       forgets the sides, and an older fill bid is then applied
   * - failover by timeout
     - session 0 active and session 1 standby, a ``TIMEOUT`` whose expiry
       puts session 0 down in *d* = *t* + 25: the session halt from *d*, the
       states and ``fo_o.active`` from *d* + 1, ``STATUS`` with cause 5, the
       order that passes in *d* + 2 on port 3 at *t* + 29 with the line busy
       from its start block, its entry and report of session 1,
       ``EvSessionDown`` in *d* + 2 and ``EvFailover`` in *d* + 3, the timer's
       halt event with cause 8, ``FAILOVERS_0`` and ``DOWN_0`` from *d* + 1
   * - K boundary
     - the same with *d* = *t* + 26: the order passes in *d* + 1 to session 0,
       is purged, gives a purge report without stamp or pad, counts in
       ``FAIL_PURGED_0`` and releases its quantity
   * - resolution
     - failures one cycle before the start block's encode cycle (purged), in
       it and in the first FCS block's cycle *c* (poisoned, inverted FCS,
       ``EvOrderPoisoned`` with bit 17 in *e*, ``FAIL_POISONED`` from *e*),
       in *c* + 1 (orphan with resolve 3 in its report, ``ORPHANED_0``) and
       in *e* + 1 (orphan with resolve 0)
   * - orphan
     - fills of an orphan while its session is down (outcome 6 with
       ``not_applied``) and after ``STANDBY`` (outcome 6 without it), both in
       ``NOT_APPLIED_0`` and neither in ``RESP_APPLIED``, a host fill of 2
       (outcome 7, position 2, the flag kept), a host close (outcome 8, entry
       free) and a host close naming the free entry (outcome 3), with
       ``HOST_RESOLVED`` and ``HOST_UNKNOWN``
   * - early responses
     - a fill of 2 in the segment whose FIN puts session 0 down is judged
       after *d* and applied (outcome 0, ``RESP_APPLIED``, the entry stays an
       orphan), a fill after ``STANDBY`` has outcome 6, and the fill in a
       second FIN segment is early but names an orphan of the first failure,
       so it has outcome 6 and ``ORPHANED_0`` stays 1
   * - switch
     - with failover disabled: a switch to a down session (reason 1), a
       standby of the active session (reason 2), a standby from *m* + 1 with
       its event, a switch acknowledged in *w* whose first order passes in
       *w* + 3 on port 3 with ``EvHostSwitch``, ``SWITCHES`` and ``REFUSED``,
       an order passing in *w* + 2 on port 2, and a switch to the active
       session (reason 1)
   * - same cycle
     - a failure in the command's effect cycle (failover taken, switch
       refused with reason 5 and the target's state of *m*, events in the
       order down, failover, refusal), a failure one cycle after a switch
       (the old session fails as standby, no failover), a switch one cycle
       after the failover (reason 1), both sessions failing in one cycle
       (both down, halt from *d* + 1, two down events and ``EvNoStandby``)
   * - no standby
     - the halt and ``EvNoStandby``, no order passes, ``HALT_CLEAR`` refused
       with reason 4, then ``STANDBY``, ``SWITCH`` and ``HALT_CLEAR`` of
       session 1 and an order on port 3
   * - kill and failure
     - a kill pulse and a failure in one cycle with orders queued: every
       queued order purged once with a report and counted in
       ``FAIL_PURGED_0``, the open quantity that of the orphans
   * - failover disabled, timer, reset
     - a timeout with failover disabled halts trading and takes no failure, a
       heartbeat restarts the timer, ``TIMEOUT`` 0 never expires, and a reset
       after a failover returns the reset states, ``STATUS`` and counters
   * - halted timer
     - with ``TIMEOUT`` 100, a FIN halts the session and the timer reads 0
       and never expires while halted, a heartbeat dropped while halted
       changes nothing, and after a halt clear acknowledged in *c* the timeout
       halt reads set from *c* + 101 with its event of cause 8
   * - causes
     - a venue reset, a FIN, an out-of-order segment and a message of length
       4 (lost response): *d* is the first cycle of the session halt, with the
       stored cause, the failover and ``EvSessionDown`` in *d* + 2, and a
       second reset of a down session halts it without a failure
   * - two applies
     - a venue fill of 3 on queue 0 and a host fill of 4 of a session 1
       orphan on queue 1 judged in the same cycle (the cycle is taken from a
       first run without the host fill), position 7 and open quantity 3, and
       a fill on queue 0 naming the session 1 entry (outcome 3, no change)
   * - stream turn
     - the same venue fill and host fill judged in one cycle after a fill
       of session 0: the host fill's record of session 1 leaves first
   * - host frames of two ports
     - with session 1 active, a host frame of port 2 started in the cycle
       after the order's request leaves the order at *t* + 29 on port 3, and
       the same host frame on port 3 makes it wait 32 cycles
   * - host slot
     - a host fill acknowledged in *x* = *r* - 1, where *r* is the cycle in
       which a venue fill of the same orphan leaves the queue in a first run:
       the host fill's record in *r* + 3 with outcome 7, the venue fill one
       cycle later with outcome 6, and only the host fill applied
   * - failover random
     - 240 random steps of triggers, receive timeouts of either session (some
       timed to land near an order's pass, start or FCS), reopening,
       switches, halt clears and host fills and closes on a fixed seed:
       frames of each port in start order, every passed order sent or purged
       exactly once with one report, and the model's own checks (open
       quantity against the table, limits) clean
   * - resolution, both FCS layouts
     - the resolution cases run with templates of 74 and 78 bytes, so the
       first FCS byte is once in the Terminate block (*c* = *e* - 1) and once
       in the block before it (*c* = *e* - 2)

Coinciding feed line cases
~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder model decides on a range that a packet opens only once no finding
of that packet can fall in its compare cycle *h* + 2. That is the case when a
payload beat of cycle *h* + 2 is in, when the packet ends, or when the front
end reaches cycle *h*. A finding in *h* + 1 has then set the fault, so the
packet is a gap (fault and ``EvSeqGap`` in *h* + 3). A finding in *h* + 2
keeps the range shut, with no ``EvRangeOpen`` and no ``CNT_OPENED``, and a
later finding closes the opened range with cause 7.

A packet is classified as a fill against the range as the history gives it
for cycle *h* + 2. The model applies a held capture's verdict as soon as the
verdict is known, which for a verdict moved on the broadcast can be before
its cycle, and the current state would then show the range closed too early.

When a range fault of another cause, or a link loss, closes a range in its
deadline cycle *o* + *W*, the model adds the deadline's ``EvRangeFault`` to
that cycle. The event order then drops it and counts it in
``CNT_EVENT_DROPS``, or sends it beside a link loss. The model keeps the port
counters of port 2 only, so the self-test checks the count there.

.. list-table:: Self-tests of the coinciding cases
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_deadline_meets_gap``
     - port 2, a second gap placed so that its fault reaches the pins in
       *o* + *W*: cause 2 sent in *o* + *W*, one event dropped and counted,
       one fault event, the range closed in *o* + *W*
   * - ``test_malformed_opener``
     - port 0, an opening packet found malformed in *h* + 1 (gap, three fault
       events with its bad verdict), in *h* + 2 (no range, ``EvMalformed``
       only before the bad verdict) and in *h* + 3 (range open in *h* + 3 and
       cause 7 in *h* + 4)
   * - ``test_held_close_in_fill``
     - port 2, the done of the in-order packet behind the opener removed and
       a bad done placed in the cycle *x* of the fill packet's first record:
       that record leaves, the second is dropped, cause 6 in *x* + 1 and no
       ``EvRangeFilled``

All three failed on the model before these rules and pass on it now. Two
coinciding cases are still not followed. A fault clear that the back end has
not judged when the packet is classified is taken as not yet made, because
the model classifies the packet before it receives host writes up to cycle
*h* + 1. The early verdict also restores the expected number before its
cycle, so a packet that starts between the model's knowledge of the verdict
and the verdict itself takes the restored number, where the design takes the
one before. After the held close in the fill packet the model therefore finds
a gap in the next packet in sequence, which the design decodes in order.
