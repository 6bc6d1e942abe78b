Microarchitecture
=================

Lapis-T2T is one synchronous pipeline on ``clk``. The trigger path runs from
``rx_block_i`` to ``tx_block_o[2]`` through registers only, with no
backpressure, so every stage has a fixed latency. The types and the latencies
below are defined in ``lpt_pkg``.

Cycle convention
----------------

A value in cycle *n* is on a register output between clock edges *n* and
*n* + 1. ``rx_block_i`` is presented in cycle *t* and sampled by the edge that
ends it. A unit of latency *N* turns inputs of cycle *n* into outputs in cycle
*n* + *N*, and its outputs come straight from registers. L is the number of
register stages between ``rx_block_i`` and ``tx_block_o``.

Trigger path
------------

The trigger cycle *t* is the cycle in which the block completing the price
field is on ``rx_block_i``.

.. list-table:: Stage offsets from the trigger cycle
   :header-rows: 1

   * - Point
     - Cycle
     - Package constant
   * - price beat at the decoder input
     - t + 4
     - ``OffPriceBeat``
   * - trigger record out of the decoder
     - t + 7
     - ``OffRecord``
   * - lookup result, contract match
     - t + 10
     - ``OffSlot``
   * - index accumulators and book updated, decision stage
     - t + 18
     - ``OffDecision``
   * - order request out of the decision unit
     - t + 25
     - ``OffOrderReq``
   * - order out of the risk gate
     - t + 27
     - ``OffOrder``
   * - start block on ``tx_block_o[2]``
     - t + 29
     - ``LatTotal``

A bubble (a cycle without ``rx_block_valid_i``) between the price block and
the block after it delays the trigger record by the length of the bubble,
because key fields may lie in the later block. Tests that measure L insert
bubbles only outside that window.

Unit interfaces
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Input
     - Output
     - Latency
   * - ``lpt_rx_pcs``
     - ``rx_block_i`` in cycle *n*
     - ``xgmii_o`` (decoded block, ``valid`` low for a bubble or without lock)
     - 2
   * - ``lpt_rx_mac``
     - ``xgmii_i``
     - ``beat_o``, one beat per data block, frame byte 0 in lane 0
     - 1
   * - ``lpt_hdr_parser``
     - ``beat_i``
     - ``pbeat_o``, every beat with its payload bounds
     - 1
   * - ``lpt_feed_decoder``
     - ``pbeat_i``, price beat in cycle *p*
     - ``trig_o`` in cycle *p* + 3
     - 1 + 2
   * - ``lpt_inst_lookup``
     - ``trig_i`` (cash records)
     - ``slot_o``
     - 3
   * - ``lpt_index_est``
     - ``slot_i``
     - ``index_o`` holds the update, ``index_upd_o`` and ``lane_trig_o`` pulse
     - 8
   * - ``lpt_fut_book``
     - ``trig_i`` (futures records), ``clear_i``
     - ``book_o`` holds the update, ``book_upd_o`` and ``fut_trig_o`` pulse
     - 11
   * - ``lpt_decision``
     - every input sampled in the decision stage
     - ``order_req_o``
     - 7
   * - ``lpt_risk_gate``
     - ``order_req_i``
     - ``order_o``
     - 2
   * - ``lpt_order_tx``
     - ``order_i`` with the port idle
     - start block on ``tx_block_o``
     - 2

Each beat of ``pbeat_t`` carries ``pay`` when it holds payload bytes of an
accepted frame. ``pay_first`` marks the beat of the first payload byte, in lane
``pay_start``. ``pay_last`` marks the beat of the last payload byte, in lane
``pay_end``. The payload ends where the IPv4 total length ends, so the FCS and
any Ethernet pad are never payload.

A frame that ends early (loss of lock, or a Start without Terminate) is closed
by an ``eof`` beat with ``keep`` zero. A Terminate in lane 0 also closes the
frame with a ``keep``-zero beat.

Verdicts
--------

Each port broadcasts a ``vbus_t`` every cycle. ``start`` marks the cycle of a
frame's first beat at the MAC output with its frame ID. ``done`` carries the
frame ID and ``good`` of a verdict. The MAC forms its own verdict two cycles
after the Terminate block reaches its input, and in the cycle after it sees
loss of lock or a frame passing the maximum frame length. The broadcast follows
four cycles later (``VerdictDelay``), so that a bad TCP checksum from the
parser or a malformed payload from the decoder, flagged within three cycles of
the frame's last parser beat, makes the broadcast verdict bad as well.

