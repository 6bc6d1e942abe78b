Design review
=============

The plan was reviewed against the requirements in one round before design
work. Each finding below came with a failing case worked through the plan,
and each was fixed in the plan before the RTL was written. A second review
of the plan added SR-1 to SR-5, and a review of the design added CR-1 to
CR-4, each fixed in the specification and the RTL. A later review of the
design added the RR findings, a further review of the design added CR-5 to
CR-10, the review of the change to the filter engine added the FR findings,
the review of trimmed session segments added the TR findings, and the review
of the plan of feed lines A and B added the AB findings, and the review of
the plan of the second order port with session failover added the FO
findings. The last
column names the test or run that would fail on the old behaviour. A bare
name is a test of ``make tb-test``, and the others name their make target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A short futures frame ends and its verdict is broadcast about 20
       cycles before the order entry and the filter observation capture its
       frame ID. Both wait for a broadcast that has gone, so a good order is
       poisoned and the observation later takes the verdict of the frame that
       reuses the ID.
     - high
     - Per-port verdict scoreboard of the 16 frame IDs, read at capture and
       followed afterwards. A Start that reuses an ID resolves a pending
       holder as bad.
     - ``test-order-tx`` tests ``dr1_capture`` and ``bad_verdict_timing``
   * - DR-2
     - With port 1 at full rate of 1,518-byte frames, orders depended on every
       open frame that had touched the index, so about 80% left poisoned.
     - high
     - An order depends only on the trigger frames of its decision cycle, at
       most one per port. A bad verdict on any other frame faults its channel.
     - ``review_dr2_other_frame``, ``test-order-tx`` test ``dr2_trigger_frames``
   * - DR-3
     - An order whose FCS must wait for a long trigger frame had to be
       suppressed. In a 1,496-byte frame of 45 messages, 37 triggers were
       lost.
     - high
     - Zero pad beats after the template until every trigger verdict is in,
       then the FCS, inverted on a bad verdict or a verdict still missing at
       the maximum frame length.
     - ``test-order-tx`` tests ``dr3_late_verdict`` and ``pad_lengths``
   * - DR-4
     - A size field after the price ends in the price block or the next one
       depending on alignment, so latency was L or L + 1.
     - high
     - The record leaves in the block after the price block. Templates whose
       key fields end more than 8 bytes after the price, or whose price ends
       before message byte 10, are rejected.
     - ``test-feed-decoder`` test ``templates``, ``feed_align``
   * - DR-5
     - The first futures message of the day sets only the bid. The filter
       observes a mid against an empty ask and the basis jumps by about 2,000
       ticks.
     - high
     - Observations only when the book is two-sided and uncrossed after the
       update, and the interval runs from the last observation taken.
     - ``review_dr5_one_sided``
   * - DR-6
     - 128 responses in one segment overflow a 64-entry response queue before
       the segment's verdict, trading halts and a fill is lost.
     - high
     - 256-entry response queue, halt on full kept as a backstop.
     - ``review_dr6_response_queue``
   * - DR-7
     - With a gain of 1/32 and observations 15 LSB above the level, a level
       held at the published 16 fractional bits never moves.
     - medium
     - Internal level with 32 more fractional bits, wide drift and covariance,
       one rounding at publication.
     - ``review_dr7_guard_bits``, ``make test-kalman`` (the DR-7 contract of
       each seed)
   * - DR-8
     - 4,096 constituents on one lane cannot all be placed in a 4,096-entry
       two-choice table, so about 200 IDs always miss.
     - high
     - Two banks of 1,024 buckets by 4 ways per lane, a load of one half.
     - ``test-index-est`` test ``dr8``
   * - DR-9
     - A bad frame's sequence field with bit 40 flipped is taken as a gap, and
       every later packet looks like a duplicate.
     - high
     - Committed and speculative expected sequence. A bad verdict restores the
       committed copy and faults the channel.
     - ``test-feed-decoder`` test ``verdict``
   * - DR-10
     - A 12-byte message of a type whose price lies at bytes 36 to 39 takes its
       price from the next message.
     - high
     - Each template has an extent, and a shorter message is malformed.
     - ``test-feed-decoder`` test ``malformed``
   * - DR-11
     - A resting order blocks the table entry of its ID modulo 64, so orders
       are refused with 63 entries free.
     - medium
     - Allocation from a free mask by priority encoder, and an order ID made
       of a counter and the entry number.
     - ``review_dr11_allocation``
   * - SR-1
     - During a cash gap the filter keeps observing the futures mid against a
       stale index term and learns the gap into the basis. After the reload
       the fair value is off by the lost move and the engine trades at once.
     - high
     - No observation while the contract's index or futures channel is
       faulted, and an observation waits for a good verdict on every frame
       open on any port at its trigger.
     - ``review_sr1_observation``
   * - SR-2
     - A second gap during a price reload leaves the fault set, so the host's
       clear also erases it and trading resumes with a stale price.
     - high
     - Fault count per channel. The clear carries the count read before the
       reload and is ignored if a fault was set since.
     - ``review_sr2_clear_count``, ``test-feed-decoder`` test ``faults``
   * - SR-3
     - A host reload write of a snapshot price overwrites a newer feed price
       written after the snapshot.
     - high
     - Reload epoch per lane and a tag per price row. A reload write leaves a
       row unchanged when the feed wrote it in the current epoch.
     - ``test-index-est`` tests ``reload`` and ``epoch_wrap``
   * - SR-4
     - Clearing a futures channel fault resumes trading on a book that missed
       the lost updates.
     - high
     - A futures channel fault empties both sides of its contracts after
       every record of the failed frame.
     - ``review_sr4_book_clear``
   * - SR-5
     - Loss of lock between frames raises no verdict and no fault, so trading
       continues on frozen prices.
     - high
     - Loss of lock or hi-BER faults every channel of the port.
     - ``review_sr5_link_loss``, ``test-feed-decoder`` test ``faults``
   * - CR-1
     - Link loss added one fault event per cycle, so an outage of 256 cycles
       left the 8-bit count where the host had read it. A clear with that
       count succeeded and trading resumed on prices that missed the outage.
     - high
     - An outage is one fault event, and a clear acknowledged while the link
       is down changes nothing.
     - ``review_cr1_link_loss_count``
   * - CR-2
     - The kill event waited for the first cycle without a refusal event, so
       a refusal in every cycle delayed it without limit.
     - medium
     - The kill event has an event input of its own and is on it in cycle
       *w* + 2 of the kill write's acknowledge *w*.
     - ``review_cr2_kill_bound``
   * - CR-3
     - A message found to run past the payload end after its record had
       triggered an order left the order with a good FCS, because the frame's
       FCS was good, and the filter took the observation of the same record.
     - high
     - The decoder flags the malformed frame, the flag joins the frame's
       verdict, and every verdict is broadcast four cycles after the MAC's own
       so that such flags arrive in time.
     - ``review_cr3_cut_message``
   * - CR-4
     - A decoder table write held the register bus until the decoder was
       idle, about one frame under full-rate traffic, and a kill write behind
       it waited as long.
     - high
     - Every decoder access is acknowledged at once. Table writes wait in a
       one-entry buffer for an idle decoder cycle.
     - ``review_cr4_write_bound``
   * - RR-1
     - A port-0 frame with a bad FCS and a corrupted index price ends 12
       cycles after a futures trigger on the same index. Its fault rises
       after the decision and its verdict is out before the observation's
       capture, so the observation's wait set missed it and the filter learnt
       the bad price into the basis.
     - high
     - The decision unit passes the pending frames of every port in its
       decision cycle with the observation. At capture a frame of that set
       already resolved bad discards it, and those still pending are waited
       for.
     - ``review_rr1_observation_window``
   * - RR-2
     - Every Start block took a new frame ID, so a Start followed by a Start
       used up an ID in one block. A port-1 trigger frame with a bad FCS was
       followed by 16 Start blocks and a good frame that reused its ID before
       the order's capture, and the order took the good verdict of the new
       frame.
     - medium
     - A frame claims its ID only when its length passes 40 bytes, and a
       shorter frame, which can carry no payload, leaves the ID to the next
       frame. Its ``done`` is dropped when the next frame starts within four
       cycles of its own verdict. The next frame of an ID then starts at
       least 109 cycles after the next Start block, after every capture.
     - ``review_rr2_id_reuse``
   * - RR-3
     - The documents gave two rules for the cycle from which decisions see a
       new basis, one of which let a decision during an update use a
       half-updated level.
     - medium
     - One rule in the specification: the snapshot changes only at the edge
       that ends the write cycle *u* of an update or an initialization of its
       own contract, checked by an assertion per contract.
     - ``review_rr3_snapshot_cycle``
   * - RR-4
     - With port 2 idle, the ``HOST_SEND`` of a 256-byte host frame is
       acknowledged in cycle *a*, and an order passes the risk gate in
       *a* + 1. The queue is empty and ``order_i`` is low in *a* + 1, so the
       host frame starts, and the order's start block leaves 34 cycles late
       although the port was idle when the order was decided.
     - medium
     - The transmitter takes the decision unit's request valid as a
       look-ahead, and a host frame does not start while a request is in the
       risk gate, passed or refused. An order requested before a host
       frame's start block is never delayed by it, and the wait behind an
       earlier host frame is counted from the request, at most 32 cycles.
     - ``test-order-tx`` tests ``host_request_sweep`` and
       ``host_order_wait``, ``review_rr4_host_start``
   * - RR-5
     - The venue sends a 40-byte fill for a template of extent 44. The
       decoder finds the response stream malformed and the segment bad, the
       session returns its receive pointer, and the venue sends the segment
       again, without end. Nothing halts trading, the responses behind it are
       never applied, and orders pass until all 64 order table entries are
       busy.
     - medium
     - The decoder reports every response it drops for good (a malformed
       response stream, a stopped stream) to the session with the segment's
       frame ID and the cause. The session halts trading at that segment's
       verdict and logs the halt with the cause.
     - ``session_malformed``, ``review_rr5_malformed_loop``
   * - RR-6
     - ``tx_block_o`` of every port is all zeros in reset, an invalid sync
       header, so a reset of 16 cycles or more makes the link partner's
       receive PCS lose block lock.
     - low
     - The transmit output registers reset to an unscrambled idle block, a
       control block with sync header 2'b01, and keep it in the first cycle
       after reset.
     - ``test-order-tx`` test ``reset_idle``, ``review_rr6_reset_idle``
   * - CR-5
     - The host's ``RELEASE`` named an order table entry. A release written
       after a done had closed the order and a new order had taken the
       entry released the new order's open quantity, and the position
       limit then let through orders beyond it.
     - high
     - The release names the client order ID (``RELEASE_LO``,
       ``RELEASE_HI``) and acts only when the entry's stored order counter
       matches. A mismatch changes nothing, is counted in
       ``RELEASE_MISMATCH`` and sends ``EvReleaseMismatch``.
     - ``review_cr5_release_reused_entry``
   * - CR-6
     - The 16-bit reload epoch wraps. A price row that the feed had not
       written for 65,535 increments matched the epoch again, its reload
       was skipped and the index kept the old price.
     - medium
     - A fresh flag per price row, set by a feed update, cleared by a plain
       price write and cleared for the whole lane by an epoch increment,
       decides the skip. The epoch and tags only read back.
     - ``review_cr6_epoch_wrap``, ``test-index-est`` test ``epoch_wrap``
   * - CR-7
     - A weight write waits for its lane's write buffer, which drains only
       in a cycle without a read of that index's weights, and the register
       bus and a kill write behind it wait with it. No bound was stated.
     - medium
     - The feed decoder's price spacing leaves a lane at least one cycle
       without a feed update in every four, which bounds the drain and the
       entry. The bounds of every estimator command and of a kill behind
       them are now specified and checked.
     - ``review_cr7_weight_write_bound``, ``test-index-est`` test
       ``weight_bound``
   * - CR-8
     - A segment whose ``done`` never reaches the broadcast keeps its
       response capture held, and the next segment stops the response stream
       (cause 7). No test reached this guard, and the C model reported an
       error there, so a fault in the halt, its event, ``RESP_STATE`` or
       ``RESP_RESET`` on that path would have gone unseen.
     - low
     - The model follows the stopped stream with the specification's cycles.
       A proof shows that port traffic and host writes never reach the
       stopped stream, so the guard stays as a defence. Since a pointer write
       that drops a segment gives its held capture a bad verdict, the test
       that takes one ``done`` of port 2 off the broadcast checks that
       release and no longer reaches the stop.
     - ``review_cr8_stopped_responses`` (release only), ``make formal``
       (``resp_reach``)
   * - CR-9
     - The testbench did not give ``m_axis_tready`` to the C model, and the
       model let a record start during the clearing. Drops and refusals for
       report room behind a stalled stream were not predicted, so the tests
       that compare records kept ``tready`` high and no test reached a
       record dropped while ``tready`` was low.
     - medium
     - The testbench gives ``tready`` of every cycle to the model, whose
       queues, drop counts and report room follow it, and the model starts
       no record before ``ready``.
     - ``review_cr9_stream_backpressure``, ``session_full_queue``, every
       session and filter test at a random ``tready`` rate, ``make
       model-test``
   * - CR-10
     - The latest path of synthesis ran from the register bus address
       through the risk gate's write decode into the position registers,
       with 13 ps to spare.
     - medium
     - The risk gate decodes a write in the request's first cycle and acts
       on the registered decode in the acknowledge cycle, and a position
       write also registers its contract as a one-hot select, so every write
       keeps its cycle and the kill bound is unchanged.
     - ``make synth``, ``review_cr2_kill_bound``, ``trading_risk_limits``
   * - FR-1
     - Long frames arrive back to back, and each frame's observation of a
       contract is taken about 30 cycles after the verdict of the one
       before and waits about 160 cycles for its own. With one slot per
       contract the newest observation is almost always waiting when the
       engine comes to the contract, so its basis never updates.
     - high
     - Two slots per contract. The ready slot holds the newest observation
       whose verdicts are all good, and only it can be scheduled. The
       pending slot holds the newest one still waiting.
     - ``review_fr1_ready_slot``
   * - FR-2
     - Observations of one contract 100 ns apart replace each other while
       the engine is busy, and the update 1.3 us after the last applied one
       uses an interval of 100 ns, so drift and process noise are
       undercounted 13 times.
     - high
     - The interval runs from the stamp of the observation applied by the
       contract's last completed update.
     - ``review_fr2_coalesced_interval``
   * - FR-3
     - A host initialization 20 cycles into an update of the same contract
       is overwritten by the update's write-back, and a read of the state
       over 15 bus reads that spans a write-back is torn.
     - medium
     - An initialization cancels the write-back of an update in progress on
       its contract. A capture command copies the whole state in one cycle.
     - ``review_fr3_init_read``
   * - FR-4
     - A cash price with a bad FCS moves the index term, and good futures
       frames observe the mid against it before and after its verdict, so
       the basis absorbs the error and fair value is off once the host has
       reloaded the price.
     - high
     - An observation waits for the verdicts of every frame pending at its
       decision, and none is taken while a fault blocks the contract.
     - ``review_fr4_bad_cash``

