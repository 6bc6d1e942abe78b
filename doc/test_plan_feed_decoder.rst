Feed decoder testbench
~~~~~~~~~~~~~~~~~~~~~~

``lpt_feed_decoder`` has a testbench of its own in ``dv/feed_decoder``. It
drives the decoder's pins directly with parser beats, verdict broadcasts,
scoreboard values, ``link_up_i``, reset and register bus requests. Two
instances, with ``Port`` 0 and 2, receive the same inputs and are checked
against expected results of their own, because only port 2 decodes order
responses.

Expected values come from ``gen_vectors.py``, a reference model written from
the feed decoder section of the interface specification. It runs at test time
from a fixed seed and writes the stimulus and the expected results into the
build folder. The testbench compares on every cycle:

- every record on ``trig_o``, with all its fields, in its exact cycle, and no record in any other cycle;
- every event on ``event_o``, with its code, source and data, in its exact cycle;
- ``inhibit_o`` and ``fault_pulse_o``;
- every response on ``resp_o``, with all its fields, in its exact cycle, and
  ``resp_o`` zero in every other cycle (always on port 0);
- every flag on ``bad_o`` with its frame ID, in its exact cycle;
- the acknowledge cycle, ``err`` and read data of every register access.

Each test ends by reading the template valid bits, the fault bits and counts,
both sequence copies of every channel and every counter. A run also fails
when an assertion of the decoder, or of the feed line checkers bound into
it, fails.

The specification does not fix the register access latency. The testbench
measures it on a read six cycles after reset and uses the expected results
generated for that latency (0 to 2 cycles). The first access after each reset
is issued in the first cycle after ``rst_ni`` rises and may be acknowledged up
to two cycles later than that latency.

``make test-feed-decoder`` runs every test on seeds 1 and 2, once from the
simulator's default initial state and once with every register of the decoder
started from random values. ``make test-feed-decoder-verilator`` runs the same
tests in Verilator and writes line coverage data.

