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
   * - DR-7
     - a gain near 1/32 and 40 observations held 15 LSB above the level
   * - bursts
     - 2 to 8 contracts observed in consecutive cycles, the last in
       round-robin order frozen after it became ready and released after the
       others
   * - capture during an update
     - every fourth single update, a capture 40 cycles after the observation
   * - initialization during an update
     - an initialization of the contract 60 cycles after its observation
   * - reset during an update
     - a reset 70 cycles after an observation, a register read in the first
       cycle after reset, and one more update from the cleared state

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
     - ``basis_o`` holds the old snapshot in cycle *s* + 148 and the new one
       in *s* + 149, with *s* from the round-robin order of the unit
       specification
   * - registers
     - ``BASIS``, ``INTERVAL`` and ``INNOVATION`` after each update, and
       ``UPDATES`` and ``CANCELLED`` at the end
   * - capture during an update
     - returns the state before the update
   * - freeze
     - a frozen contract keeps its snapshot and ``OBS_STATUS.ready`` until
       the bit is cleared, and starts in the cycle after the write
   * - cancel
     - the snapshot and state are the initialized ones after the update's
       cycle *u*
   * - accuracy
     - the generator fails when a tracking or DR-7 snapshot of the reference
       is more than 2 LSB from the double filter's published basis, so the
       RTL, equal to the reference bit for bit, meets the bound on those
       updates

The assertions of the units (fixed update length, one take per cycle, a take
only from a full ready slot, a normalized reciprocal operand, a level gain
between 0 and 1) run in every simulation. The testbench has a cycle watchdog.
