Receive MAC
===========

``lpt_rx_mac`` turns the decoded XGMII words of one port into frame beats and
delivers them cut-through, one beat per data block, with frame byte 0 (the
first destination address byte) in lane 0. It runs CRC-32 over every frame
byte, FCS included, joins its verdict with the flags of the parser and the
decoder behind it, and broadcasts it a fixed four cycles later. It also keeps
the port's verdict scoreboard. There are four instances (parameter
``Port``).

A word on ``xgmii_i`` in cycle *m* gives its beat on ``beat_o`` in cycle
*m* + 1. With the PCS in front, a block on the pins in cycle *n* is on
``xgmii_i`` in cycle *n* + 2 and its beat in cycle *n* + 3.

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
   * - ``xgmii_i``
     - in
     - ``xgmii_t``
     - decoded word from the PCS
   * - ``status_i``
     - in
     - ``pcs_status_t``
     - PCS status of the same cycle
   * - ``stamp_i``
     - in
     - ``tod_t``
     - time at the pins of the word now on ``xgmii_i``
   * - ``parser_flag_i``
     - in
     - ``vflag_t``
     - frame found bad by the header parser of the port
   * - ``decoder_flag_i``
     - in
     - ``vflag_t``
     - frame found bad by the feed decoder of the port, on port 3 by the
       response decoder
   * - ``beat_o``
     - out
     - ``beat_t``
     - frame beats
   * - ``vbus_o``
     - out
     - ``vbus_t``
     - verdict broadcast
   * - ``vsb_o``
     - out
     - ``vsb_t``
     - verdict scoreboard
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``req_t``, ``rsp_t``
     - register bus

Frame reception
---------------

The link is *down* in a cycle where ``status_i.block_lock`` is low or
``status_i.hi_ber`` is high, and *up* otherwise. While the link is up, each
word with ``xgmii_i.valid`` is examined. Cycles without ``valid`` are bubbles
and produce nothing.

A *Start word* has ``ctrl[0]`` set and 0xFB in lane 0. It opens a frame and
produces no beat. Its lanes 1 to 6 must be data 0x55 and lane 7 data 0xD5,
otherwise the frame has a preamble error. The frame takes the next frame ID
(see frame IDs) and the value of ``stamp_i`` in the Start word's cycle. Every
beat of the frame carries both.

While a frame is open, every other word is one beat:

* A *Terminate word* is one whose lowest lane with ``ctrl`` set holds 0xFD.
  With the Terminate in lane *k* it gives the last beat, with ``eof`` and
  ``keep`` set for lanes 0 to *k* - 1. A Terminate in lane 0 gives an ``eof``
  beat with ``keep`` zero.
* Any other word gives a beat of eight bytes with ``keep`` 0xFF. If any lane
  has ``ctrl`` set, the frame has a code error, and the lanes are passed as
  they are.

The first beat of a frame has ``sof`` set, whatever its kind, so a Start word
followed by a Terminate in lane 0 gives one beat with ``sof``, ``eof`` and
``keep`` zero. Outside a frame, words other than Start are ignored.

In every beat the lanes outside ``keep`` are zero. Between frames and in
bubbles ``beat_o.valid`` is low and the other fields have no meaning.

Frame checks
------------

The CRC register starts at 0xFFFF_FFFF at the Start word and takes every
byte of every beat of the frame, lane 0 first, as in ``lpt_crc_pkg``. A frame
closed by a Terminate word has a good CRC when the final register equals the
residue 0xDEBB_20E3. The frame length is the number of bytes in ``keep`` over
all its beats, FCS included.

A frame is bad for any of these causes:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - CRC
     - closed by a Terminate word with a final CRC register other than the residue
   * - code
     - a word that gives a beat of eight bytes has ``ctrl`` set in any lane
   * - preamble
     - the Start word's lanes 1 to 7 are not six data 0x55 and a data 0xD5
   * - runt
     - closed by a Terminate word with a length under 64 bytes
   * - oversize
     - a word takes the length past ``MAX_FRAME_LENGTH``
   * - link
     - the link goes down while the frame is open
   * - no terminate
     - a Start word arrives while the frame is open
   * - parser flag
     - a flag on ``parser_flag_i`` joins the verdict (see verdict flags)
   * - decoder flag
     - a flag on ``decoder_flag_i`` joins the verdict

