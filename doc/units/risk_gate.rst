Risk gate
~~~~~~~~~

``lpt_risk_gate`` checks every order request against the contract's position
limit, the order size limits, a price collar, a global token bucket, the order
table and the room downstream, and passes or refuses it in fixed cycles. A
request in cycle *q* (*t* + 25) leaves on ``order_o`` in cycle *q* + 2 (*t* +
27) when it passes, and a refusal is reported on ``event_o`` in the same cycle
*q* + 2. A passed order takes an entry of the 64-entry order table, which holds
its open quantity until a response of the venue, the transmitter or the host
closes it. The order goes to the order session that is active when it passes
(session 0 on port 2, session 1 on port 3), and its entry remembers that
session.

Each order port has its own 256-entry response queue, fed by the response
decoder of that port, where responses wait until the verdict of their frame is
known. After a good verdict they are applied in arrival order, one per cycle
from each queue, so two responses can be applied in one cycle: a fill moves
quantity from open to position, and a done, cancel or reject closes the order.
Every response that leaves a queue is reported to the event log as a response
record.

When a session goes down, its orders that have left the transmitter with a
good FCS become orphans. An orphan stays open, so its quantity stays reserved
against the limits, and only the venue's responses captured before the failure
still apply to it. The host resolves it with a host fill or a host close,
which passes through the apply stage of the orphan's queue in order with the
venue's responses.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``order_req_i``
     - in
     - ``order_req_t``
     - order request of the decision unit
   * - ``resp_i``
     - in
     - ``resp_t``
     - order response of the futures decoder (port 2), at most one per cycle
   * - ``vbus_i``, ``vsb_i``
     - in
     - ``vbus_t``, ``vsb_t``
     - verdict broadcast and scoreboard of port 2
   * - ``resp1_i``
     - in
     - ``resp_t``
     - order response of the response decoder of port 3, at most one per cycle
   * - ``vbus1_i``, ``vsb1_i``
     - in
     - ``vbus_t``, ``vsb_t``
     - verdict broadcast and scoreboard of port 3
   * - ``release_i``
     - in
     - ``release_t`` [2]
     - element *s* from the transmitter of session *s*: an order left poisoned
       or was purged, so its entry is released
   * - ``sent_i``
     - in
     - ``rpt_t`` [2]
     - element *s* from the transmitter of session *s*: order report, taken
       when ``order.req.valid`` is set
   * - ``session_halt_i``
     - in
     - 1
     - trading halt of the order sessions, a level, formed by the top from the
       halts of both session units
   * - ``fo_i``
     - in
     - ``fo_state_t``
     - failover state of the failover unit
   * - ``order_room_i``
     - in
     - 2
     - bit *s*: the order queue of the transmitter of session *s* can take an
       order
   * - ``report_room_i``
     - in
     - 1
     - the report queue can take an order report
   * - ``order_o``
     - out
     - ``order_t``
     - passed order, ``order_o.req.valid`` for one cycle, ``order_o.session``
       the session that sends it
   * - ``resp_rec_o``
     - out
     - ``resp_rec_t`` [2]
     - element *s*: response record of the queue of session *s*, ``valid`` for
       one cycle
   * - ``halt_o``
     - out
     - 1
     - trading halt, a level
   * - ``kill_o``
     - out
     - 1
     - one-cycle pulse when the kill switch is set
   * - ``event_o``
     - out
     - ``event_t``
     - refusal events, source 8
   * - ``alert_o``
     - out
     - ``event_t``
     - kill, release mismatch and response queue events, source 8, on event
       log input 11
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0xB

Checks
^^^^^^

A request with ``order_req_i.valid`` set in cycle *q* passes when every check
below holds. Each check uses the values of the cycle given in the table.
Quantities and limits are unsigned, positions and prices signed, and every sum
is exact.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
     - Cycle of its operands
   * - 1
     - ``KILL`` is clear
     - *q* + 1
   * - 2
     - no halt is set (``HALT``, the session halt, the queue-full halt and the
       failover halt, see below)
     - *q* + 1
   * - 3
     - ``order_room_i`` bit *a* is set, where *a* is ``fo_i.active``
     - *q* + 1
   * - 4
     - ``report_room_i`` is set
     - *q* + 1
   * - 5
     - ``qty`` > 0
     - *q*
   * - 6
     - ``qty`` <= ``MAX_SIZE``
     - *q*
   * - 7
     - \|2 x ``price`` - (``book.bid_px`` + ``book.ask_px``)\| <= 2 x
       ``COLLAR``
     - *q*
   * - 8
     - buy: position + open buy + ``qty`` <= ``LIMIT``, sell: - position + open
       sell + ``qty`` <= ``LIMIT``, and no overfill on the same contract and
       side is applied in cycle *q* + 1
     - *q* + 1
   * - 9
     - the token bucket holds at least one token
     - *q* + 1
   * - 10
     - the order table has a free entry
     - *q* + 1

