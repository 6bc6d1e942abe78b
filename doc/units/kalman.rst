Basis filter
~~~~~~~~~~~~

``lpt_kalman`` holds the basis filter state of every contract and publishes
each contract's basis snapshot on ``basis_o``. It takes the observations of
the decision unit, holds each one until the verdicts of the frames that were
pending when it was taken are known, and keeps the newest ready observation of
each contract. One update engine applies the ready observations, one contract
at a time in round-robin order. An update predicts the state over the interval
since the contract's last applied observation, computes the gain through a
pipelined Newton-Raphson reciprocal of the innovation variance, updates the
state and covariance, and publishes the new snapshot. The host initializes,
reads and freezes the state of each contract and sets its noise parameters.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``obs_i``
     - in
     - ``obs_t``
     - observation of the decision unit, valid for one cycle
   * - ``vbus_i[p]``
     - in
     - ``vbus_t``
     - verdict broadcast of port *p*
   * - ``vsb_i[p]``
     - in
     - ``vsb_t``
     - verdict scoreboard of port *p*
   * - ``basis_o[c]``
     - out
     - 64 bits
     - basis snapshot of contract *c*, signed Q48.16, from a register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, region 0x9

State
^^^^^

Each contract below ``NumContracts`` holds the level, the drift and the three
distinct entries of the symmetric 2x2 covariance. Each value is a signed
integer times a fixed scale. The level is 96 bits wide and the others are 64
bits wide. The level keeps 32 fractional bits beyond the published Q48.16,
and the other scales resolve a drift of 10^-15 ticks per second and the
covariance of such a drift, so that a small gain still moves the state.

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Scale
     - Unit
   * - level *L*
     - 96
     - 2^-48
     - ticks
   * - drift *D*
     - 64
     - 2^-80
     - ticks per nanosecond
   * - *P00* (level variance)
     - 64
     - 2^-48
     - ticks squared
   * - *P01* (level and drift covariance)
     - 64
     - 2^-80
     - ticks squared per nanosecond
   * - *P11* (drift variance)
     - 64
     - 2^-112
     - ticks squared per nanosecond squared

The host sees every value as three 32-bit words with the same scale, word 0
holding bits 31:0. An initialization takes the level whole and saturates each
other staged 96-bit value to 64 bits. A capture returns the 64-bit values
sign-extended to 96 bits. Each contract also holds the stamp of its last
applied observation and a flag that says whether that stamp is valid.

Snapshot
^^^^^^^^

The snapshot of contract *c* is the level rounded once to Q48.16, to nearest
with ties toward plus infinity, and saturated:

``basis_o[c]`` = sat_64((level + 2^31) >>> 32)

where ``>>>`` is an arithmetic shift and the sum is exact. The snapshot is
written at the edge that ends the cycle *u* in which the state changes, so it
is on ``basis_o`` from cycle *u* + 1 and decisions of cycle *u* + 1 and later
use it. Decisions of cycle *u* and earlier use the previous snapshot. The
snapshot of contract *c* changes only at an edge that writes an update or an
initialization of contract *c*, so no value from inside an update is ever on
``basis_o``. After reset every state value and snapshot is zero.

Initialization and read-back
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The host writes the 15 staging words and then ``CMD``. With ``op`` 1 (init),
the whole state of the contract in ``CMD.contract`` is set from the staging
words at the edge that ends the command's acknowledge cycle *w*, and the
snapshot is published at the same edge (*u* = *w*). With ``op`` 2 (capture),
the whole state of the contract is copied into the 15 capture words at the
same edge, and later reads of the capture words return one coherent state.
Initialization does not touch the contract's observations, and it clears the
contract's last-stamp flag, so the next update of the contract uses an interval
of zero. ``CMD`` with ``op``
0 or 3 or with a contract at or above ``NumContracts`` answers with ``err``
and does nothing. Staging words keep their values after a command.

Observations
^^^^^^^^^^^^

