Microarchitecture
=================

Lapis-T2T is one synchronous pipeline on ``clk``. The trigger path runs from
``rx_block_i`` to ``tx_block_o`` of the active order port (2 or 3) through
registers only, with no backpressure, so every stage has a fixed latency. The types and the latencies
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
   * - start block on ``tx_block_o[2]`` or ``tx_block_o[3]``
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
   * - ``lpt_resp_decoder``
     - ``pbeat_i`` of port 3
     - ``resp_o``, in the cycles of the port 2 decoder's ``resp_o``
     - 1 + 2
   * - ``lpt_failover``
     - ``fail_i`` in cycle *a*, ``COMMAND`` acknowledged in cycle *w*
     - ``fo_o.fail`` in *a* + 1, the new ``active``, ``halt`` and ``down``
       from *a* + 2 (from *w* + 2 for a command)
     - 1, 2

Each beat of ``pbeat_t`` carries ``pay`` when it holds payload bytes of an
accepted frame. ``pay_first`` marks the beat of the first payload byte, in lane
``pay_start``. ``pay_last`` marks the beat of the last payload byte, in lane
``pay_end``. The payload ends where the IPv4 total length ends, so the FCS and
any Ethernet pad are never payload.

A frame that ends early (loss of lock, or a Start without Terminate) is closed
by an ``eof`` beat with ``keep`` zero. A Terminate in lane 0 also closes the
frame with a ``keep``-zero beat.

The payload beats also carry ``line``, the feed line of the group entry that
accepted the frame. It is ``LineA`` on every other beat.

Fill records
------------

A trigger record (``trig_t``) carries its message's sequence number
(``seq``), the channel's load count (``load_count``) and a ``fill`` flag. The
lookup copies all three into its result (``slot_t``). A fill record passes the
lookup, the estimator and the book in exactly the cycles of a live record,
so the latencies above hold for both and L is unchanged.

The estimator and the book keep the number and load count of the record that
last wrote each price row and each book side. A live record always writes.
A fill record writes only when it is newer than the row or side, and
otherwise changes nothing. The book compares the two 64-bit numbers in two
halves in cycle *r* + 9, against the side as stored and against the record
one cycle ahead, and takes the result that applies in cycle *r* + 10, the
cycle of its write, so the compare does not chain with the write.

Only live records raise ``index_upd_o``, ``lane_trig_o``, ``book_upd_o`` and
``fut_trig_o``, so a fill record starts no decision and no filter
observation. The decoders' ``inhibit_o`` includes the channels with an open
fill range and blocks fires and observations in the decision stage.

Order ports
-----------

Port 3 has the receive lane of the other ports up to its header parser, which
admits only session 1's segments, and then ``lpt_resp_decoder`` in place of a
feed decoder. Port 3's PCS, MAC, parser, response decoder and session unit
have their own register targets (``TgtPcs3`` to ``TgtSession1``), and its PCS
has event input 12, because ``EvSrcPcs`` + 3 is the first feed decoder's.

The risk gate's ``order_o`` goes to both transmitters, and each sees
``req.valid`` only for the orders whose ``session`` is its own, so an order
enters exactly one order queue. Both transmitters take the decision unit's
``order_req_o.valid`` unchanged, because a request can pass to either session
when it meets a switch. The risk gate checks room in the queue of the active
session (``order_room`` of each transmitter) and in both report queues of the
event log.

``fo_o`` of ``lpt_failover`` goes to the risk gate and to both transmitters.
Each session unit's ``fail_o`` goes straight to ``fail_i`` of the failover
unit, and port 3's link state (block lock and no hi-BER, of the same cycle)
to session 1 and to the failover unit. The risk gate's ``session_halt_i`` is
the OR of both session halts while failover is disabled and low while it is
enabled, so that with failover enabled only the failover halt stops trading
after a failure.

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

Port 3's verdicts go to its own receive units, session 1 and the risk gate's
second response queue, and never to a holder of a trigger.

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
latching of the observation happen in the start cycle *s*.
``lpt_kalman_engine`` loads the state in *s* + 1 and forms the interval in two
cycles (second and nanosecond differences, then a table of whole seconds and
the clamp). From then on a fixed schedule issues each product to
``lpt_kalman_mul`` as soon as its operands are in registers.

``lpt_kalman_mul`` takes a 64 x 64 signed product and an addend every cycle
and returns the 128-bit sum five cycles after the operands are presented. It
registers the operands, forms 16 partial products of 17 x 17 bits from 16-bit
limbs, adds them in four rows of four, adds the rows in pairs together with
the addend and adds the pairs. The last add carries over 96 bits only, since
the low 32 bits of the low pair pass through. The adds are split this finely
because the 128-bit accumulate of the earlier multiplier was the filter's
slowest path. The engine gives the rounding constant of each step's shift as
the addend, so the rounding costs no add of its own. A product presented in
cycle *i* is in the product register in *i* + 5, is shifted and limited to a
term in a register in *i* + 6, and the term is added to its state value and
written at the edge that ends *i* + 6.

``lpt_kalman_recip`` forms the mantissa and the shift *h* from *S*, reads the
seed and runs the two iterations, with a multiply stage and an add stage for
each of steps 6 to 9. Its partial products are at most 17 x 12 and 13 x 20
bits. It takes an operand every cycle and returns *r2* and *h* 11 cycles
later.

.. list-table:: Schedule of one update
   :header-rows: 1

   * - Cycle
     - Work
   * - *s* + 1
     - state, parameters and last stamp loaded
   * - *s* + 2, *s* + 3
     - interval
   * - *s* + 4 to *s* + 7
     - steps 1, 2, 3 and 5 issued
   * - *s* + 11
     - *P01* of step 1 ready, *u* registered
   * - *s* + 12
     - step 4 issued, *y* registered from the predicted level
   * - *s* + 19
     - *S* formed from the predicted *P00* and issued to the reciprocal
   * - *s* + 30, *s* + 31
     - steps 10 and 11 issued
   * - *s* + 36 to *s* + 40
     - steps 12 to 16 issued
   * - *s* + 46
     - last write-back (step 16)
   * - *s* + 47
     - cycle *u*, the state is written to the contract

The length is set by the chain of dependent work: the interval, step 1, the
sum *u*, step 4, *S* and the reciprocal, the gains, and the five last products
issued back to back. Steps 2, 3 and 5 and the innovation run beside it. Step
16 reads the predicted *P01* in *s* + 40, before step 15 writes the new one at
the edge that ends *s* + 45. A zero *S* only masks the write-back of steps 12
to 16.

The engine rounds its working level to Q48.16 every cycle, one cycle behind
it, but ``lpt_kalman`` copies that rounding to ``basis_o`` only together with
the state, at the edge that ends cycle *u*. The level has been final since
*s* + 43 by then. Decisions of cycle *u* and earlier use the previous snapshot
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
