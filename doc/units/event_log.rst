Event log and report stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lpt_event_log`` collects event records from the units, order reports and
host frame reports from both transmitters, response records from both
response queues of the risk gate and segment records from both order
sessions, and sends them to the host on the AXI4-Stream master. Events wait in
one queue. Every other kind of record has one queue per session (session 0 on
port 2, session 1 on port 3), because both sessions can present a record of
the same kind in one cycle:

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - When full
   * - order reports
     - ``ReportDepth`` (32) each
     - never full in normal operation, because the risk gate keeps room
   * - host frame reports
     - ``HostDepth`` (8) each
     - the report is dropped and counted
   * - response records
     - ``RespDepth`` (32) each
     - the record is dropped and counted, the response is still applied
   * - segment records
     - ``SegDepth`` (16) each
     - the record is dropped and counted
   * - events
     - ``EventDepth`` (16)
     - the event is dropped and counted

Between records the stream takes the kinds in the order of the table, order
reports first and events last, and the two queues of one kind in turn (see
stream timing). Every
record is a whole number of 64-bit beats,
``tkeep`` is always 8'hFF and ``tlast`` marks the last beat of a record.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``event_i[i]``
     - in
     - ``event_t``, ``NumEventSources`` (17)
     - event of input *i*, taken when ``valid`` is set
   * - ``report_i[s]``
     - in
     - ``order_rpt_t``, 2
     - order report of the transmitter of session *s*, taken when
       ``order.req.valid`` is set
   * - ``report_room_o``
     - out
     - 1
     - both report queues have at least ``ReportMargin`` (8) free entries
   * - ``host_rpt_i[s]``
     - in
     - ``host_rpt_t``, 2
     - host frame report of the transmitter of session *s*, taken when
       ``valid`` is set
   * - ``resp_rec_i[s]``
     - in
     - ``resp_rec_t``, 2
     - response record of the risk gate's response queue *s*, taken when
       ``valid`` is set
   * - ``seg_rpt_i[s]``
     - in
     - ``seg_rpt_t``, 2
     - segment record of order session *s*, taken when ``valid`` is set
   * - ``tod_i``
     - in
     - ``tod_t``
     - time of day, used to stamp events
   * - ``m_axis_*``
     - out/in
     - AXI4-Stream
     - ``tvalid``, ``tready``, 64-bit ``tdata``, ``tkeep``, ``tlast``
   * - ``irq_o``
     - out
     - 1
     - interrupt, a level from a register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0xD

Event inputs
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Input
     - Unit
     - ``source``
   * - 0 to 2
     - receive PCS of ports 0 to 2
     - 0 to 2
   * - 3 to 5
     - feed decoders of ports 0 to 2
     - 3 to 5
   * - 6 and 7
     - instrument lookup of lanes 0 and 1
     - 6 and 7
   * - 8
     - risk gate
     - 8
   * - 9
     - order transmitter of port 2
     - 9
   * - 10
     - order session 0
     - 10
   * - 11
     - risk gate alerts (kill, release mismatch, response queue full)
     - 8
   * - 12
     - receive PCS of port 3
     - 12
   * - 13
     - response decoder of port 3
     - 13
   * - 14
     - order session 1
     - 14
   * - 15
     - order transmitter of port 3
     - 15
   * - 16
     - failover unit
     - 16

Events
^^^^^^

Every input can present one event in any cycle, and any number of inputs can
present one in the same cycle. An event presented in cycle *e* is stamped with
``tod_i`` of cycle *e*. The events of cycle *e* are placed in the queue at the
edge that ends cycle *e* + 1, in increasing input number. With *L* the event
queue level in cycle *e* + 1, the first ``EventDepth`` - *L* of them are
accepted and the rest are dropped. An entry that leaves the queue in cycle
*e* + 1 does not make room for them. Each dropped event adds one to
``EVENT_DROPS`` and sets ``IRQ_STATUS.event_overflow``. Events leave the queue
in the order in which they were placed.

The log keeps ``code``, ``source`` and ``data`` as the input presents them.
It has no list of codes and filters none, so a code is queued, dropped and
read out like any other. The codes that the units send are listed below, and
each unit's section gives the meaning of ``data``.

