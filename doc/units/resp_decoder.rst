Response decoder
~~~~~~~~~~~~~~~~

``lpt_resp_decoder`` decodes the order responses of session 1, which arrive
as the TCP payload of the segments that port 3's header parser admits. It is
the response stream of the port 2 feed decoder standing on its own: the same
response logic (``lpt_feed_resp``) behind its own template table and template
registers (``lpt_tmpl_regs``), both built from the same modules as in the feed
decoders, and a small register block. Port 3 carries no market
data, so the decoder has no packet framing, sequence tracking, channel faults
or trigger records. There is one instance, for port 3.

Cycle numbers in this section are cycles at the decoder's own pins, counted
as in the feed decoder section. A beat is *at the input in cycle n* when it is
on ``pbeat_i`` in cycle *n*.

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
   * - ``pbeat_i``
     - in
     - ``pbeat_t``
     - parser beat of port 3
   * - ``segment_i``
     - in
     - ``seg_hdr_t``
     - session segment header from the parser of port 3 (``trimmed`` and
       ``skip``)
   * - ``drop_i``
     - in
     - ``vflag_t``
     - segment dropped by session 1
   * - ``vbus_i``
     - in
     - ``vbus_t``
     - verdict broadcast of port 3
   * - ``vsb_i``
     - in
     - ``vsb_t``
     - verdict scoreboard of port 3
   * - ``resp_o``
     - out
     - ``resp_t``
     - order response of session 1, from a register, to the second response
       queue of the risk gate
   * - ``bad_o``
     - out
     - ``vflag_t``
     - segment found malformed, from a register, to the verdict flags of
       port 3's MAC
   * - ``event_o``
     - out
     - ``event_t``
     - event record, from a register
   * - ``lost_o``, ``lost_cause_o``
     - out
     - ``vflag_t``, 4 bits
     - order responses dropped for good, to session 1, from a register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x5, instance 3

``vbus_i`` and ``vsb_i`` carry port 3's verdicts with the verdict flags merged
in, so a segment that the decoder flags on ``bad_o`` reaches it again as a bad
verdict.

Response stream
^^^^^^^^^^^^^^^

The decoder follows every rule of the subsection "Order responses" of the
feed decoder section, with port 3's beats, segment headers, drops and verdicts
in place of port 2's, and with the cycles given there at its own pins. This
covers the byte stream and its split messages, trimmed segments, the response
fields and the response cycle *n* + 3, the live and committed stream state,
segment captures and held verdicts, the restore on a bad verdict, the stop
behind a bad verdict or a missing verdict, segments dropped by the session,
``RESP_RESET``, the malformed stream (causes 5 and 6), ``lost_o`` with its
causes and cycles, and ``RESP_STATE``. A beat counts as a TCP payload beat
when ``valid``, ``pay`` and ``kind`` equal to ``PayTcp`` are set. Beats of any
other kind are ignored.

Templates and the type table follow the subsection "Templates and type
lookup" of the feed decoder section, including the load checks and their
codes, so both ports are loaded with the same values. A template of kind
``KindCash`` or ``KindFutures`` can be loaded but, like ``KindIgnore``, it
produces no response and only frames the message.

A finding of a malformed stream puts the segment's frame ID on ``bad_o`` with
``valid`` for one cycle, the cycle after the finding, and ``event_o`` carries
``EvMalformed`` in the same cycle. ``bad_o`` is low in every other cycle.
Because a finding comes no later than the cycle after its beat, the flag is
inside the verdict flag window of port 3's MAC.

Events
^^^^^^

``event_o`` carries source ``EvSrcRespDecoder`` and one code, ``EvMalformed``,
for each finding of a malformed stream. Its data holds the channel (0) in bits
3:0, the frame ID in bits 7:4, 0 in bits 23:8 and the cause (5 or 6) in bits
27:24, and the other bits are 0. At most one finding falls in a cycle, so no
event is ever dropped.

Registers
^^^^^^^^^

The registers are those of a feed decoder that serve its response stream, at
the same offsets and with the same fields, so software addresses instance 3 of
region 0x5 like a feed decoder. Every other offset of a feed decoder (sequence
numbers, fill ranges, faults, masks, load counts, the packet counters and the
line counters) is unmapped and answers ``err``, which the host sees as SLVERR.

.. csv-table:: Response decoder registers
   :file: ../regs/resp_decoder.csv
   :header-rows: 1

Register access follows the subsection "Host commands and traffic" of the feed
decoder section, with one change: the decoder is idle in every cycle in which
no TCP payload beat is at the input, because it has no packets. A template
load, a template invalidation and a type table write are therefore applied in
the first cycle after their acknowledge cycle without a TCP payload beat at
the input. A write to ``SEQ_CMD`` answers ``err`` like every unmapped offset.

``CNT_MALFORMED`` counts the findings of a malformed stream, each in the
cycle in which its frame ID is on ``bad_o``. ``CNT_RESPONSES`` counts the
responses on ``resp_o``, each in the cycle after the response. Both are 32
bits wide and wrap, and a read returns the value of its acknowledge cycle.

Submodules
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lpt_resp_decoder``
     - the connections, ``bad_o`` and ``event_o``
   * - ``lpt_feed_resp``
     - the response stream, shared with the port 2 feed decoder
   * - ``lpt_tmpl_regs``
     - register bus, template words, staging registers, the deferred command
       and the template table, shared with the feed decoders
   * - ``lpt_tmpl_table``
     - templates, type table and the type lookup of every lane, within
       ``lpt_tmpl_regs``
   * - ``lpt_resp_decoder_regs``
     - the counters, ``RESP_RESET`` and ``RESP_STATE``

Reset
^^^^^

Reset clears every template and type table entry (contents and valid bits),
both copies of the stream state, any held capture, the waiting deferred
command and the counters. Register accesses are answered from the cycle after
the first clock edge at which reset is released. Beats at the input during
reset are ignored. A TCP payload beat that came after reset without its
segment's first beat would be taken as stream bytes. This never happens at
the engine's ports, because the header parser is reset with the decoder and
passes no payload beat of a frame that started during reset.