The collar compares the price with the book mid (``book`` of the request) in
half ticks, so the mid is never rounded. ``LIMIT``, position and open
quantities are those of the request's contract.

A fill or a close applied at the edge that ends cycle *q* + 1 never raises
position plus open quantity on either side, so the check in cycle *q* + 1 is
the worse of the two orders in which the fill and the order could be taken.
The one exception is an overfill (a fill larger than the order's remaining
quantity, see below), which raises the exposure of its side by the excess.
Check 8 therefore fails for every request of the overfill's contract and side
in the cycle in which the overfill reaches the totals.

A refused request changes no state. It is reported on ``event_o`` in cycle *q*
+ 2 with ``code`` ``EvRiskRefuse``, ``source`` 8 and ``data`` as below, and
``order_o.req.valid`` stays clear.

.. list-table::
   :header-rows: 1

   * - ``data`` bits
     - Content
   * - 7:0
     - code of the first failing check in the order of the table
   * - 17:8
     - one bit per failing check, bit 8 + code - 1
   * - 20:18
     - contract
   * - 21
     - side (1 for a sell)
   * - 47:22
     - zero

Passed orders
^^^^^^^^^^^^^

A passed request is on ``order_o`` in cycle *q* + 2 with ``req`` equal to the
request (``valid`` set), ``entry`` the lowest free entry of the order table in
cycle *q* + 1, ``order_id`` = {order counter, ``entry``}, where the order
counter is a 58-bit count of earlier passed orders since reset, and
``session`` equal to ``fo_i.active`` of cycle *q* + 1. At the edge that ends
cycle *q* + 1 the gate:

- marks the entry open and in the transmitter, clears its orphan flag, and
  stores its contract, side, quantity (as the remaining quantity), session and
  the order counter,
- adds ``qty`` to the open quantity of the contract and side,
- takes one token from the bucket,
- increments the order counter.

In every cycle without a passed order ``order_o.req.valid`` is clear. The
top presents ``order_o`` to the transmitter of ``order_o.session`` only.

The failover unit changes ``fo_i.active`` at the edge that ends the down cycle
*d* of a failover (or the effect cycle of a planned switch), so the new value
is seen from cycle *d* + 1. An order checked in cycle *d* + 1 or later passes
in cycle *d* + 2 or later and goes to the new session, and one checked in cycle
*d* or earlier goes to the old one, which gives the offset K = 2 between the
down cycle and the first order on the new port.

Token bucket
^^^^^^^^^^^^

The bucket holds ``TOKENS`` (16 bits), at most ``BUCKET_DEPTH``. A refill
counter runs when ``BUCKET_INTERVAL`` is nonzero. In every cycle:

- refill is 1 when ``BUCKET_INTERVAL`` is nonzero and the counter equals
  ``BUCKET_INTERVAL`` - 1, else 0,
- the counter becomes 0 when refill is 1 or ``BUCKET_INTERVAL`` is zero, and
  counter + 1 otherwise,
- the tokens become min(tokens - taken + refill, ``BUCKET_DEPTH``), where taken
  is 1 when an order passes in the cycle.

A bucket with ``BUCKET_INTERVAL`` = *N* therefore gains one token every *N*
cycles. A write to ``BUCKET_INTERVAL`` also sets the counter to zero. A write
to ``TOKENS`` sets the tokens to min(written value, ``BUCKET_DEPTH``) in place
of that cycle's update. After reset the bucket is empty with depth and interval
zero, so no order passes until the host sets them.

Order table
^^^^^^^^^^^