Trimmed session segments
------------------------

The order session admits a segment that starts below the receive pointer and
ends above it. The feed decoder drops the segment's bytes below the pointer
and takes the rest into the response stream with the cycles of an in-order
segment. The same change made the stream stop when a segment is open across
the bad verdict of the segment before it, and placed the stream's
``EvMalformed`` among the decoder's other events. The change was reviewed
against the requirements and the plan, from the specification text alone: the
order session, header parser, feed decoder and event log sections, the
session register table and the interface section. No RTL, testbench or model
was read, and nothing was run. The last column names a test that checks the
case, where one exists.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - A segment 100 bytes ahead of the pointer is not admitted. The
       parser's admission text no longer said that such a segment has no
       payload, and payload marking covers every accepted frame. A parser
       built to the text would have passed the segment's bytes to the
       response stream as the bytes after the pointer.
     - low, text
     - Admission and payload marking state that only an admitted segment
       with bytes at or above the pointer has payload beats.
     - ``review_tr1_segment_ahead``
   * - TR-2
     - With the pointer at 1,000, a segment from 900 to 1,199 has a bad FCS.
       The decoder text returned the pointer and the stream to the
       segment's first byte (900), while the session returns them to 1,000.
     - low, text
     - The decoder text names the first byte that the segment added.
     - ``session_trim_bad_fcs``, ``session_trim_behind_bad``
   * - TR-3
     - The decoder dropped the rest of a segment whose first payload beat
       came no later than one cycle after a bad verdict applied in *v*, and
       then applied that segment's verdict as usual. A good verdict moved
       the pointer past bytes that the stream never took, with no lost
       response and no halt. The text relied on a session rule that the
       session section does not have. From the ports the next first payload
       beat is at *v* + 3 or later, so only a ``done`` moved by the
       testbench reaches the case.
     - low, guard
     - A segment whose first payload beat is at *v* + 1 or earlier and whose
       ending beat is after *v* stops the stream as a missing verdict does,
       with lost cause 7, so the session halts. The decoder section gives
       the *v* + 3 bound.
     - ``session_held_verdict``
   * - TR-4
     - The known issues still said that overlapping segments are not
       trimmed. The capture check advanced its pointer only for a segment
       at the pointer, so with a capture, a good segment from 900 to 1,199
       against a pointer of 1,000 fails the acknowledgment check of every
       later order.
     - low, text
     - The known issue is removed and the segment test reworded. The
       capture check advances to *seq* + *L* + *F* for every good segment
       that covers the pointer.
     - ``session_trim_ack`` with ``make tb-pcap-check``
   * - TR-5
     - While a 1,200-byte segment arrives, the host disables the session
       and writes ``RCV_PTR``. The session drops the segment, but the parser
       keeps passing its payload and ``STATUS.pending`` falls. A
       ``RESP_RESET`` written next lands inside the segment, so the rest is
       decoded from a false message boundary and committed at the segment's
       good verdict, and the venue's next segment is decoded from that
       state. An in-order segment behaves the same, also before the change.
     - medium
     - A taken ``RCV_PTR`` write that drops an admitted segment names it on
       the session's ``drop_o``. The decoder takes no later beat of that
       segment and applies its capture, or its held capture, as bad, so
       nothing of it is committed.
     - ``session_pointer_write``
   * - TR-6
     - A segment can complete a response begun in the segment before it, so
       a 1,460-byte payload holds up to 133 responses of 11 bytes (183 of
       8 bytes). The risk gate's queue sizing states 132 (182). This figure
       predates the change.
     - low, figure
     - The figures are 133 and 183, with margins of 123 and 73. The
       queue sizing now counts the 1,464-byte payload of a 1,522-byte frame,
       134 responses with a margin of 122.
     - ``review_tr6_segment_responses`` (133 in a 1,460-byte payload, and
       134 in the 1,464 payload bytes of a 1,522-byte frame)
   * - TR-7
     - A segment B whose first payload beat comes one cycle after the bad
       verdict of A, applied in *v*, was classified against A's end. The
       decoder decodes B from the committed state of before A, and B's good
       verdict commits the pointer past A's bytes, which nothing applied.
       There is no lost response and no halt. The stop for this cycle was
       taken out because a proof environment allows it, although the ports
       never give it.
     - low, guard
     - The stop covers a first payload beat at *v* + 1 again. The proof of
       the response stream assumes no payload start in the cycle after a
       verdict, which the *v* + 3 bound argues and no proof shows.
     - ``session_held_verdict_edge`` (the verdict one cycle before the
       first payload beat)

