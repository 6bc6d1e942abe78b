Basis filter
------------

The basis filter has a testbench of its own in ``dv/kalman``. It drives one
``lpt_kalman`` of the default build (8 contracts) through its register bus
and ``obs_i``, with every verdict scoreboard empty, so each observation is
ready at the end of the cycle that carries it. ``make test-kalman`` runs it on
seeds 1 to 3.

Expected values come from ``kalman_ref.py``, a Python version of the update
arithmetic and of the double-precision reference filter, written from the
unit specification. ``gen_vectors.py`` draws the parameters, initial states,
stamps and observations of a seed, runs the reference on them and writes the
vectors with the expected state after every initialization and update.

Scenarios
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Scenario
     - Stimulus
   * - single updates
     - 160 observations, one at a time, on contracts with random state and
       parameters, a zero covariance and zero noise (*S* = 0), zero *R*
       (*K0* = 1), staged values beyond 64 bits, and stamps that repeat, go
       back, or jump by 4 to 7 seconds
   * - tracking
     - two contracts observe a simulated basis (a level walk of 0.1 tick per
       root second, a slow drift walk and observation noise of 0.1 to 1 tick)
       beside the double-precision filter
   * - bursts
     - 2 to 8 contracts observed in consecutive cycles, the last in
       round-robin order frozen after it became ready and released after the
       others
   * - seed intervals
     - both ends of each of the 256 seed intervals (mantissa
       2^32 + 2^24 *i* and 2^32 + 2^24 (*i* + 1) - 1), each with *S* shifted
       by a random exponent and split at random between *P00* and *R*
   * - limits
     - extreme states, parameters, observations and intervals (saturated
       stamps included), each an initialization and two updates, drawn until
       every limit that can act has acted at least once
   * - DR-7
     - a gain near 1/32 and 40 observations held 15 LSB above the level
   * - capture during an update
     - every fourth single update, a capture 12 cycles after the observation,
       read back across the update's write-back
   * - freeze during an update
     - every fifth single update, ``FREEZE`` of its contract written 6 cycles
       after the observation and cleared after the write-back
   * - initialization during an update
     - an initialization of the contract 20 cycles after its observation
   * - reset during an update
     - a reset 25 cycles after an observation, a register read in the first
       cycle after reset, and one more update from the cleared state

The limits are the saturations and clamps of the update arithmetic, each side
counted apart: the sums of steps 1 to 5 and 11 to 16 at either end, *P00*
and *P11* clamped at zero after the prediction and *P11* after the update,
*S* at 2^63 - 1, a zero *S*, and *K0* at 2^62. The generator fails when one
of them has not acted. Some cannot act, and are left out for the reasons
below.

.. list-table::
   :header-rows: 1

   * - Limit
     - Reason it cannot act
   * - the products of steps 1 and 4, either end
     - *dt* is below 2^32 and the other operand at most 2^63 in magnitude,
       so the product shifted by 32 stays in range
   * - *P01* of step 1 at the lower end, *P11* of step 5 at the lower end
     - *P11* is never negative after an update, and an interval follows an
       update
   * - *P00* of step 3, either end, and of step 4 at the lower end
     - *P00* is at most 2^56 after an update and zero or more after step 4,
       and the first update after an initialization has an interval of zero
   * - *L* of step 12 at the upper end
     - *z* x 2^32 is at least 2^32 below the largest level, so the gain
       moves the level at most to it
   * - the product of step 16 at the lower end, *P11* of step 16 at either
       end
     - *K1* has the sign of *P01*, so the subtracted product is never
       negative and *P11* stays in range

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - state
     - the 15 capture words after every initialization and update equal the
       reference, bit for bit
   * - publication
     - ``basis_o`` holds the old snapshot in cycle *s* + 47 and the new one
       in *s* + 48, with *s* from the round-robin order of the unit
       specification
   * - registers
     - ``BASIS``, ``INTERVAL`` and ``INNOVATION`` after each update, and
       ``UPDATES`` and ``CANCELLED`` at the end
   * - capture during an update
     - returns the state before the update
   * - freeze
     - an update under way when its contract is frozen writes in *s* + 47,
       and a frozen contract keeps its snapshot and ``OBS_STATUS.ready``
       until the bit is cleared, and starts in the cycle after the write
   * - cancel
     - the snapshot and state are the initialized ones after the update's
       cycle *u*
   * - accuracy
     - the generator fails when a tracking or DR-7 snapshot of the reference
       is more than 2 LSB from the double filter's published basis, so the
       RTL, equal to the reference bit for bit, meets the bound on those
       updates

A vector file holds about 750 updates, and a run makes about 27,800 checks.
The testbench was seen to fail with 267 errors against vectors from a copy of
the reference that rounds *e2* instead of taking its floor.

The assertions of the units (fixed update length, one take per cycle, a take
only from a full ready slot, a normalized reciprocal operand, a level gain
between 0 and 1) run in every simulation. The testbench has a cycle watchdog.
