Order transmitter
-----------------

The order transmitter has a testbench of its own in ``dv/order_tx``. It drives
``lpt_order_tx`` directly: orders on ``order_i`` with their requests on
``order_req_valid_i``, ``kill_i``, the verdict
broadcasts of all three ports, ``tod_i``, ``rcv_ptr_i`` and the register bus. The verdict
scoreboards on ``vsb_i`` are kept by the testbench from the broadcasts it
sends, with the update rule of the receive MAC, so a scoreboard always agrees
with the broadcasts that went before it. The risk gate is modelled by a
request two cycles ahead of each order. A request is made only when the queue
is certain to have room in the cycle the gate samples ``order_room_o``, and
the testbench fails an order sent after a cycle without room. Requests that
the gate refuses, with no order behind them, are made on their own.

Expected values come from a cycle-based reference model in the testbench,
written from the order transmitter section of the interface specification.
The model keeps the order queue, the trigger state of every order, the
register values, the host frame buffer and its state, and the frame in flight,
an order or a host frame. It takes the pad decision cycle by
cycle and also computes the pad length from the closed formula of the
specification, and the two must agree. Templates are built as real Ethernet,
VLAN, IPv4 and TCP packets with host checksum bases. For these, the expected
IPv4 and TCP checksums are recomputed in full over the patched frame, and they
must also equal the sum rule of the specification. Templates with fields in
places that no real packet has them (past the template end, overlapping, or
session fields in the payload) are checked against the sum rule alone. Host frames
are built the same way as real TCP segments of up to 256 bytes, or filled with
random bytes. The FCS comes from a bitwise CRC-32 of the testbench's own.

Checks
~~~~~~

The testbench descrambles ``tx_block_o`` from the all-ones state and compares
every block with the model in every cycle, idle blocks and gaps included.

.. list-table::
   :header-rows: 1

   * - Signal or register
     - Check
   * - ``tx_block_o``
     - the unscrambled idle block in reset and in the first cycle after it,
       then idle, Start,
       data and Terminate blocks with their sync headers, start cycle,
       patched bytes, pad, FCS and the idle codes after the Terminate
   * - ``order_room_o``
     - *N* + *A* <= 3 in every cycle, low in reset and the cycle after
   * - ``report_o``
     - in cycle *e* only, with the order, ``tx_stamp`` of cycle *s*,
       ``tcp_seq``, ``pad_beats`` and ``fcs_inverted``
   * - ``release_o``
     - in cycle *e* of a poisoned frame and in the cycle after a purged order
       leaves the queue, with entry, contract, side and quantity
   * - ``event_o``
     - ``EvOrderPoisoned`` with source 9 and its data in cycle *e* of a
       poisoned frame
   * - ``host_rpt_o``
     - in cycle *e* of a host frame only, with ``tx_stamp`` of cycle *s*,
       length, ``patched``, sequence and acknowledgment numbers and
       ``fcs_inverted``
   * - ``reg_rsp_o``
     - acknowledge in the cycle after the request, ``err`` for unmapped
       offsets and for host frame register writes while ``busy``, read data
       equal to the model value of the request cycle
   * - counters, ``SEND_PTR``, ``IP_ID``, ``STATUS``, ``HOST_STATUS``
     - read back and compared with the model at random times
   * - wait of an order behind a host frame
     - the start cycle of every order of ``host_order_wait`` and
       ``host_request_sweep`` against the wait
       max(0, *e*\ :sub:`h` + *g*\ :sub:`h` - *q* - 3) when
       *q* > *d*\ :sub:`h`, against no wait otherwise, and against the bound
       of 32 cycles