An observation of contract *c* arriving on ``obs_i`` in cycle *x* is taken
unless the contract's ``FREEZE`` bit is set, in which case it is dropped and
counted in ``FROZEN_DROPS``. Cycle *x* is *d* + 6 of the observation's decision
cycle *d* (*t* + 24 of its futures record). The value of an observation depends
on the index term and the book that the decision unit read in cycle *d*, and so
on every frame that was pending on any port in that cycle. The decision unit
passes these frames in ``obs_i.wait_set``, where bit *i* of entry *p* is
``vsb[p].pending[i]`` of cycle *d*. A frame resolved before cycle *d* is not
in the set, because a bad verdict broadcast in cycle *d* - 1 or earlier has
set the fault of its channel by cycle *d*, and the fault blocks the
observation. A frame that starts after cycle *d* is not waited for.

The decision unit takes an observation only at a book update by a live
futures record, so a fill record starts no observation. A channel with an
open fill range blocks the observations of its contracts exactly as a fault
does, from the same decision cycle, because both reach the decision unit
through the decoders' ``inhibit_o``. A bad verdict on a packet that the
decoder skipped whole sets no fault while a fill window is set, and such a
packet delivered no record, so no observation depends on it.

In cycle *x* each frame of ``obs_i.wait_set`` on port *p* is treated by
``vsb_i[p]`` of cycle *x*:

- a frame that is still pending joins the observation's wait set,
- a frame that is no longer pending and is marked bad discards the
  observation, because its bad verdict was broadcast between cycles *d* and
  *x* - 1,
- a frame that is no longer pending and is not marked bad is removed.