.. list-table:: Event codes
   :header-rows: 1

   * - Code
     - Name
     - Unit
   * - 0x01, 0x02, 0x03
     - ``EvLinkDown``, ``EvLinkUp``, ``EvHiBer``
     - receive PCS
   * - 0x10, 0x11, 0x12
     - ``EvSeqGap``, ``EvMalformed``, ``EvBadVerdict``
     - feed decoder
   * - 0x14, 0x15, 0x16
     - ``EvRangeOpen``, ``EvRangeFilled``, ``EvRangeFault``
     - feed decoder, with a fill window set
   * - 0x21
     - ``EvTableError``
     - instrument lookup
   * - 0x30
     - ``EvRiskRefuse``
     - risk gate
   * - 0x31, 0x32, 0x33
     - ``EvKill``, ``EvRespQueueFull``, ``EvReleaseMismatch``
     - risk gate alerts
   * - 0x40
     - ``EvOrderPoisoned``
     - order transmitter
   * - 0x50, 0x51
     - ``EvSegment``, ``EvSessionHalt``
     - order session
   * - 0x52, 0x53, 0x54
     - ``EvSessionDown``, ``EvFailover``, ``EvNoStandby``
     - failover unit
   * - 0x55, 0x56, 0x57
     - ``EvHostSwitch``, ``EvSwitchRefused``, ``EvSessionStandby``
     - failover unit

The PCS of port 3 sends the codes of the other PCS instances, and the response
decoder sends ``EvMalformed``.

Order reports
^^^^^^^^^^^^^

A report presented on ``report_i[s]`` in cycle *c* is placed in report queue
*s* at the edge that ends cycle *c* when the level of that queue in cycle *c*
is below ``ReportDepth``. Otherwise it is dropped, which adds one to
``REPORT_DROPS`` (two when both queues drop in one cycle) and sets
``IRQ_STATUS.report_overflow``.

``report_room_o`` in cycle *n* is high exactly when the level of each report
queue in cycle *n* is at most ``ReportDepth`` - ``ReportMargin`` (24). The
risk gate passes an order only while ``report_room_o`` is high. The orders that the risk gate has passed and whose
reports have not yet reached their queue (in the risk gate, the transmitters'
order queues and the frames being sent) must never be more than
``ReportMargin``, so a report is never dropped in normal operation. Both
queues are checked because the orders that a failover leaves on the old port
are reported there while the new port takes new orders.

Host frame reports, response records and segment records
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A host frame report, response record or segment record presented on input
*s* in cycle *c* is placed in queue *s* of its kind at the edge that ends cycle
*c* when that queue's level in cycle *c* is below its depth. Otherwise it is
dropped, which adds one to the drop counter of its kind (``HOST_DROPS``,
``RESP_DROPS`` or ``SEG_DROPS``) and sets the overflow bit of its kind in
``IRQ_STATUS``. When both queues of a kind drop in one cycle, the counter
advances by two. A dropped response record does not hold back the response,
which the risk gate has applied already. Each input takes at most one record
per cycle, so the risk gate can give two response records in one cycle, one
on each input.

Record formats
^^^^^^^^^^^^^^

Beat *k* of a record is the *k*-th beat with ``tvalid`` and ``tready`` both
high, counted from 0. Bits not listed are zero. Multi-byte fields are
little-endian in ``tdata``, so bit 0 of a field lies at its lowest listed bit.
Byte 0 of every record is the record type.

.. list-table:: Event record, type 0x01, 3 beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - record type 0x01
   * - 0
     - 12:8
     - input number *i*
   * - 0
     - 23:16
     - ``code``
   * - 0
     - 31:24
     - ``source``
   * - 0
     - 63:32
     - stamp nanoseconds
   * - 1
     - 47:0
     - stamp seconds
   * - 2
     - 47:0
     - ``data``