These cases were worked through the text and showed no fault. A sequence
number wrap (a segment from 0xFFFF_FFF0 against a pointer of 0x10) gives the
same kind in the parser and the session, because *L* + *F* never reaches
2^31, and a segment exactly 2^31 below is a duplicate in both. A trim of
several beats, one that ends on a beat boundary, and one at any lane are
defined by payload byte number. A segment whose only new number is its FIN
passes no payload, moves the pointer by one and halts at a good verdict, and
a trim beyond the FIN is a duplicate. RST or SYN over a trimmed range is a
reset and is not admitted. A trimmed segment after a bad one is classified
against the restored pointer, because the verdict comes at least three cycles
before the next decision. This also holds for two trimmed segments in a row
whose frames carry bytes after the IPv4 datagram. A message that straddles
the trim point continues from the stream state and takes the frame ID of the
segment that holds its last byte. A ``RESP_RESET`` in the first payload
cycle of a trimmed segment, and a halt set at the edge that ends its decision
cycle, have defined outcomes. A malformed response in a trimmed segment marks
it, and its bad verdict returns the pointer to its first new byte and halts.
Trimming adds no response to a segment, so the response queue sizing is
unchanged. A 33rd frame group cannot occur with 1,522-byte frames. The
queue drains one response a cycle while two groups wait, and the frames that
open groups are at least 8 cycles apart, so 33 groups need a backlog of
about 250 responses. Behind one frame the backlog exceeds that frame's own
responses, at most 134 at that length, by only a few. This was argued, not
proved. The stream's ``EvMalformed`` can never share a cycle with another
decoder event from port traffic.