The scoreboard ``vsb_t`` of the port holds ``pending`` and ``bad`` for each of
the 16 frame IDs. It changes in the cycle after a broadcast. A holder that
captures a frame ID in cycle *c* reads the scoreboard in cycle *c* and also
applies the broadcast of cycle *c*. While pending, a holder is resolved by a
``done`` with its ID, or as bad by a ``start`` with its ID, which means that
the ID has been reused.

Basis filter
------------

``lpt_kalman`` keeps the state of every contract in flip-flops. The state
array holds 352 bits per contract (2,816 bits for 8 contracts), and the last
stamps (648 bits) and noise parameters (768 bits) are arrays of their own, so
each stays below the 4,096 bits at which an array moves behind the RAM
wrapper. The update engine and the host read them through plain
multiplexers. The round-robin pick, the take from the ready slot and the
latching of the observation happen in the start cycle. ``lpt_kalman_engine``
then loads the state, forms the interval in two cycles (second and nanosecond
differences, then a table of whole seconds and the clamp) and runs 16 steps of
9 cycles each.

.. list-table:: Cycles of one step
   :header-rows: 1

   * - Phase
     - Work
   * - 0 to 3
     - the four limb passes of the product enter the multiplier
   * - 4 to 6
     - the passes drain
   * - 7
     - the product is shifted and limited to a term
   * - 8
     - the term is added to its state value and written back

``lpt_kalman_mul`` is the only multiplier. It multiplies two 33-bit signed
limbs, split into four partial products of at most 17 x 17 bits in its first
stage, adds them in the second and accumulates the pass at weight 0, 2^32 or
2^64 in a 128-bit accumulator in the third. The rounding constant of the
step's shift is loaded into the accumulator with the first pass, so the
rounding costs no extra add. A 64 x 64 product is exact after four passes.

Work without a product runs in the idle phases of a step that follows its
inputs. The innovation is formed in the write phase of step 3, and the
variance, its leading-one position, the mantissa and the seed take phases 0
to 3 of step 5. Each step reads only values written by an earlier step's phase
8, so no step needs a bypass. The 16-step sequence is fixed, so the update is
4 + 16 x 9 + 1 = 149 cycles long whatever the values, and a zero innovation
variance only masks the write-back of steps 12 to 16.

The engine rounds its working level to Q48.16 every cycle, one cycle behind
it, but ``lpt_kalman`` copies that rounding to ``basis_o`` only together with
the state, at the edge that ends cycle *u*. The level has been final since
step 12 by then. Decisions of cycle *u* and earlier use the previous snapshot
and decisions of cycle *u* + 1 and later the new one, so no value from inside
an update is ever published. An initialization acknowledged in cycle *w*
publishes in the same way, with *u* = *w*.

An observation is a holder whose frames are fixed before its capture. The
decision unit copies the ``pending`` masks of all three scoreboards in the
decision cycle *d*, when it reads the index term and the book, and carries
them with the observation for six cycles. At capture in *d* + 6 the filter
compares them with the scoreboards of that cycle, then follows the broadcasts
as every other holder does.

Register bus
------------

``lpt_csr`` decodes the AXI4-Lite address as region (bits 19:16), instance
(bits 15:14) and word offset (bits 13:0), and presents one request at a time to
the target as ``reg_req_t``. The request stays valid and unchanged until the
target answers with one ``ack`` cycle, carrying ``rdata`` for a read and
``err`` for a refused access. The target must not acknowledge the same request
twice, and ``lpt_csr`` drops ``valid`` in the cycle after ``ack``. A target
may hold a request as long as it needs, for example until a table write finds
an idle slot. A plain register changes at the edge that ends its ``ack``
cycle.

Because the request is stable from its first cycle, a target that answers one
cycle later can decode it in that first cycle and act on the registered decode
in the ``ack`` cycle. The risk gate does so for every write, so that the
address decode is not in front of its position and order table updates.

A 64- or 80-bit value is read low word first. The read of the low word latches
the upper words in a shadow that the following reads return.

Memories
--------

``lpt_ram_1rw`` and ``lpt_ram_1r1w`` read with one cycle of latency and have no
reset. A read of an address written in the same cycle is undefined, so every
user forwards its own writes. Arrays of 4,096 bits or less are flip-flops, and
larger ones are built from the PDK's SRAM macros.

Every unit whose RAMs hold prices, weights or valid bits clears them after reset
and then raises ``init_done_o``. The engine is ready when every unit is done.
