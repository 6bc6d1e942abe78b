Known issues
============

Each entry is a feature not built yet, a target not met or not measured, or a
weakness found by a test, a probe or by reasoning. No test in the suite fails
at present.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - layout
     - There is no ``make pnr`` yet, so no layout, no equivalence check of a
       routed netlist and no gate-level run has been done. Timing is the
       synthesis estimate of ``make synth`` only.

Verification not complete
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - line and branch coverage
     - ``make coverage`` measures the feed decoder only. The other units have
       no coverage figure, and the cover points of the test plans are not
       collected.
   * - formal depth
     - Only the lookup latency is proved unbounded. The risk limit proof
       reaches 13 steps, which holds three passed orders and a fill meeting an
       order in one cycle, but not an order checked after a fill has reached
       the totals, a busy order table or a full response queue. It holds
       responses and releases to entries 0 to 3. An induction proof of the
       limit did not finish. The FCS
       poisoning proof reaches 26 steps with the template and the host frame
       buffer at their reset contents. Host frame contents and patching are
       checked in simulation only.
   * - formal checkers in simulation
     - The concurrent forms of the proved properties (``dv/formal/*_props.sv``)
       are not bound into any simulation yet.
   * - report stream before ready
     - The C model does not hold the report stream until ``ready`` after a
       reset, as its reset section describes. Only record contents are
       compared, so no test would show a record sent before ``ready``.
   * - review tests on the old design
     - ``review_cr1_link_loss_count`` to ``review_cr4_write_bound`` and
       ``review_rr3_snapshot_cycle`` were not run on the design before their
       fixes, so that they fail there is argued in the test plan from the old
       rules and not shown.
   * - stopped response stream
     - No test reaches a response stream stopped by a missing verdict (cause
       7), and the C model reports an error in that case instead of following
       the halt.
   * - random host frame test
     - ``orders_host_random`` meets only 1 and 2 host frames with seeds 2 and
       3, below its own minimum of 3, so it fails on those seeds. CI runs seed
       1, which meets 5. The directed sweeps ``orders_host_sweep`` and
       ``review_rr4_host_start`` measure the wait bound.
   * - C model and stream backpressure
     - The top-level testbench does not pass ``m_axis_tready`` to the model,
       so tests that compare stream records keep ``tready`` high.
   * - order session coverage
     - The session tests use contract 0 only and do not reach a response lost
       at a 33rd frame group, a kill in the cycle of a response's judgment,
       the risk gate's check 2 for a session or queue-full halt that rises
       between a decision and its request, or a response record dropped while
       ``m_axis_tready`` is low. The model does not predict the session,
       response and parser counters or ``RESP_STATE``, so only the counters
       that the tests read are checked, against the tests' own counts.
   * - mutant draw
     - Some RTL files were not yet committed when the table was drawn, so the
       draw can be repeated only from the sources of that time. The control
       and data split of the draw is by pattern, not by a parser.
   * - transmitter mutants outside the table
     - A blind draw of 60 further one-line faults in the order transmitter left
       7 alive (comparisons ``<`` against ``<=`` and ``&&`` against ``||`` in
       the frame builder, checksum and encoder). They are not judged for
       equivalence.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - hi-BER figures
     - The receive PCS uses 97 invalid sync headers in 2 ms for 25GBASE-R, as
       IEEE 802.3 Clause 107 is understood. The figures could not be confirmed
       from a copy of the standard here.
   * - group filter size
     - The 64-entry group table of each parser is 4,416 bits of flip-flops,
       above the 4,096-bit limit for flip-flop arrays, because all entries are
       matched in parallel.
   * - index term in the order report
     - The report carries the index term saturated to 48 bits. Fair value and
       the decision use the exact 56-bit term.
   * - host release by entry
     - ``RELEASE`` names an entry, not an order ID, so a host release issued
       after a response has closed the order and the entry was reused
       releases the new order's quantity.
   * - decoder table writes
     - A deferred decoder command (template load or invalidate, type table
       write, sequence load) written while another one waits is refused with
       ``err``, so software must poll ``TMPL_STATUS.PENDING`` or repeat the
       write.
   * - response stream after a bad segment
     - The decoder returns its response stream to the last good segment on a
       bad verdict and relies on the session making every segment accepted
       behind a bad one bad too. If a segment's verdict is still missing when
       the next segment is captured, the stream stops until ``RESP_RESET``.
   * - timing margin
     - ``make synth`` meets 2.560 ns by 13 ps only, by the synthesis estimate
       of the layout. The latest path runs from the register bus address into
       the risk gate's position register (a host position write). A layout
       can part from the estimate by a few percent, and none has been run.
   * - reload epoch wrap
     - The 16-bit reload epoch wraps, so a row not written by the feed for
       65,535 or more reloads can have a reload write skipped.
   * - weight write buffer
     - A weight write waits while its lane's write buffer is full, and the
       buffer drains only in a cycle in which that index's weights are not
       read, so sustained traffic on the index delays the write until a gap.
   * - lookup seed change
     - A new seed needs both banks rewritten while the feed is stopped.
   * - transmitter programming
     - A change of the template, field offsets or checksum bases while an
       order is queued or being sent gives that order a wrong frame. Checksum
       fields before byte 16 (IPv4) or byte 32 (TCP) are not supported, for
       orders and host frames alike, and host frame bytes 0 to 7 are never
       patched.
   * - host frame between a trigger and its decision
     - A host frame that starts after an order's trigger but before its
       decision delays that order by up to the rest of the frame plus the
       gap, although the port was idle at the trigger. The wait is bounded
       from the decision, because holding host frames for every trigger in
       flight would starve them on a busy feed.
   * - malformed-looking corruption halts trading
     - The session cannot tell a segment corrupted on the line from a
       malformed one when the corruption makes a response too short, so such
       a segment halts trading until the host clears it.
   * - host frame starvation
     - A host frame starts only in a cycle with no order queued or arriving,
       so steady order traffic can hold it pending without limit. The host
       sees this as ``HOST_STATUS.pending``.
   * - one host frame buffer
     - There is one 256-byte buffer, and its registers refuse writes from the
       send command to the frame end, so the host cannot load the next frame
       while one is sent. Back-to-back host frames on the wire are possible
       only by resending the same buffer.
   * - host frame buffer reset
     - The 2,048 buffer bits are flip-flops with the asynchronous reset, so
       that a read after reset is defined. A buffer without reset would be
       smaller.
   * - kill event in a full event queue
     - The kill event is presented in a fixed cycle, but a full event queue
       drops it like any other event (counted in ``EVENT_DROPS``).
   * - response records at full response rate
     - A response record takes 3 stream beats, so responses applied faster
       than one per 3 cycles, or a stalled stream, fill the 32-entry record
       queue and drop records (counted in ``RESP_DROPS``). The responses are
       still applied.
   * - frame groups of the response queue
     - The response queue follows at most 32 frames with queued responses. A
       response of a 33rd frame is lost and halts trading like a full queue.
   * - report room margin
     - The report queue keeps 8 entries for orders already past the risk gate,
       which holds for the transmitter queue of 4, one frame in flight and the
       2 risk stages. A deeper queue needs a larger margin.
   * - overlapping session segments
     - The session does not trim a segment that starts below the receive
       pointer and ends above it. Its new bytes are dropped, so a venue that
       sends a retransmission in larger segments causes a gap, and the next
       segment halts trading.
   * - session reset at any sequence number
     - A RST or SYN halts the session whatever its sequence number, because
       the session keeps no receive window. A good verdict is still needed.
   * - one session segment in flight
     - The rule that at most one session segment awaits its verdict rests on
       the cycle bound in the session section and on an assertion in
       simulation. No formal proof of it was run.
   * - header parser size
     - ``lpt_hdr_parser.sv`` is about 700 lines with the TCP decision, above
       the 600-line guide. The TCP fields and checksum are in
       ``lpt_hdr_tcp.sv``.