The table size is the ``NumOrderEntries`` field of the build configuration
``cfg_t``, a power of two from 2 to 64, and every shipped build has 64
entries. The entry field of an order, of its order ID and of the transmitter's
reports keeps its six bits in every build, so a smaller table uses only the
low entry numbers. An entry number at or above the table size that arrives
from outside names no entry. ``release_i`` with such an entry is counted in
``STRAY_RELEASES``, a host release of it is a mismatch, a response to it is an
unknown order, and an order report of it changes nothing. ``FREE_LO`` and
``FREE_HI`` read the bits past the table as zero (busy).

Each entry has two flags. *Open* means that the order's remaining
quantity is counted in the open quantity. *In transmitter* means that the
order has not yet left the transmitter. An entry is free when both flags are
clear, and only a free entry is allocated. The flags are set together when an
order passes and are cleared by these events:

.. list-table::
   :header-rows: 1

   * - Event
     - Open
     - In transmitter
   * - order report on ``sent_i`` naming the entry
     - unchanged
     - cleared
   * - ``release_i`` naming the entry (poisoned or purged order)
     - cleared, remaining quantity released
     - cleared
   * - ``RELEASE_HI`` command naming the entry's order ID
     - cleared, remaining quantity released
     - unchanged
   * - done, cancel or reject response matching the entry
     - cleared, remaining quantity released
     - unchanged
   * - host close of the entry (an orphan)
     - cleared, remaining quantity released
     - unchanged

Each entry also holds its session and an orphan flag, both described under
Failover.

Because an entry is not reused while its order is in the transmitter, the
transmitter's ``release_i`` and ``sent_i`` always name the order that they
belong to, even when the host has already released its quantity.