This relies on no claimed frame ID of ``obs_i.wait_set`` being reused
between cycles *d* and *x*. A frame pending in cycle *d* has its verdict
broadcast in cycle *d* or later, so the next frame on its port starts on
``rx_block_i`` no earlier than cycle *d* - 7. The first frame to reuse a
claimed ID is the 16th claiming frame after it, and every claiming frame takes
at least seven blocks, so that start comes well after cycle *x*. An unclaimed
frame (see the receive MAC's frame IDs) can hand its ID to the next frame
within the window. The observation then follows the frame that took the ID
over, as the rules below read, which is harmless because an unclaimed frame
carries no payload and so no price that the observation used.

The observation is also discarded when:

- its own frame (port 2, ``obs_i.frame_id``) is marked bad and not pending in
  ``vsb_i[2]`` of cycle *x*,
- a ``done`` with ``good`` clear names a frame of its wait set,
- a ``start`` names a frame of its wait set, because the ID has been reused.

A ``done`` with ``good`` set removes the frame from the wait set. The
broadcasts of cycle *x* apply to the new observation, and those of every later
cycle while it waits. An observation becomes ready at the edge that ends the
cycle in which its wait set becomes empty without a discard, or at the edge
that ends cycle *x* if its wait set is empty after the broadcasts of cycle *x*.
A discard also takes effect at the edge that ends the cycle of the broadcast.

Each contract has one pending slot and one ready slot. A taken observation
that does not become ready or discarded in its capture cycle goes to the
pending slot. An observation still waiting in the pending slot when a new one
of the same contract is taken is replaced and counted in ``REPLACED``, unless
the broadcasts of that cycle make it ready or discard it, in which case it is
counted as such. A ready observation is written to the ready slot, replacing
the one there. When two observations of a contract become ready in one cycle,
the newer one is kept and both are counted.

The update engine takes each observation from the ready slot, which clears
``OBS_STATUS.ready`` but leaves the ``READY_`` registers showing the last
observation that was ready. The ready slot of each contract can be read by the
host. Reading ``READY_VALUE_LO``
latches the value's upper word, the stamp and the frame ID into a shadow that
the other ``READY_`` registers return.

Freeze
^^^^^^

``FREEZE`` bit *c* stops contract *c* from taking observations. An observation
that is already pending keeps waiting and can still become ready. The
update engine starts no update of a frozen contract, so its newest ready
observation stays in the ready slot until the bit is cleared. An update already
started completes. A frozen contract can still be initialized.

Parameters
^^^^^^^^^^

Each contract has three noise parameters, unsigned 32-bit integers times a
fixed scale. The process noise adds *q0* x *dt* to the level variance and *q1*
x *dt* to the drift variance over an interval of *dt* nanoseconds. *R* is the
variance of an observation. An update uses the parameters as they are in its
cycle *s* + 1, so a write acknowledged in its start cycle *s* or earlier
applies to it.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Register
     - Scale
     - Unit
   * - *q0*
     - ``Q_LEVEL``
     - 2^-56
     - ticks squared per nanosecond
   * - *q1*
     - ``Q_DRIFT``
     - 2^-128
     - ticks squared per nanosecond cubed
   * - *R*
     - ``R_OBS``
     - 2^-24
     - ticks squared

Update arithmetic
^^^^^^^^^^^^^^^^^

Every value below is a signed integer in the scale given, and every product is
exact. No operand of a product is wider than 64 bits, so a product fits in a
128-bit integer. Three operators round and limit a result:

- rnd(*v*, *s*) for *s* > 0 is floor((*v* + 2^(*s*-1)) / 2^*s*), which rounds
  to nearest with ties toward plus infinity. rnd(*v*, 0) is *v*, and for
  *s* < 0 it is *v* x 2^-*s*, exactly.
- sat_n(*v*) limits *v* to the range of an *n*-bit signed integer,
  [-2^(*n*-1), 2^(*n*-1) - 1].
- pos(*v*) is max(*v*, 0).

The interval *dt* runs from the stamp of the contract's last applied
observation (*sec0*, *ns0*) to the stamp of this one (*sec1*, *ns1*). With
Delta = (*sec1* - *sec0*) x 10^9 + (*ns1* - *ns0*), computed exactly, *dt* is 0
when Delta is negative or the last-stamp flag is clear, 2^32 - 1 when Delta is
larger than that, and Delta otherwise. A stamp earlier than the last one
therefore gives an interval of zero, and the first update after reset or
initialization uses an interval of zero. The nanosecond fields are below 10^9,
as the time unit writes them. An update always sets the last stamp to its
observation's stamp and sets the flag, also when the stamp went back.

The observation *z* is the signed Q48.16 ``value`` of ``obs_t`` (scale 2^-16
ticks). The update runs these steps in order, each on the results of the
steps before it. *L*, *D*, *P00*, *P01* and *P11* start as the stored state.

.. list-table::
   :header-rows: 1

   * - Step
     - Product
     - Result
   * - 1
     - *dt* x *P11*
     - *P01* = sat_64(*P01* + sat_64(rnd(*dt* x *P11*, 32)))
   * - 2
     - *D* x *dt*
     - *L* = sat_96(*L* + rnd(*D* x *dt*, 32)), and *u* = sat_64(*P01old* +
       *P01*) with *P01old* the stored *P01*
   * - 3
     - *q0* x *dt*
     - *P00* = sat_64(*P00* + rnd(*q0* x *dt*, 8))
   * - 4
     - *dt* x *u*
     - *P00* = pos(sat_64(*P00* + sat_64(rnd(*dt* x *u*, 32))))
   * - 5
     - *q1* x *dt*
     - *P11* = pos(sat_64(*P11* + rnd(*q1* x *dt*, 16))), *S* =
       min(*P00* + *R* x 2^24, 2^63 - 1), and *y* = sat_64(rnd(*z* x 2^32 -
       *L*, 16))
   * - 6
     - *a* x *r0*
     - *e1* = 2^34 - *a* x *r0*
   * - 7
     - *r0* x *e1*
     - *r1* = *r0* x 2^14 + rnd(*r0* x *e1*, 20)
   * - 8
     - *x* x *r1*
     - *e2* = floor((2^56 - *x* x *r1*) / 2^20)
   * - 9
     - *r1* x *e2*
     - *r2* = *r1* x 2^8 + rnd(*r1* x *e2*, 28)
   * - 10
     - *P00* x *r2*
     - *K0* = min(rnd(*P00* x *r2*, 32 - *h*), 2^62)
   * - 11
     - *P01* x *r2*
     - *K1* = sat_64(rnd(*P01* x *r2*, 54 - *h*))
   * - 12
     - *K0* x *y*
     - *L* = sat_96(*L* + rnd(*K0* x *y*, 46))
   * - 13
     - *K1* x *y*
     - *D* = sat_64(*D* + sat_64(rnd(*K1* x *y*, 24)))
   * - 14
     - *K0* x *R*
     - *P00* = rnd(*K0* x *R*, 38)
   * - 15
     - *K1* x *R*
     - *P01* = sat_64(rnd(*K1* x *R*, 16))
   * - 16
     - *K1* x *P01*
     - *P11* = pos(sat_64(*P11* - sat_64(rnd(*K1* x *P01*, 40))))

Steps 1 to 5 are the prediction. *L* after step 2 is the predicted level, and
step 4 uses *P01* after step 1. *S* is the innovation variance at scale 2^-48
and *y* the innovation at scale 2^-32 ticks. Step 15 uses *K1* and step 16 uses
*P01* as they are after step 11, so *P01* in step 16 is the predicted value.
The results of steps 12, 14 and 16 always fit the ranges shown, so those
steps need no other limit.

The gain divides by *S* through a reciprocal of its mantissa. With *b* the
index of the most significant set bit of *S*, the shift is *h* = 62 - *b* (0
to 62), the mantissa is *x* = floor(*S* x 2^*h* / 2^30), between 2^32 and
2^33 - 1, and the reciprocal *r2* of *x* is held at scale 2^-32, so *x* x *r2*
is near 2^64. The seed *r0* = *T*[*i*] is read from a table at *i*, bits 31:24
of *x*, where

*T*[*i*] = floor((2^20 + 513 + 2 *i*) / (2 (513 + 2 *i*)))

is 2^19 / (513 + 2 *i*) rounded to nearest, a 10-bit value from 513 to 1022,
at scale 2^-10. Two Newton-Raphson iterations (steps 6 to 9) follow, each at
the precision that it needs. The first takes only the upper 25 bits of the
mantissa, *a* = floor(*x* / 2^8), and gives *r1* at scale 2^-24. The second
takes the whole mantissa, keeps the residual *e2* at scale 2^-36 and gives
*r2*. *K0* is the level gain at scale 2^-62 and *K1* the drift gain at scale
2^-72 per nanosecond.

Every value of steps 6 to 9 stays within the range below for every mantissa
from 2^32 to 2^33 - 1, so these steps need no limit. The ranges were found by
running the four steps on every mantissa.

.. list-table::
   :header-rows: 1

   * - Value
     - Range
     - Width
   * - *r0*
     - 513 to 1022
     - 10, unsigned
   * - *a*
     - 2^24 to 2^25 - 1
     - 25, unsigned
   * - *e1*
     - -39,844,936 to 40,763,392
     - 27, signed
   * - *r1*
     - 8,388,576 to 16,777,152
     - 24, unsigned
   * - *e2*
     - -6,117 to 388,534
     - 20, signed
   * - *r2*
     - 2^31 to 2^32
     - 33, unsigned

When *S* is zero (zero level variance and zero *R*), *K0* and *K1* are zero
and steps 6 to 16 leave the predicted state as it is. With all noise
parameters and the covariance zero, an update therefore changes only the level,
by the drift over the interval, and the host-initialized basis stays where it
is when the drift is zero as well. The innovation *y* is still computed and
reported.

Accuracy
^^^^^^^^

The reference filter runs the same equations in double precision, on the same
observations and intervals, starting from the initialized state converted to
the nearest double (exactly, when each value has at most 53 significant bits):

- *L* += *D* *dt*, *P01* += *dt* *P11*, *P00* = pos(*P00* + *dt* (*P01old* +
  *P01*) + *q0* *dt*), *P11* = pos(*P11* + *q1* *dt*),
- *S* = *P00* + *R*, and when *S* is positive, *K0* = *P00* / *S*, *K1* =
  *P01* / *S*, *y* = *z* - *L*,
- *L* += *K0* *y*, *D* += *K1* *y*, *P00* = *K0* *R*, *P01* = *K1* *R*,
  *P11* = pos(*P11* - *K1* *P01*) with the predicted *P01*,

in ticks and nanoseconds. Its published basis is its level rounded to the
nearest Q48.16 value.

The reciprocal *r2* is within 2^-31.8 of 2^64 / *x*, relative to it, for
every mantissa, and the mantissa drops less than 2^-32 of *S*, so the gains
carry a relative error of about 2^-31. The fixed-point snapshot is required to stay within 2 LSB of the
reference filter's published basis while the innovation stays within 2^12
ticks, *S* between 2^-16 and 2^8 ticks squared, *P11* at most 2^-50 ticks
squared per nanosecond squared and the drift within 2^-18 ticks per
nanosecond. Outside these ranges a saturated drift or covariance can make the
two filters part. Any fair-value difference comes from the basis alone,
because both use the same index term.

Update engine
^^^^^^^^^^^^^

The engine runs one update at a time, and every update takes exactly 48
cycles. In a cycle *s* in which it is free, it starts an update of the first
contract, in round-robin order from the contract after the one it started
last (contract 0 after reset), whose ready slot holds an observation and whose
``FREEZE`` bit is clear. It takes the observation out of the ready slot at the
edge that ends cycle *s*. An observation that becomes ready at that edge stays
in the slot. The update reads the state and the last stamp at the edge that
ends cycle *s* + 1, and writes the new state, the last stamp and the snapshot
at the edge that ends cycle *u* = *s* + 47, so the snapshot is on ``basis_o``
and used by decisions from cycle *s* + 48 on. The engine is free again in
cycle *s* + 48. The length does not depend on the values, and a zero *S* only
keeps steps 12 to 16 from writing.

.. list-table:: Update engine bounds
   :header-rows: 1

   * - Bound
     - Cycles
   * - update length, cycles *s* to *u*
     - 48
   * - from the ready edge of cycle *x* to the start, any load
     - at most 48 x ``NumContracts``
   * - from the ready edge of cycle *x* to the snapshot on ``basis_o``, any
       load
     - at most 48 x (``NumContracts`` + 1)
   * - every contract ready at the edge that ends cycle *x*, engine free:
       last write *u*
     - *x* + 48 x ``NumContracts`` (*x* + 384 for 8 contracts)

An observation that becomes ready at the edge that ends cycle *x* can start in
cycle *x* + 1 at the earliest. The bounds hold unless a newer observation of
the same contract replaces it in the ready slot first. When every contract
becomes ready at the same edge and the engine is free, the updates start in
cycles *x* + 1, *x* + 49 and so on, in round-robin order, and the last one
writes within eight update lengths in the full build.

An initialization of the contract under update, acknowledged in any cycle from
*s* to *u*, cancels the update. The update then writes nothing, its
observation is lost, and ``CANCELLED`` counts it. A capture acknowledged in
cycle *w* copies the state as it is in cycle *w*, so a capture in cycle *u*
returns the state before the update. A ``FREEZE`` write does not stop an update
that has started. A reset in mid-update abandons it, and the cleared state
stays.

Registers
^^^^^^^^^

A register write takes effect at the edge that ends its acknowledge cycle.
Contract *c* uses the block at 0x200 + 0x40 x *c*. An access to a contract
block at or above ``NumContracts``, or to any offset not listed, answers with
``err``. Writes to read-only registers are acknowledged and ignored, reads of
``CMD`` return zero, and the write strobes are ignored. Reading ``BASIS_LO``
latches the snapshot's upper word for ``BASIS_HI``, and reading
``INNOVATION_LO`` latches the innovation's upper word for ``INNOVATION_HI``.
``INTERVAL`` and ``INNOVATION`` change with the state at the edge that ends
cycle *u* of an update. Counters are 32 bits and wrap, and each adds every
event of a cycle one cycle after it. ``UPDATES`` counts a written update and
``CANCELLED`` a cancelled one, each in the update's cycle *u*.

.. csv-table:: Basis filter registers
   :file: ../regs/kalman.csv
   :header-rows: 1

Reset
^^^^^

Reset clears every state value, last stamp and its flag, snapshot, staging and
capture word, noise parameter, freeze bit, observation slot, interval,
innovation and counter, and abandons an update in progress. The round-robin
order starts again at contract 0.