The CRC and runt causes are judged only for frames closed by a Terminate word.

Early close
-----------

The last three causes close the frame at once. Let *m* be the cycle in which
the MAC sees the condition on its inputs:

* Link down in cycle *m*. The word on ``xgmii_i`` in that cycle is ignored.
* A Start word in cycle *m* while a frame is open. The Start word then opens
  the next frame as usual.
* A word in cycle *m* (a data word or a Terminate word) whose bytes take the
  frame length past ``MAX_FRAME_LENGTH``. The word's bytes are dropped, and
  every later word is ignored until the next Start word.

In each case the frame gets an ``eof`` beat with ``keep`` zero in cycle
*m* + 1, and its own verdict cycle is *m* + 1, bad. If the frame had no beat
yet, this beat also has ``sof``, and the frame's ``start`` is broadcast in
that cycle. When several conditions meet in one cycle, link
down takes precedence, then the Start word.

Verdict broadcast
-----------------

``vbus_o`` is a register output.

* ``start`` with ``start_id`` is high in the cycle of each ``sof`` beat on
  ``beat_o``.
* ``done`` with ``done_id`` and ``good`` is high once per frame, unless the
  frame is silent (see frame IDs), in cycle *w* + 4, where *w* is the frame's *own verdict cycle* (4 is
  ``VerdictDelay``). For a frame closed by a Terminate word on ``xgmii_i`` in
  cycle *m* (pins in cycle *n* = *m* - 2), *w* is *m* + 2 and the broadcast is
  in cycle *m* + 6 (*n* + 8), five cycles after the ``eof`` beat. For an early
  close in cycle *m*, *w* is *m* + 1 and the broadcast is in cycle *m* + 5,
  four cycles after the ``eof`` beat.

``good`` is high only when none of the causes above holds. Every frame gives
exactly one ``start``, and every frame that is not silent exactly one
``done``. The ID fields and ``good`` are zero
when their flag is low. Every ``done`` trails its own verdict cycle by the
same four cycles, so two verdicts never fall in the same cycle.

Verdict flags
-------------

The header parser and the feed decoder can find a frame bad after the MAC has
passed it (a TCP checksum, a malformed payload). Each raises a ``vflag_t``
with the frame ID for one cycle. A flag naming ID *i* in cycle *c* joins the
verdict of the frame *f* with ID *i* when

   *s* < *c* <= *w* + 3

where *s* is the cycle of *f*'s ``start`` on ``vbus_o`` and *w* its own
verdict cycle. For a frame closed by a Terminate word the last cycle,
*m* + 5, is three cycles (``FlagWindow``) after the ``eof`` beat leaves the
header parser. A joined flag makes ``good`` low. A flag in any other cycle
has no effect on any verdict. Flags on both inputs in one cycle both join.
An early-closed frame is bad whatever its flags.

Scoreboard
----------

``vsb_o`` holds ``pending`` and ``bad`` for each of the 16 frame IDs. A
``start`` in cycle *c* sets ``pending`` and clears ``bad`` of its ID in cycle
*c* + 1. A ``done`` in cycle *c* clears ``pending`` and sets ``bad`` to
``!good`` in cycle *c* + 1. When both name the same ID in one cycle, the
``done`` applies last. After reset nothing is pending and every ``bad`` bit is
zero.

Frame IDs
---------

The frame ID counter is 4 bits wide and 0 after reset. A Start word gives its
value to the frame it opens. The counter increments in the cycle of the word
that takes the frame's length past 40 bytes, and the frame has then *claimed*
its ID. A frame that closes with a length of 40 bytes or less is *unclaimed*,
and the next frame takes the same ID. Bytes dropped at an oversize close are
not part of the length. ``NEXT_FRAME_ID`` reads the counter, so while an
unclaimed frame is open it reads that frame's ID.

No unit behind the MAC acts on an unclaimed frame. The shortest header
(Ethernet without VLAN tags, IPv4 without options, UDP) ends at frame byte
41, so the first payload beat of any frame is beat 5 or later, and the header
parser counts a frame with no byte in beat 5 as short or dropped. An unclaimed
frame gives no payload, record, segment or flag, and no unit captures its
ID. It is always bad, because it is shorter than 64 bytes or closed early.