.. list-table:: Feed decoder tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``align``
     - Every field of cash and futures templates starting in every lane 0 to 7.
       Fields straddle the beat boundary, and several messages share a beat.
       The generator fails if any lane of any key field is left out.
   * - ``rate11``
     - 11-byte messages back to back at one beat per cycle, starting in every
       lane, so one record is due in almost every cycle.
   * - ``rate32``
     - Frames of 46 back-to-back 32-byte messages with minimal gaps between
       frames. Every record must arrive, so no message is lost.
   * - ``bubbles``
     - Random bubbles inside frames, including between the price beat and
       the trigger beat, which delay the record by the bubble length.
   * - ``seq``
     - In order, duplicate, overlap, gap and empty packets on four channels,
       with sequence numbers near 2^63 and 2^64.
   * - ``seqclose``
     - Packets on one channel with a single header beat, so the next packet
       reads the expected sequence number within a few cycles of the previous
       packet's write at *e* + 4. This checks the cycle in which the
       comparison value is taken.
   * - ``verdict``
     - Verdicts from the scoreboard at capture, on the broadcast at capture
       and after it, a verdict before the end of the packet, a capture
       applied as bad when the next packet reaches its capture, and a frame
       ID reused by the next frame. A bad frame with bit 40 of its sequence
       number flipped is followed by in-order packets that must be decoded.
   * - ``malformed``
     - Every malformed cause, in lanes 0, 3 and 7. The causes are a length
       below 8, a message shorter than its template's extent, a cut header or
       message, a message at index *N* and a payload that ends early. Frames
       cut by ``eof``, type misses and ``KindIgnore`` messages are also sent.
   * - ``templates``
     - Every template rejection code 1 to 7 and the accepted boundary cases,
       read back with operation 1, invalidation, operation 3, extent and valid
       bits. The type table is checked for priority, invalid entries and
       invalid templates. Unmapped offsets, writes to read-only registers and
       reads of write-only registers are also covered.
   * - ``faults``
     - Fault counts and clears. A clear with the right count takes effect and
       a stale count is ignored. A fault in the acknowledge cycle of the clear
       wins, and a fault one cycle later sets the bit again. A link loss is one
       fault event of every channel however long it lasts, and a clear
       acknowledged while the link is down, with the current count, changes
       nothing. Mask changes under a fault are seen, a gap and a malformed
       finding share one packet, and bad verdicts arrive on every channel.
   * - ``host``
     - Template loads, type table writes and sequence loads issued in the
       middle of packets are acknowledged at once and applied in the first
       idle cycle. A second deferred command while one waits is refused with
       ``err``, and ``TMPL_STATUS.PENDING`` is read while one waits. Plain
       writes land at once.
       The high word of a sequence copy is latched on the read of its low word.
   * - ``reset``
     - Reset in the middle of a packet, a packet whose first payload beat
       arrives during reset, and reset with a held capture and faults set.
       Every reset is followed by an access in its first cycle.
   * - ``tcp``
     - TCP payload mixed with feed packets and frames without payload. Port 0
       ignores the TCP payload and port 2 decodes its responses, and a waiting
       write lands after a TCP frame.
   * - ``responses``
     - Response streams on port 2 with every response kind and the leaves
       field, cut into segments of 1 to 40 bytes in every lane, with feed
       packets between segments and 11-byte responses at full rate. Bad
       segments with a split message are sent again, a chained bad segment
       is in flight at the restore and stops the stream (its bad verdict is
       held past the next segment's first payload beat, later than the ports
       allow) until ``RESP_RESET``, a length below 8 and a length below the
       template's extent stop the stream and raise ``bad_o``, a missing
       verdict stops the stream until ``RESP_RESET``, and ``RESP_RESET`` in
       the middle of a message. ``RESP_STATE`` and ``CNT_RESPONSES`` are read.
   * - ``random``
     - Random traffic with bubbles, late verdicts and beats whose channel,
       frame ID and time stamp differ from the first payload beat. Gaps,
       malformed packets, bad verdicts and link loss are mixed in.
   * - ``wrap``
     - Channels loaded at 2^64 - 2 and 2^64 - 1 run on in order past
       2^64 - 1. The held verdict of the packet that passes it is given
       before the next packet's compare and between that compare and its
       capture, good and bad. Line B's copy of that packet is a duplicate
       with the fill window off and on. A fill packet that passes 2^64 - 1
       closes its range, and a range still open while line A carries *E*
       past 2^64 - 1 is filled by line B.
   * - ``wrap_order``
     - Sequence numbers ordered modulo 2^64. A gap across 2^64 - 1 faults
       the channel, which then takes the next packets in order. A packet
       exactly 2^63 from *E*, on either side, is a gap, and with the window
       on a gap too long to open a range. One number nearer is a gap, one
       further a duplicate. Line B's copy of the packet that passes 2^64 - 1
       is a duplicate, a range open while line A carries *E* past 2^64 - 1
       is filled by line B, and the range [2^64 - 2, 1] is filled in two
       packets. The lost and second gap cases are met across 2^64 - 1, and
       fill records numbered after it follow messages that match no
       template. On ranges whose *hi* has bit 63 set, one across 2^63 and
       one just below 2^64 - 1, a line B packet that is malformed at or
       before *lo* closes the range with cause 7 and not as filled. The
       packet starts at *lo* with a short first message, or two numbers
       below *lo* with a short message at index 1 or 2. Last, a copy that
       reads *E* in the capture cycle of the packet that passes 2^64 - 1,
       closer than the ports send, moves *E* back at its own capture. The
       generator fails if the stimulus misses any of these compares.

The template checks of design review finding DR-4 (price ending before
message byte 10, key field ending more than 8 bytes after the price) are
covered by ``templates`` as codes 6 and 7. DR-9 (a corrupted sequence field
in a bad frame) is covered by ``verdict``. DR-10 (a message shorter than its
template's extent) is covered by ``malformed`` as cause 2, where every
malformed packet must also raise ``bad_o``.

The testbench gives the verdicts as stimulus and does not merge the decoder's
own flag into them, so the bad verdict that a flag causes at the top level is
checked by the top-level tests, not here. The template check code 1 is no
longer reachable and is not covered.