Feed lines A and B with gap fill
--------------------------------

The plan of feed lines A and B with gap fill was reviewed against the
requirements before its RTL was written, with cases worked through the plan's
text. Each finding below came with a failing case, and each was fixed in the
plan. The last column names the test of ``make test`` that checks the case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AB-1
     - Range [100, 109] is open on channel 3, and the host answers the range
       event by loading *E* = 120 about 2,000 cycles later. The plan closed
       the range without a fault, the inhibit lifted, and index 0 traded on
       prices from before the gap while messages 100 to 109 never reached
       the estimator.
     - high
     - A range ends without a fault only when it is filled. A sequence load
       of a channel with an open range faults the channel (cause 5).
     - ``review_ab1_seq_load`` (sequence load while a range is open, then a
       trigger on the channel's index gives no order until the host clears
       the fault)
   * - AB-2
     - A fill of row Y with number 109 is refused because Y holds number 113
       at price 1,010. A host weight or price write of Y one cycle later took
       the refused fill's price 1,005 by forwarding, and the accumulators
       stayed off by 5 times the weight for good.
     - high
     - Forwarding between back-to-back operations on one row carries the
       row's price and number after the earlier operation, as written or as
       kept, and never the fields of the earlier record.
     - ``review_ab2_refused_forward`` (a refused fill followed one to three
       cycles later by a host price write and a weight write of the same
       row, with the index compared against a full recomputation)
   * - AB-3
     - (a) The host writes Y = 1,010 while a range is open, the row's number
       becomes 0, and the late fill of message 104 overwrites it with 1,005.
       (b) After a venue restart and a sequence load to 1, a book side still
       holds number 3,200,000, so the fill of message 903 is refused and the
       ask stays stale.
     - medium
     - A host price write stores a sequence number that the host gives with
       the price. A number stored before the channel's last sequence load
       compares as older than any record after it, by the load count stored
       beside each number. A book side emptied by a fault forgets its
       number.
     - ``review_ab3_host_price`` (host price write with a number while a
       range is open, then the fill is refused), ``review_ab3_load_lower``
       (sequence load to a lower number, then a gap whose fill is applied
       to a row and a book side written before the load)
   * - AB-4
     - Cash channel 3's range stays open for 15,625 cycles. Twenty book
       updates of contract 0 take filter observations against an index 4
       ticks low, and the basis absorbs the bias.
     - medium
     - One blocked state per channel, set by a fault or an open range, gates
       both the decision's fires and the filter's observations.
     - ``review_ab4_filter`` (no observation while the range is open, and
       the filter state compared with the model after the fill)
   * - AB-5
     - A bit error hits the trailing copy of packet 90 on line B, which is
       skipped whole. Its bad verdict faulted the channel and closed the open
       range, so the good copy of packet 100 on line B, which would have
       filled it, was skipped. About half of all line errors fall on such
       trailing copies.
     - medium
     - A bad verdict on a packet that delivered no record and changed no
       sequence state is counted for its line (``CNT_SKIPPED_BAD``) and
       changes nothing else.
     - ``review_ab5_skipped_bad`` (bad FCS on a trailing copy skipped whole
       while a range is open, then the fill closes the range with no fault)

