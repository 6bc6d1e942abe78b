Session failover
~~~~~~~~~~~~~~~~

``lpt_failover`` holds the state of the two order sessions (session 0 on
port 2, session 1 on port 3) and decides which of them takes the orders that
pass the risk gate. Each session is down, standby or active, and at most one
is active. When the active session fails with failover enabled, the unit puts
it down and makes the standby session active, or halts trading when there is
no standby. The host moves a session from down to standby and makes a standby
session active by commands. The unit drives ``fo_o`` to the risk gate and to
both transmitters, which resolve the orders of a session that goes down (see
the order transmitter).

After reset session 0 is active, session 1 is down and failover is disabled.
With failover disabled a failure changes nothing in this unit, and the session
unit sets its own session halt as in release 1.1.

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
   * - ``fail_i``
     - in
     - 2 x ``sess_fail_t``
     - element *s*: failure of session *s* from its session unit, with its
       cause
   * - ``link_up_i``
     - in
     - 1
     - port 3 has block lock and no hi-BER, as its PCS reports it
   * - ``fo_o``
     - out
     - ``fo_state_t``
     - failover state, from registers except ``fail``, which follows
       ``fail_i`` in the same cycle
   * - ``event_o``
     - out
     - ``event_t``
     - failover events, source 16 (``EvSrcFailover``), from a register
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``req_t``, ``rsp_t``
     - register bus, region 0xE instance 2

Cycles
^^^^^^

A failure reaches the unit in its down cycle *d*, the cycle in which
``fail_i[s].valid`` is set. The session unit gives ``fail_i`` from a register,
and the unit passes a taken failure on to ``fo_o.fail`` in the same cycle. A
command is a write to ``COMMAND`` acknowledged in cycle *w*, and its effect
cycle is *m* = *w* + 1. The unit decides on the failures of cycle *d* and the
command of cycle *m* together when *d* = *m*, and every change of state takes
effect at the edge that ends that cycle, so it is seen from cycle *d* + 1 (or
*m* + 1) on.

.. list-table:: ``fo_o`` fields
   :header-rows: 1

   * - Field
     - Value in cycle *x*
   * - ``enable``
     - ``CONTROL.enable``
   * - ``active``
     - the session that takes the orders checked by the risk gate in cycle *x*
   * - ``halt``
     - the failover halt, while failover is enabled
   * - ``fail[s]``
     - 1 when *x* is the down cycle *d* of session *s* and failover is enabled
   * - ``down[s]``
     - 1 when session *s* is down in cycle *x* and failover is enabled

``fail[s]`` is set in cycle *d* only, and ``down[s]`` from *d* + 1 until the
edge that ends the effect cycle of a ``STANDBY`` command for *s*. With failover
disabled ``fail``, ``down`` and ``halt`` are 0 and ``active`` is the host's
choice (session 0 after reset). The states are kept while failover is
disabled and show in ``STATUS``, and they act on ``fo_o`` again when it is
enabled.

The risk gate gives an order the session ``fo_o.active`` of its check cycle
*q* + 1 and refuses it with ``fo_o.halt`` of the same cycle, and the order
passes in cycle *q* + 2. With K = 2, an order that passes in cycle *d* + 2 or
later goes to the session made active in cycle *d*, and an order that passes
in cycle *d* + 1 or earlier goes to the old one, which purges it when it is
down. The same holds for a command with *m* in place of *d*, so after a
``SWITCH`` acknowledged in cycle *w* the first order on the new port is one
that passes in cycle *w* + 3. A failover halt set at the edge that ends
cycle *d* refuses the orders that pass from cycle *d* + 2 on.

Failure causes
^^^^^^^^^^^^^^

A session unit reports a failure only while its own ``CONTROL.enable`` is set
and its session halt is clear. Its ``fail_o.valid`` is set for one cycle, the
down cycle *d* below, with the cause.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Down cycle *d*
   * - venue reset (RST or SYN with a good verdict)
     - 1 (``FailReset``)
     - the first cycle in which the session halt reads set with failover
       disabled, *v* + 1 for the verdict cycle *v*
   * - venue close (FIN with a good verdict)
     - 2 (``FailClose``)
     - as for a reset
   * - receive gap (out-of-order segment with a good verdict)
     - 3 (``FailGap``)
     - as for a reset
   * - lost response
     - 4 (``FailLost``)
     - the first cycle in which the session halt reads set with failover
       disabled, *v* + 1 for a marked segment and *p* + 1 otherwise
   * - receive timeout
     - 5 (``FailTimeout``)
     - *r* + ``TIMEOUT`` + 1 for the timer's last restart in cycle *r*
   * - port 3 link loss (session 1 only)
     - 6 (``FailLink``)
     - *n* + 1, where *n* is the first cycle in which port 3's PCS reports no
       block lock or hi-BER

The loss of port 2's link is not a session failure. A failure input is taken
when failover is enabled in cycle *d* and the session is not down in cycle *d*
(after the changes at the edge that ends cycle *d* - 1). Only a taken failure sets
``fo_o.fail``, and a failure of a session that is already down is ignored, as
is every failure while failover is disabled.

States
^^^^^^

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - ``SessDown``
     - the session's orders are purged and no order starts on its port, host
       frames can still be sent there
   * - 1
     - ``SessStandby``
     - open, no orders, ready to take over
   * - 2
     - ``SessActive``
     - takes the passed orders

A taken failure acts at the edge that ends cycle *d*. The first row that
applies decides.