.. list-table:: Order report, type 0x02, 14 beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field of ``order_rpt_t``
   * - 0
     - 7:0
     - record type 0x02
   * - 0
     - 10:8
     - ``order.req.contract``
   * - 0
     - 11
     - ``order.req.side`` (0 buy, 1 sell)
   * - 0
     - 14:12
     - ``order.req.index``
   * - 0
     - 15
     - ``fcs_inverted``
   * - 0
     - 21:16
     - ``order.entry``
   * - 0
     - 23:22
     - ``order.req.trig_port``
   * - 0
     - 31:24
     - ``pad_beats``
   * - 0
     - 63:32
     - ``tcp_seq``
   * - 1
     - 63:0
     - ``order.order_id``
   * - 2
     - 31:0
     - ``order.req.price``
   * - 2
     - 63:32
     - ``order.req.qty``
   * - 3
     - 31:0
     - ``tx_stamp.ns``
   * - 3
     - 63:32
     - ``order.req.trig[0].stamp.ns``
   * - 4
     - 31:0
     - ``order.req.trig[1].stamp.ns``
   * - 4
     - 63:32
     - ``order.req.trig[2].stamp.ns``
   * - 5
     - 47:0
     - ``tx_stamp.sec``
   * - 5
     - 49:48
     - ``resolve`` (``resolve_e``)
   * - 5
     - 50
     - session *s* of the report's queue, equal to ``order.session``
   * - 6, 7, 8
     - 47:0
     - ``order.req.trig[p].stamp.sec`` for *p* = 0, 1, 2
   * - 6, 7, 8
     - 51:48
     - ``order.req.trig[p].frame_id``
   * - 6, 7, 8
     - 52
     - ``order.req.trig[p].valid``
   * - 9
     - 63:0
     - ``order.req.index_term``, sign-extended from 48 bits
   * - 10
     - 63:0
     - ``order.req.basis``
   * - 11
     - 63:0
     - ``order.req.fair``
   * - 12
     - 31:0
     - ``order.req.book.bid_px``
   * - 12
     - 63:32
     - ``order.req.book.bid_sz``
   * - 13
     - 31:0
     - ``order.req.book.ask_px``
   * - 13
     - 63:32
     - ``order.req.book.ask_sz``

``order.req.valid`` is set in every report and is not carried. A report of an
order purged by a failure has ``resolve`` 1 and zero ``tx_stamp``,
``tcp_seq``, ``pad_beats`` and ``fcs_inverted``, as the transmitter gives it.

.. list-table:: Response record, type 0x03, 3 beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field of ``resp_rec_t``
   * - 0
     - 7:0
     - record type 0x03
   * - 0
     - 10:8
     - ``kind`` (``msg_kind_e``)
   * - 0
     - 15:12
     - ``frame_id``
   * - 0
     - 19:16
     - ``outcome`` (code of the risk gate section)
   * - 0
     - 20
     - session *s* of the record's queue, equal to ``session``
   * - 0
     - 21
     - ``not_applied``
   * - 0
     - 63:32
     - ``leaves``
   * - 1
     - 63:0
     - ``order_id``
   * - 2
     - 31:0
     - ``price``
   * - 2
     - 63:32
     - ``size``

.. list-table:: Segment record, type 0x04, 3 beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field of ``seg_rpt_t``
   * - 0
     - 7:0
     - record type 0x04
   * - 0
     - 10:8
     - ``kind`` (``seg_kind_e``)
   * - 0
     - 11
     - session *s* of the record's queue
   * - 0
     - 15:12
     - ``frame_id``
   * - 0
     - 23:16
     - ``flags``
   * - 0
     - 63:32
     - ``stamp.ns``
   * - 1
     - 31:0
     - ``seq``
   * - 1
     - 63:32
     - ``ack``
   * - 2
     - 47:0
     - ``stamp.sec``
   * - 2
     - 63:48
     - ``length``

.. list-table:: Host frame report, type 0x05, 3 beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field of ``host_rpt_t``
   * - 0
     - 7:0
     - record type 0x05
   * - 0
     - 8
     - ``patched``
   * - 0
     - 9
     - ``fcs_inverted``
   * - 0
     - 10
     - session *s* of the report's queue (the port 2 or port 3 transmitter)
   * - 0
     - 24:16
     - ``length``
   * - 0
     - 63:32
     - ``tx_stamp.ns``
   * - 1
     - 31:0
     - ``tcp_seq``
   * - 1
     - 63:32
     - ``tcp_ack``
   * - 2
     - 47:0
     - ``tx_stamp.sec``