Second order port and session failover
---------------------------------------

The plan of the second order port with session failover was reviewed against
the requirements before its RTL was written, with cases worked through the
plan's text. Each finding below came with a failing case, and each was fixed
in the plan. The last column names the test of ``make test`` that checks the
case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FO-1
     - After a planned switch, session 0 still receives fills while session 1
       receives the responses to new orders, both as segments of 11-byte
       responses. That is about 1.45 responses per cycle against one queue
       written and drained once per cycle, so port 3's skid overflowed within
       about nine cycles, and interleaved frames used up the 32 frame groups
       after about 32 pending responses. A response was lost and the
       queue-full halt was set.
     - high
     - One 256-entry response queue per order port, each with its own frame
       groups and verdict input, and an apply stage that takes one response
       from each queue per cycle. The order table takes two updates per
       cycle (of different entries), and both may change one contract's
       totals in the same cycle.
     - ``review_fo1`` (both order ports receiving back-to-back minimum-length
       responses at full rate, nothing lost, positions equal to the model)
   * - FO-2
     - Orphan O (buy 10) filled at the venue while session 1 traded. The host
       read position 0, session 1's order N (buy 5) filled to 5, and the host
       then wrote position 10 and released O. The engine held 10 against a
       true 15, and a later buy of 10 passed a limit of 20 with a true
       position of 25.
     - high
     - Host fill and host close by client order ID, which go through the
       response apply stage at one edge and in order with the venue's
       responses.
     - ``review_fo2`` (an orphan resolved by a host fill while the other
       session's fills of the same contract arrive in the cycles around it,
       then an order at the limit), ``fo_host_close``
   * - FO-3
     - With failover disabled and session 1 unused, a 10 us loss of port 2's
       link put session 0 down, orphaned its three resting orders and dropped
       their later fills, which release 1.1 applied after the host cleared
       the halt.
     - high
     - With failover disabled a failure only sets the release session halt,
       and the loss of port 2's link is never a session failure, so every
       release test passes unchanged.
     - the whole release list of ``make test`` with failover disabled,
       ``review_fo3`` (port 2 link loss with resting orders whose fills arrive
       afterwards)
   * - FO-4
     - Port 2 lost its link and session 1 became active, but every futures
       channel was faulted and the books were empty, so nothing could trade
       on port 3 until the host cleared the faults. Port 3 carries no market
       data.
     - high
     - The loss of port 2's link keeps its release behaviour and is no
       session failure. The loss of port 3's link is a failure of session 1.
     - ``review_fo4`` (port 2 link loss with session 1 standby, no
       failover; port 3 link loss with session 1 active, failover to
       session 0)
   * - FO-5
     - After a planned switch, orders B and C were queued on port 2 behind a
       padding order. Session 0, now standby, was reset by the venue, and B
       and C then started on its port with a good FCS and stayed open
       without being orphans.
     - low
     - A session's orders are resolved whenever it goes down, whether it is
       active or standby.
     - ``review_fo5`` (failure of the standby with orders still queued on its
       port)
   * - FO-6
     - An order whose start block was encoded in cycle *d* and reached the
       pins in *d* + 1 was neither purged (it had started) nor poisoned (its
       start block had not left by *d*), and left with a good FCS on the down
       port.
     - low
     - The boundary is the cycle in which the start block is encoded. An
       order encoded at or before *d* is poisoned, and one encoded later is
       purged.
     - ``review_fo6`` (failures at every offset from *d* - 3 to *d* + 3 of an
       order's start block encoding), ``test-order-tx`` test
       ``fo6_offsets``