.. list-table::
   :header-rows: 1

   * - Taken failures in cycle *d*
     - Result
     - Events
   * - both sessions
     - both down, failover halt set
     - ``EvSessionDown`` for 0 and 1, ``EvNoStandby``
   * - the active session *s*, the other session *t* standby and, for *t* = 1,
       ``link_up_i`` set in cycle *d*
     - *s* down, *t* active, ``active`` = *t*, ``FAILOVERS_s`` counts
     - ``EvSessionDown``, ``EvFailover``
   * - the active session *s*, otherwise
     - *s* down, failover halt set, ``active`` unchanged
     - ``EvSessionDown``, ``EvNoStandby``
   * - the standby session
     - down, the active session unchanged
     - ``EvSessionDown``

Each session that goes down stores its cause in ``STATUS`` and counts in its
``DOWN_s`` counter. In a failover, session 0 as the target has no link
condition beyond not being down. Failback is only by host commands.

Host commands
^^^^^^^^^^^^^

A write to ``COMMAND`` with byte strobe 0 set gives the command in
``COMMAND.op`` for the session in ``COMMAND.session``, and op 0 gives none.
Commands act in the same way with failover enabled or disabled.

.. list-table::
   :header-rows: 1

   * - Op
     - Command
     - Taken when, in cycle *m*
     - Result at the edge that ends cycle *m*
   * - 1
     - ``STANDBY``
     - the session is down
     - the session is standby, ``EvSessionStandby``
   * - 2
     - ``SWITCH``
     - the session is standby and, for session 1, ``link_up_i`` is set
     - the session is active and ``active`` names it, the session that was
       active becomes standby (a down session stays down), ``SWITCHES``
       counts, ``EvHostSwitch``
   * - 3
     - ``HALT_CLEAR``
     - a session is active
     - the failover halt is clear, no event

A command that is not taken is refused. It changes nothing, counts in
``REFUSED`` and gives ``EvSwitchRefused`` with its reason, the first that
applies:

.. list-table::
   :header-rows: 1

   * - Reason
     - Case
   * - 5
     - ``fail_i`` of either session is valid in cycle *m* with failover
       enabled, whatever the state of its session
   * - 1
     - ``SWITCH`` to a session that is not standby
   * - 2
     - ``STANDBY`` of a session that is not down
   * - 3
     - ``SWITCH`` to session 1 while ``link_up_i`` is clear
   * - 4
     - ``HALT_CLEAR`` while no session is active

A ``HALT_CLEAR`` while the halt is clear and a session is active does
nothing. To recover from a failover halt the host opens a session with host
frames on its port, then gives ``STANDBY``, ``SWITCH`` and ``HALT_CLEAR`` for
it.

Same-cycle cases
^^^^^^^^^^^^^^^^

* A failure and a command with *d* = *m*: the failure acts as without the
  command, and the command is refused with reason 5.
* A failure with *d* = *m* + 1 sees the state after the command, so after a
  ``SWITCH`` the old session, now standby, fails as a standby session.
* A command with *m* = *d* + 1 sees the state after the failure, so a
  ``SWITCH`` to the session that has just taken over is refused with
  reason 1.
* Both sessions failing in one cycle put both down and set the halt.
* A ``CONTROL`` write acknowledged in cycle *d* - 1 decides whether the
  failure of cycle *d* is taken, because failover must be enabled in cycle
  *d*, and one acknowledged in cycle *d* acts after it.
* A failure in the cycle of a kill: both transmitters purge as the order
  transmitter section gives.

Events
^^^^^^

The events of one decision cycle *x* (*d* or *m*) enter an eight-entry event
queue at the edge that ends cycle *x*, in the order ``EvSessionDown`` of
session 0, ``EvSessionDown`` of session 1, ``EvFailover`` or ``EvNoStandby``,
and the command's event. The queue sends one event per cycle on ``event_o``,
the first of cycle *x* in cycle *x* + 2 when the queue was empty. An event
that does not fit, with the queue counted as in cycle *x* (the event that
leaves in cycle *x* still takes its entry), is dropped and counted in
``EVENTS_DROPPED``.
``data`` bits not listed are zero.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - ``data``
   * - 0x52
     - ``EvSessionDown``
     - bit 0 session, bits 6:4 cause, bits 9:8 the session's state in cycle
       *d*
   * - 0x53
     - ``EvFailover``
     - bit 0 the session that went down, bit 4 the session that took over
   * - 0x54
     - ``EvNoStandby``
     - bit 0 the active session that went down, bits 9:8 the other session's
       state in cycle *d*
   * - 0x55
     - ``EvHostSwitch``
     - bit 0 the session that was named by ``active``, bit 4 the new active
       session
   * - 0x56
     - ``EvSwitchRefused``
     - bits 1:0 op, bit 4 session, bits 9:8 the session's state in cycle
       *m*, bits 15:12 reason
   * - 0x57
     - ``EvSessionStandby``
     - bit 0 session

Registers
^^^^^^^^^

.. csv-table:: Failover registers
   :file: ../regs/failover.csv
   :header-rows: 1

Register access follows the rules of the receive PCS (acknowledge in the cycle
after the request, writes at the edge that ends the ``ack`` cycle, byte
strobes on RW fields, writes to read-only registers ignored, ``err`` for
unmapped offsets). A read returns the value of the request cycle. Counters are
32 bits and wrap, and each counts at the edge that ends its decision cycle.

Reset
^^^^^

Reset returns session 0 to active and session 1 to down, disables failover,
clears the halt, the stored causes, the counters and the event queue, and
forgets a command on its way. ``fo_o`` is zero in reset and
``event_o.valid`` is low in reset and in the first cycle after it.