Either element of ``sent_i`` or ``release_i`` with ``valid`` set in cycle *x*
is applied in cycle *x* + 1, and so is the ``RELEASE_HI`` write acknowledged in
cycle *x*. Both elements are applied in the same way, whichever entry they
name. The changes take effect at the edge that ends cycle *x* + 1, where a
released remaining quantity is taken from the open quantity of the entry's
contract and side. A release (``release_i`` or the host's) of an entry that is
not open in cycle *x* + 1 releases nothing and is counted in
``STRAY_RELEASES``, and ``release_i`` still clears the entry's in-transmitter
flag. A release of the same entry from two sources in one cycle is applied and
counted once, as ``release_i[0]`` when both elements name it and as
``release_i`` when the host's names it too. The ``contract``, ``side``, ``qty``,
``session`` and ``resolve`` fields of ``release_i`` are not used.

Host release
^^^^^^^^^^^^

The host releases an order by its client order ID, the 64-bit ``order_id`` of
the order report, which holds the order counter in bits 63:6 and the entry in
bits 5:0. A write to ``RELEASE_LO`` stages ID bits 31:0. A write to
``RELEASE_HI``, acknowledged in cycle *x*, names the ID {``RELEASE_HI`` write
data, staged low word}, which is judged in cycle *x* + 1 against the entry's
stored order counter of that cycle (the counter of the entry's newest
allocation, zero when the entry has never been allocated since reset). An
entry allocated at the edge that ends cycle *x* therefore already carries the
new order's counter. The first case that applies decides:

.. list-table::
   :header-rows: 1

   * - Case in cycle *x* + 1
     - Action
     - Counted in
   * - the stored counter differs from ID bits 63:6
     - nothing changes, and ``EvReleaseMismatch`` is sent
     - ``RELEASE_MISMATCH``
   * - ``release_i`` names the same entry
     - applied once, as ``release_i``
     - as ``release_i``
   * - the entry is not open
     - nothing changes
     - ``STRAY_RELEASES``
   * - otherwise
     - open flag cleared, remaining quantity released
     - ``HOST_RELEASED``

A release written after its order has closed and its entry has been taken by a
new order therefore leaves the new order alone. ``EvReleaseMismatch``
(code 0x33, source 8) is on ``alert_o`` in cycle *x* + 2 exactly, with ``data``
the ID's bits 47:0. A host release whose ID matches is the only one that a
response judged in cycle *x* + 1 sees as a release.

A freed entry is free for checks in cycle *x* + 2 and later (requests of cycle
*x* + 1 and later), and the released quantity is out of the limit check from
the same cycle. Every change of one cycle is applied, and an entry allocated in
a cycle cannot be released in it, because it was free.

Responses
^^^^^^^^^

The two response queues work alike and independently. Queue 0 takes
``resp_i`` with the verdicts ``vbus_i`` and ``vsb_i`` of port 2, and queue 1
takes ``resp1_i`` with ``vbus1_i`` and ``vsb1_i`` of port 3. Queue *s* holds
the responses of session *s*. The rules of this section are given for one
queue, with ``resp_i``, ``vbus_i`` and ``vsb_i`` standing for that queue's
inputs, and every count and cycle is that queue's own.

A response with ``resp_i.valid`` set in cycle *c* is captured in cycle *c*. It
is lost when the response queue holds 256 responses in cycle *c* (a response
leaving in cycle *c* does not make room), or when it would open a 33rd frame
group (below). Otherwise it is stored with every field of ``resp_t`` except
``stamp``, which is not kept, and with a not-applied tag, which is set when
``fo_i.fail`` or ``fo_i.down`` of the queue's session is set in cycle *c*.

Each response holds the verdict of its frame like every other holder of a
frame ID. In cycle *c* it reads ``vsb_i`` at ``frame_id``: it is pending when
``pending`` is set, and otherwise resolved, bad when ``bad`` is set. From cycle
*c* on, the broadcast ``vbus_i`` of every cycle is applied while the response
is pending. A pending response is resolved by ``done`` with ``done_id`` equal
to its frame ID (bad when ``good`` is low), and as bad by ``start`` with
``start_id`` equal to its frame ID, because the ID was reused. ``done`` applies
when both name its ID in one cycle. Let *v* be the cycle in which the response
was resolved (*c* when the scoreboard resolved it).

Consecutive responses of one frame share a frame group. A response joins the
newest group when that group still holds a response, has the same frame ID and
has seen no ``start`` with its ID from the cycle after its first response's
capture to cycle *c*. Otherwise it opens a new group. At most 32 groups exist
at a time, counted in cycle *c*, so a group whose last response leaves in cycle
*c* still counts. The group plays no other part in the outcome, because every
response of a group has the verdict that it would have on its own.

Responses leave the queue in arrival order, at most one per cycle. A response
leaves in the first cycle *r* >= max(*v* + 1, *r*\ :sub:`prev` + 1) that is
not a host slot of the queue (see Host fill and close), where
*r*\ :sub:`prev` is the cycle in which the previous response left. It is judged
in cycle *u* = *r* + 2 against the order table of cycle *u*, after the
releases applied in cycle *u* (the entry is taken as not open when a release
of it is applied in cycle *u*). The response names entry ``order_id[5:0]``
and order counter ``order_id[63:6]``. Its outcome is the first that applies:

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - Condition
   * - 2
     - dropped
     - its verdict is bad
   * - 5
     - not a response
     - ``kind`` is not ``KindAccepted``, ``KindFill``, ``KindDone``,
       ``KindCancel`` or ``KindReject``
   * - 3
     - unknown order
     - the entry is not open, or its session is not the queue's session
   * - 4
     - stale order
     - the entry's stored order counter differs from ``order_id[63:6]``
   * - 6
     - orphan
     - the entry's orphan flag is set, and the response is not an early
       response of that entry (see Failover)
   * - 1
     - overfill
     - a fill with ``size`` above the entry's remaining quantity
   * - 0
     - applied
     - otherwise

Only outcomes 0 and 1 of a response without the not-applied tag change state.
A tagged response is judged in the same way, and its outcome is reported, but
it never changes state. With *m* the entry's remaining quantity in cycle *u*
and *s* = ``size``:

- accepted changes nothing,
- a fill moves min(*s*, *m*) out of the entry's remaining quantity at the edge
  that ends cycle *u*, and at the edge that ends cycle *u* + 1 takes min(*s*,
  *m*) from the open quantity of the entry's contract and side and adds *s* to
  the position for a buy, or subtracts it for a sell. The entry stays open,
  even with nothing remaining. ``price`` and ``leaves`` are reported only,
- done, cancel and reject clear the entry's open flag at the edge that ends
  cycle *u* and take *m* from the open quantity of its contract and side at
  the edge that ends cycle *u* + 1.

An overfill moves the position by *s* but the open quantity by *m* only, so
the exposure of the fill's side grows by *s* - *m* in cycle *u* + 1, which is
the cycle in which check 8 fails for that contract and side. The position is
kept modulo 2^48.

Both queues are judged in every cycle. The two responses of one cycle always
change different entries, because each changes only an entry of its own
session. When both reach the totals of one contract in cycle *u* + 1, both
changes of the open quantity and both of the position take effect at the edge
that ends cycle *u* + 1, and check 8 in that cycle fails for each contract and
side that either overfill reaches.

Response records
^^^^^^^^^^^^^^^^

Every response that leaves queue *s* gives one record on ``resp_rec_o[s]`` in
cycle *u* + 1, with ``valid`` set, ``outcome`` the code above, ``kind``,
``frame_id``, ``order_id``, ``price``, ``size`` and ``leaves`` of the response,
``session`` = *s* and ``not_applied`` the response's tag. A host fill or close
gives a record in the same way (see Host fill and close). In every other cycle
``resp_rec_o[s].valid`` is clear. A response lost at capture gives no record.
Both elements can be valid in one cycle, and the event log takes both.

Response queue full
^^^^^^^^^^^^^^^^^^^

A lost fill leaves the position unknown, so the first lost response of either
queue sets the queue-full halt (``STATUS.queue_full``) at the edge that ends
its capture cycle *c*. Each lost response adds one to ``RESP_LOST``, two when
both queues lose one in the same cycle. When the halt rises, ``alert_o``
carries ``EvRespQueueFull`` (``data`` bits 3:0 the lost response's
``frame_id``, bits 10:8 its ``kind``, bit 16 its queue, other bits zero, and
the response of queue 0 when both queues lose one in cycle *c*) in cycle
*c* + 2, or in cycle *c* + 3 when a kill or release mismatch event takes cycle
*c* + 2. Host writes are acknowledged at least four cycles apart, so those two
events never take consecutive cycles. The halt
stays set until the host writes 1 to ``STATUS.queue_full``, which clears it at
the edge that ends the acknowledge cycle unless a response is lost in that
cycle. Responses already in the queue are applied as usual while the halt is
set.

The queue is sized for a maximum segment of minimum-length responses. A
response template places the 8-byte client order ID after the 3-byte message
header, so a response message has at least 11 bytes. A 1,522-byte frame, the
reset ``MAX_FRAME_LENGTH``, without VLAN tags or IPv4 and TCP options carries
a 1,464-byte payload. It completes at most 134 responses (one begun by the
segment before it, whose last byte is the payload's first, and 133 more),
which leaves 122 entries for the frames that arrive before that segment's
verdict. Even 183 messages of 8 bytes, the most that such a payload could
complete, would leave 73.

Kill switch and halts
^^^^^^^^^^^^^^^^^^^^^

``KILL`` set refuses every order. A write that sets ``KILL`` while it is clear,
acknowledged in cycle *w*, pulses ``kill_o`` in cycle *w* + 1, so both
transmitters purge their queued orders, which come back on ``release_i``. An
order on ``order_o`` in the same cycle as the ``kill_o`` pulse passed before
the kill. The same write puts ``EvKill`` (``data`` zero) on ``alert_o`` in
cycle *w* + 2 exactly, and the event log places it in its event queue at the
edge that ends cycle *w* + 3 unless that queue is full.

A request in cycle *q* fails check 2 when any of these is set in cycle *q* + 1:

- ``HALT``, a host bit set and cleared by writes to ``CONTROL``,
- the session halt, which is ``session_halt_i`` of cycle *q*,
- the queue-full halt,
- the failover halt, which is ``fo_i.halt`` of cycle *q* + 1.

An order refused by the failover halt reports check 2 like any other halt.
``halt_o`` in cycle *n* is the OR of the four in cycle *n*, and ``STATUS``
shows each of them. ``KILL`` and ``HALT`` stay until the host
clears them.

Position
^^^^^^^^

The position of a contract is signed 48 bits and the open quantities unsigned
40 bits. A write to ``POS_LO`` goes to a staging register. A write to
``POS_HI`` sets the position to {``POS_HI`` bits 15:0, staged low word} at the
edge that ends its acknowledge cycle, so checks in later cycles use it. A fill
that reaches the totals at the same edge is added to the written value. A read
of ``POS_LO``, ``OPEN_BUY_LO``, ``OPEN_SELL_LO``, ``FREE_LO`` or
``ORDER_COUNT_LO`` latches the upper word, which the read of the matching
``_HI`` register returns. The position reads sign-extended to 64 bits.

Failover
^^^^^^^^

Each entry of the order table holds the session of its order, which is
``fo_i.active`` of the order's check cycle *q* + 1, and an orphan flag, which
is cleared when the entry is allocated. With failover disabled the failover
unit keeps ``fo_i.fail``, ``fo_i.down`` and ``fo_i.halt`` clear, so no flag or
early mark is ever set, no early count is loaded and no response is tagged.
With ``fo_i`` zero (session 0 active), ``resp1_i``, ``release_i[1]`` and
``sent_i[1]`` idle, every entry belongs to session 0 and the gate behaves as
in release 1.1, cycle for cycle.

When ``fo_i.fail`` bit *s* is set in cycle *d*, every entry of session *s* that
is open in cycle *d* gets its orphan flag at the edge that ends cycle *d*,
whether it is in the transmitter or not. An entry allocated at that edge is
not flagged. When its session is *s*, its order reaches the transmitter of
session *s* in cycle *d* + 1, which purges it.

The transmitter of session *s* purges or poisons, in cycle *d*, every order
that it holds and whose FCS has not left, and the release of each frees its
entry as any release does. A flagged entry that is still in the transmitter
in cycle *d* is therefore freed later, unless its FCS left good at or before
*d*. Then its order report is still on its way (on ``sent_i`` in cycle *d* - 1
or later, with ``fcs_inverted`` clear), and the report clears the
in-transmitter flag as usual, which leaves the entry open and flagged. The gate
does not need the cycle of that report, because every open entry of the
session is flagged. The transmitter must give the release of a purged or
poisoned order no later than the order's report, or ``ORPHANED_s`` would count
the entry.

An *orphan* is an entry that is open and flagged. It counts in the checks like
any open entry, so its remaining quantity stays in the open quantity of its
contract and side. A venue response that names it is reported with outcome 6
and changes nothing, unless it is an early response (below). It is freed by
``release_i``, a ``RELEASE_HI`` command, a host close or an early done, cancel
or reject, and it keeps its flag after a fill, even with nothing remaining.

The responses that the venue sent before the failure are applied after their
verdict as usual. Each queue keeps an early count, which is loaded at the edge
that ends the down cycle *d* of its session with the number of the queue's
responses captured before *d* and judged in cycle *d* + 1 or later. These are
the responses held in the queue in cycle *d* (one captured in *d* is not yet
held, and one leaving in *d* still is) and the response that left in cycle
*d* - 1, if any. The count falls by one in every later cycle in which a venue
response of the queue is judged while it is nonzero, and a venue response
judged in cycle *u* is *early* when the count is nonzero in *u*. Because the
queue keeps arrival order, the early responses are exactly those captured
before the latest down cycle of the session and judged after it. The response
judged in cycle *d* is not counted, because it sees no flag of *d*.

At the same edge every entry of the session gets an early mark, which is set
for the entries that become orphans at *d* and cleared for every other entry
of the session, the orphans of an earlier failure included. Allocation clears
the mark. An early response judges the orphan flag of an entry with the early
mark as clear, so it takes outcome 0 or 1 and, without the not-applied tag,
changes the entry and the totals and is counted like any other response. A
tagged response can be early only after a second failure of its session, and
it is still never applied.

A response captured after its session was reopened that names an orphan of the
failure before the reopening takes outcome 6. Before the next down cycle it
cannot be early, because the count reaches zero before it is judged, and from
that down cycle on the orphans of the earlier failure carry no early mark. The failover unit fails only a
session that is not down, so a second down cycle of the same session always
follows a ``STANDBY`` command. A response captured before the first down cycle
that is still in the queue at the second one and names an orphan of the first
therefore takes outcome 6.

A host fill or close is judged in queue order with the early responses, so an
early fill that reaches an orphan after a host fill of the same order is
applied too. The host should resolve an orphan only after every response that
its session's queue held in cycle *d* has given its record.

``ORPHANED_0`` and ``ORPHANED_1`` count each entry of their session once after
each allocation, at the edge that ends cycle *n* + 1, where *n* is the first
cycle in which the entry is open, flagged and not in the transmitter.

A response captured by queue *s* in a cycle in which ``fo_i.fail`` or
``fo_i.down`` bit *s* is set carries the not-applied tag (see Responses). It is
judged and reported with ``not_applied`` set and never changes state. Tagged
responses of queue *s* and responses of queue *s* with outcome 6 are counted
in ``NOT_APPLIED_s`` at the edge that ends cycle *u* + 1, and in none of the
other response counters.

The failover halt (``fo_i.halt``) refuses orders with check 2 in every cycle in
which it is set. A halt that the failover unit raises at the edge that ends
the down cycle *d* refuses the orders checked from cycle *d* + 1 on, so none
passes from cycle *d* + 2 on.

Host fill and close
^^^^^^^^^^^^^^^^^^^

The host resolves an orphan by its client order ID. Writes to ``HOST_ID_LO``
and ``HOST_ID_HI`` stage the ID, and writes to ``HOST_QTY`` and
``HOST_PRICE`` the quantity and price of a fill. A write to ``HOST_FILL`` or
``HOST_CLOSE`` acknowledged in cycle *x* issues the command with the staged
values of cycle *x*, and its write data is not used. The command goes to the
queue of the session that entry ID[5:0] holds in cycle *x* (queue 0 for an
entry past the table).

Cycle *x* + 1 is a host slot of that queue. No response leaves the queue in
it, and the command takes its place, so the command is judged in cycle
*u* = *x* + 3 against the order table of cycle *u*, after the releases applied
in cycle *u*, like a response. It therefore follows every response that left
the queue in cycle *x* or earlier and precedes every one that leaves later. It
bypasses the verdict and the not-applied tag. A later command may be issued
while one is on its way, and each keeps the values staged in its own cycle
*x*. The outcome is the first that applies:

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - Condition
   * - 3
     - unknown order
     - the entry is past the table, not open, not of the queue's session, its
       stored order counter differs from ID[63:6] or its orphan flag is clear
   * - 7
     - host fill
     - ``HOST_FILL``
   * - 8
     - host close
     - ``HOST_CLOSE``

An unknown command changes nothing. A host fill of quantity *s* changes the
entry and the totals exactly as a venue fill of size *s* judged in cycle *u*,
including the overfill rule when *s* exceeds the remaining quantity *m*, where
check 8 fails in cycle *u* + 1 for the entry's contract and side. A host close
changes them as a done does. The command gives a record on ``resp_rec_o`` of
its queue in cycle *u* + 1 with ``kind`` ``KindFill`` for a fill and
``KindDone`` for a close, ``frame_id`` zero, ``order_id`` the ID, ``price`` and
``size`` the staged price and quantity for a fill and zero for a close,
``leaves`` zero, ``session`` the queue and ``not_applied`` clear. Outcomes 7
and 8 are counted in ``HOST_RESOLVED`` and host commands with outcome 3 in
``HOST_UNKNOWN``, both at the edge that ends cycle *u* + 1.

Registers
^^^^^^^^^

A register write takes effect at the edge that ends its acknowledge cycle.
Contract *c* uses the block at 0x100 + 0x20 x *c*. An access to a contract
block at or above ``NumContracts``, or to any offset not listed, answers with
``err``. Writes to read-only registers are acknowledged and ignored, reads of
write-only registers return zero, and the write strobes are ignored. Counters
are 32 bits and wrap, and each counts its events one cycle after they happen.
Responses of both queues without the not-applied tag are counted in
``RESP_APPLIED``, ``RESP_DROPPED`` and ``RESP_IGNORED`` (outcomes 3 to 5) at
the edge that ends cycle *u* + 1, lost responses in ``RESP_LOST`` at the edge
that ends cycle *c* + 1, and host releases in ``HOST_RELEASED``,
``STRAY_RELEASES`` and ``RELEASE_MISMATCH`` at the edge that ends cycle
*x* + 2. A counter whose events occur in both queues or both release inputs in
one cycle advances by two. ``RESP_LEVEL`` reads the number of responses in
each queue.

.. csv-table:: Risk gate registers
   :file: ../regs/risk.csv
   :header-rows: 1

Reset
^^^^^

Reset clears every register to its reset value: kill and halts clear, every
limit and size zero, the bucket empty, every order table entry free with its
session 0 and its orphan flag and early mark clear, both response queues
empty and both early counts zero, positions, open quantities, the order
counter and the counters zero, and no host command in flight. Requests and responses in flight are dropped, and
``resp_i`` and ``resp1_i`` are not captured while the gate is in reset. With ``MAX_SIZE`` and
``LIMIT`` zero every order is refused until the host sets them.