Every frame is also written to a pcap file. tshark reads it back, and every
frame must have an FCS status that matches the expected inversion. Every order
and patched host frame of a real packet layout must also have valid IPv4 and
TCP checksums, and TCP sequence numbers that advance by ``TCP_PAYLOAD_LEN``
after each good order, by ``HOST_PAYLOAD_LEN`` after each good patched host
frame, and stay after each poisoned one. Host frames sent as written are
checked for their FCS only.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``reset_values``
     - every register read after reset, unmapped reads
   * - ``reg_access``
     - random writes with random byte strobes to every RW register,
       ``TEMPLATE_LEN`` limits, writes to read-only registers, address bits
       1:0, unmapped offsets and contracts past ``NumContracts``
   * - ``single_order``
     - one buy and one sell order with the port idle (start block at
       *o* + 2)
   * - ``field_align``
     - order fields starting at every byte alignment 0 to 7 and crossing
       beats, with zero, one and two VLAN tags
   * - ``checksum_layouts``
     - random VLAN tags, IPv4 and TCP options and Ethernet trailers, random
       session values, all-ones and all-zero order fields
   * - ``session_align``
     - IPv4 identification, sequence and acknowledgment fields and both
       checksum fields at every alignment, checked by the sum rule
   * - ``field_edges``
     - random enables, overlapping fields and fields running past the
       template end, checked by the sum rule
   * - ``checksum_corners``
     - checksum bases chosen so that the folded sum is exactly 0xFFFF (check
       0x0000), 0x10000 or one below it, and all-zero fields with bases 0x0000
       and 0xFFFF
   * - ``pad_lengths``
     - a good verdict one cycle either side of every decision from zero pad
       beats to the maximum of six, on every port, and with the default
       maximum frame length up to the maximum pad
   * - ``pad_limits``
     - ``MAX_FRAME_LEN`` below *T* + 4, with no room for a pad beat, with one
       beat, and at 2,047, templates of 60 and 128 bytes
   * - ``bad_verdict_timing``
     - a bad verdict in the scoreboard before capture, in the capture cycle,
       while queued, in the start cycle, during the template, one cycle
       either side of each pad decision and at the maximum pad
   * - ``missing_verdict``
     - no verdict at all, with the default and with smaller maximum frame
       lengths (FCS inverted, ``VERDICT_MISSING`` and event bit 16)
   * - ``id_reuse``
     - a Start with the trigger's frame ID at several points of the frame
       (bad), a later good verdict for the reused ID (ignored), a Start and
       a verdict of one ID in one cycle (the verdict decides), a reuse in the
       capture cycle
   * - ``dr1_capture``
     - verdicts that went by before capture, verdicts in the capture cycle and
       one cycle after it, mixed over three ports
   * - ``dr2_trigger_frames``
     - two and three trigger frames with one bad, good verdicts at different
       times (the latest sets the pad), bad verdicts of other frames on the
       same ports
   * - ``dr3_late_verdict``
     - good verdicts arriving 1 to 90 cycles after the template's last byte
   * - ``back_to_back``
     - four orders in consecutive cycles for each Terminate lane 0 to 7, with
       and without pad beats, checking the gap of one or two idle blocks
   * - ``kill_queued``
     - kill with three orders queued, kill in the cycle of an arriving order
       and again two cycles later, kill in the cycle the head would start,
       kill with an empty queue, and purges that meet the release of a
       poisoned frame in cycle *e* - 1
   * - ``kill_then_start``
     - the last purged order leaving in or near the cycle the port becomes
       free, with an unmarked order behind it
   * - ``reset_mid_frame``
     - reset during a padded frame with orders queued, then a register read
       or write in the first cycle after reset and an order at the first
       cycle the queue has room
   * - ``session_counters``
     - ``IP_ID`` and ``SEND_PTR`` wrapping, a ``SEND_PTR`` write acknowledged
       in cycles *e* - 3 to *e*, pointer writes while an order waits
   * - ``length_in_flight``
     - ``TEMPLATE_LEN`` and ``MAX_FRAME_LEN`` written while a padded frame is
       sent, which keeps the length, pad and timing taken in cycle *d*
   * - ``random_traffic``
     - 6,000 cycles of random orders with up to three trigger frames each,
       random verdict times and values, missing verdicts, frame ID reuse,
       kills, ``rcv_ptr_i`` changes and register reads
   * - ``host_lengths``
     - host frames of 60 to 67, 128, 200, 252, 253, 255 and 256 bytes sent
       as written (Terminate in every lane), some with an inverted FCS, a
       patched segment of 60 and of 256 bytes sent twice, an unpatched
       segment with enabled fields, ``SEND_PTR`` and ``IP_ID`` read after each
   * - ``host_patch_layouts``
     - patched TCP segments of random length with VLAN tags, IPv4 and TCP
       options and trailers, random session values, ``rcv_ptr_i`` changed
       between sends, one in six with an inverted FCS
   * - ``host_field_edges``
     - host fields in bytes 0 to 9, past the frame end, overlapping and
       randomly enabled, random bases, checked by the sum rule
   * - ``host_back_to_back``
     - the same host frame resent in the cycle ``busy`` falls, for
       Terminate lanes 0, 3, 4 and 7, a host frame pending behind three
       orders and orders arriving behind it
   * - ``host_order_wait``
     - an order in every cycle from the host frame's start cycle to past its
       gap, for host frames of 256, 60, 63, 64 and 67 bytes, with the wait
       measured against the formula and the bound
   * - ``host_request_sweep``
     - ``HOST_SEND`` acknowledged in cycle *a* with one order request in
       cycle *a* - 3 to *a* + 4, passed or refused, for host frames of 256
       and 64 bytes. The host frame must start in the first cycle from
       *a* + 1 on without a request in that cycle or the one before, and
       behind the order when the order was requested by *a* + 1.
   * - ``host_kill``
     - kill with a host frame pending behind queued orders, kill at three
       points of a host frame with orders queued behind it, kill in the start
       cycle of a host frame
   * - ``host_reset``
     - reset with a host frame pending and at four points of a 256-byte host
       frame, then a status read, a buffer write, a send or a buffer read in
       the first cycle after reset, a register sweep and a new host frame
   * - ``host_buffer_write``
     - writes to the buffer and every host frame register while the frame is
       pending behind orders and while it is sent, each read back, and a
       buffer write first presented in cycle *e* - 1 (refused) and *e*
       (taken)
   * - ``host_poison_between``
     - patched host frames with a poisoned order between them and with a good
       order between them, the sequence number of the second host frame
       checked
   * - ``host_random``
     - 6,000 cycles of random orders, verdicts and kills mixed with host
       frames resent or reloaded with random length, patching and inversion,
       refused requests, refused buffer writes and ``rcv_ptr_i`` changes
   * - ``reset_idle``
     - reset held for 100 cycles from the data blocks of an order, every
       block in reset and for 20 cycles after it checked for sync header
       2'b01