An unclaimed frame gives its beats and its ``start`` as usual. Its ``done`` is
dropped when a ``start`` with the same ID is on ``vbus_o`` in any cycle from
*w* + 1 to *w* + 4, which can only be the start of the next frame. The frame
is then *silent*. It still counts in cycle *w* + 4, but nothing is broadcast
for it and it changes nothing in the scoreboard, which keeps the state that
the newer frame's ``start`` gave. Otherwise the ``done`` of an unclaimed frame
is broadcast as for any frame. The ``done`` is dropped because it would
otherwise resolve the newer frame as bad while that frame is still open. For
example, a Start word followed by a Start word gives an ``eof`` beat with
``keep`` zero and its ``start`` in cycle *m* + 1, and the frame is silent when
the next frame's first beat follows within four cycles.

A unit that captures the ID of a frame reads the scoreboard in that cycle and
then follows the broadcast, and a ``start`` with the ID resolves it as bad.
This gives the frame's own verdict when its ``done`` is broadcast before the
next ``start`` of its ID and every capture comes no later than that
``start``. The latest captures that follow a trigger block *t* are the order
entry in cycle *t* + 27 and the filter observation in *t* + 24, and every
such capture must stay within 100 cycles of the trigger block. The trigger
block is at latest the block after the frame's last block. The feed decoder's
packet captures and the risk gate's response captures come at most 8 cycles
after the frame's last block.

Let frame *f* claim ID *i*, and let *S* be the cycle in which the next
frame's Start block is on the pins. Cycles below are pin cycles.

* Every capture of *i* for *f* is in cycle *S* + 100 or earlier, because the
  block after *f*'s last block is in cycle *S* or earlier.
* The ``done`` of *f* is in cycle *S* + 7 or earlier. A Terminate block in
  cycle *n* <= *S* - 1 gives it in *n* + 8, a Start block that closes *f* in
  *S* + 7, and an oversize close or a link close at most six cycles after
  the next Start block.
* The next frame with ID *i* follows 15 frames that claim their IDs. A
  claiming frame delivers at least 41 bytes, so its Start block is followed by
  at least six more blocks before the next Start block, and 15 of them take at
  least 105 cycles. The frame with ID *i* has its Start block in cycle
  *S* + 105 or later and its ``start`` in cycle *S* + 109 or later (one block
  to its first beat, two cycles in the PCS and one in the MAC).

The next ``start`` of *i* therefore comes at least 9 cycles after the latest
capture and 102 cycles after the ``done`` of *f*, whatever the sequence of
blocks, and a capture up to 109 cycles after the trigger block would still
be safe. Unclaimed frames give up their ID
at once, but no unit captures it, and a silent frame's ``done`` never follows
the newer frame's ``start``.

Counters
--------

Each frame counts once in ``GOOD_FRAMES`` or ``BAD_FRAMES``, in cycle *w* + 4,
the cycle of its ``done`` on ``vbus_o`` (a silent frame counts in the same
cycle). A bad frame also counts once in the counter of each of its
causes, so the cause counters can add up to more than ``BAD_FRAMES``. Counters
are 32 bits, saturate at 0xFFFF_FFFF and are cleared by ``COUNTER_CLEAR``. A
counter increments at the edge that ends the ``done`` cycle, and a clear at
the same edge wins.

Registers
---------

.. csv-table::
   :file: ../regs/mac.csv
   :header-rows: 1

``MAX_FRAME_LENGTH`` is compared with the length after each word, so a frame
of exactly ``MAX_FRAME_LENGTH`` bytes is good. A write to it applies from the
word in the cycle after its ``ack`` cycle, to the frame then open as well.
A write that lowers it below the length of the open frame closes that frame
oversize at its next word, a Terminate word without bytes included.
``SCOREBOARD`` reads ``vsb_o`` of the request cycle. ``NEXT_FRAME_ID`` is the
ID that the next Start word will take. Register access follows the rules of
the receive PCS (acknowledge in the cycle after the request, writes at the end
of the ``ack`` cycle, byte strobes on RW fields, writes to read-only registers
ignored, ``err`` for unmapped offsets).

Reset
-----

Reset closes any open frame without a beat or verdict, drops the verdicts
and flags not yet broadcast, clears the frame ID counter, the scoreboard and
the counters, and sets ``MAX_FRAME_LENGTH`` to
1,522. ``beat_o.valid``, ``vbus_o.start`` and ``vbus_o.done`` are low from
reset until the next frame.