The ``valid`` bit of each input is set in every stored record and is not
carried. Every field of release 1.1 keeps its beat and bits. The session,
``resolve`` and ``not_applied`` fields take bits that were zero in release
1.1, so no record gained a beat, and a record of session 0 with no failover
reads as in release 1.1. ``seg_rpt_t`` and ``host_rpt_t`` have no session
field, so their session bit comes from the queue.

Stream timing
^^^^^^^^^^^^^

The stream outputs come from one output register, which can load a beat in
every cycle in which ``tvalid`` is low or ``tready`` is high. A beat loaded in
cycle *n* is on the stream from cycle *n* + 1 and stays, unchanged, until its
handshake.

The order reports, host frame reports, response records and segment records
are kept in memories with one cycle of read latency. The head of such a queue
is read in the first cycle in which the queue is not empty and its head is not
yet read, and it can start from the next cycle. The head of the event queue
needs no read.

When no record is in progress in cycle *n*, ``CONTROL.stream_enable`` is set
and the output register can load, a record starts in cycle *n* by loading its
beat 0. A queue is empty in cycle *n* when its level in cycle *n* is 0, so a
record placed at the edge that ends cycle *n* counts from cycle *n* + 1. The
kind is the first of order reports, host frame reports, response records,
segment records and events that has a queue that is not empty.

Each kind of record except events has a turn bit, which names one of its two
queues and is 0 (session 0) after reset. In cycle *n* the queue that the turn
names is taken when it is not empty, and the other queue otherwise. The
oldest record of the taken queue starts if its head has been read, and
otherwise no record starts in cycle *n*, even when the head of the other
queue has been read. At the edge that ends the cycle in which the last beat
of a record of session *s* is loaded, the turn of its kind is set to 1 - *s*,
whether the queue of session 1 - *s* is empty or not. Nothing else changes a turn, so a record
of another kind, an event or a cycle in which no record starts leaves it as
it is.

The turn therefore names the session that did not send the last record of
the kind. For example, when both queues of a kind are empty and both sessions
present a record in one cycle, the record of the session that the turn names
leaves first, which is session 1 when the last record of the kind was of
session 0. The two queues of a kind share the stream fairly, and records of
one session keep their order. Records of different sessions do not keep the
order in which they were presented, and each record names its session.

The following beats of the record are loaded one per cycle in which the
output register can load. A record leaves its queue at the edge that ends the
cycle in which its last beat is loaded, and the next record can start in the
following cycle. Clearing ``stream_enable`` stops new records from starting
and lets the record in progress finish.

Interrupt
^^^^^^^^^

``irq_o`` in cycle *n* + 1 is the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``
bitwise ANDed in cycle *n*. ``event_pending`` is high while the event queue is
not empty, ``report_pending`` while either report queue is not empty, and
``record_pending`` while any of the four host frame report, response record
and segment record queues is not empty.
The overflow bits are sticky and are
cleared by writing one. A drop in the acknowledge cycle of that write keeps
its bit set.

Registers
^^^^^^^^^

Requests are acknowledged one cycle after ``valid`` rises (*a* = *r* + 1). A
read returns the state of cycle *r*, and a write changes its register at the
edge that ends cycle *a*. A write must have ``wstrb`` 4'hF. Writes to read-only
registers and fields are acknowledged and ignored. Writing ``clear_drops``
sets every drop counter to the number of drops of cycle *a*.

.. csv-table:: Event log registers (region 0xD)
   :file: ../regs/event_log.csv
   :header-rows: 1

Errors
^^^^^^

A write with a ``wstrb`` other than 4'hF, and an access to an offset not in
the table, are answered with ``err`` and change nothing. Full queues drop
their records as given above. The drop counters stop at 0xFFFFFFFF.

Reset
^^^^^

Reset empties every queue, clears the counters, the overflow bits and
``IRQ_ENABLE``, and sets ``stream_enable``. ``m_axis_tvalid`` and ``irq_o`` are
low during reset. ``report_room_o`` is low during reset and in the first cycle
after it is released, and high from the second. Records, events and reports
in flight when reset is asserted are lost.