The tests on pad length, verdict timing and the design review findings also
compare the pad length and FCS inversion of the design's own report with the
value the test states.

Every test runs on seeds 1, 2 and 3 with eight contracts, once with two
contracts, and once with every register of the transmitter started from a
random value. In each of these five runs of ``make test-order-tx``, the longest
wait measured behind a host frame was 32 cycles, for a 256-byte host frame,
which is the bound of the specification. The same testbench builds and runs in Verilator for line and
branch coverage.

Cover points
~~~~~~~~~~~~

A run of every test fails if one of these cases was never reached.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Case
   * - ``capture_broadcast``
     - a trigger resolved by the broadcast of its capture cycle
   * - ``scoreboard_good``, ``scoreboard_bad``
     - a trigger resolved by the scoreboard at capture
   * - ``reuse_bad``, ``start_and_done``
     - a trigger resolved bad by a Start with its ID, and a Start and a
       verdict of its ID in one cycle
   * - ``pad_zero_resolved``
     - a trigger resolved by a broadcast in time for a frame without pad
   * - ``pad_max_good``, ``pad_max_missing``, ``pad_max_zero``
     - a good frame with the maximum pad, a verdict missing at a maximum pad
       above zero, and at a maximum pad of zero
   * - ``bad_during_pad``
     - a bad verdict during the pad beats
   * - ``gap_start``
     - a start in the first cycle the gap allows
   * - ``purge_blocked``, ``start_after_purge``
     - a purge held for the release of a poisoned frame, a start in the cycle
       after the last purge
   * - ``kill_arrival``, ``queue_full``
     - an order marked in its arrival cycle, an order filling the queue
   * - ``send_ptr_write``
     - a ``SEND_PTR`` write acknowledged in cycle *e* - 1 of a good frame
   * - ``host_refused``, ``host_held``
     - a host frame register write refused while ``busy``, a host frame
       pending while an order is queued
   * - ``host_wait_bound``, ``host_gap_start``
     - an order that waits exactly 32 cycles behind a host frame, a host
       frame started in the first cycle the gap allows
   * - ``host_request_held``
     - a host frame held back only by a request in the risk gate
   * - ``host_kill``
     - ``kill_i`` while a host frame is pending or being sent
   * - ``lane0`` to ``lane7``
     - a Terminate in each lane

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

The following tests fail on the behaviour of the plan before review.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Finding
     - Tests
     - Case that fails on the old behaviour
   * - DR-1
     - ``dr1_capture``, ``bad_verdict_timing``
     - A trigger frame whose good verdict was broadcast before the order
       reached the transmitter must give a frame without pad and with a good
       FCS. A transmitter that waits for a broadcast instead of reading the
       scoreboard pads to the maximum frame length and inverts the FCS. The
       broadcast in the capture cycle itself is also checked, because the
       scoreboard shows it only one cycle later.
   * - DR-2
     - ``dr2_trigger_frames``
     - Bad verdicts of frames that are not trigger frames of the order leave
       its FCS good.
   * - DR-3
     - ``dr3_late_verdict``, ``pad_lengths``
     - A good verdict that arrives after the template's last byte must give
       pad beats and then a good FCS. A transmitter without pad has to send
       the FCS after the template and poisons the order.
   * - RR-4
     - ``host_request_sweep``, ``host_order_wait``
     - A host frame whose send is acknowledged in the cycle before an order
       passes the risk gate must start behind that order. A transmitter that
       looks only at ``order_i`` starts the host frame first, and the order
       waits 34 cycles.
   * - RR-6
     - ``reset_idle``
     - Every block in a reset of 100 cycles must carry a control sync header.
       Output registers that reset to zero send an invalid sync header.
