Job sequencing and adaptation rules
===================================

The job sequencer ``sdf_job_seq`` runs the adaptation engine of *Adaptation
engine*. It is placed in the register file and divides time into slots of
one programmed length. In each slot it adapts the branch that the
observation scheduler grants, runs one software build, or stays idle. In an
adaptation slot it points the observation switch at the branch, waits for
the switch to settle and then starts the capture unit, alignment, the
accumulator, the solver and the LUT builder in turn on one capture buffer.
If every unit reports ``OUTCOME_OK``, the coefficient bank of the branch
swaps at the end of the slot. The sequencer records the outcome of every
slot and build in the engine branch registers, raises the engine events of
the branch, and owns the shadow bank of the branch while it works on it.

The outputs come from registers, except the live coefficient state in
``readback``, which passes straight through. "Clock ``n``" is one clock
period, and a signal that is high in clock ``n`` is high for the whole
period. An input is taken at the edge that ends its clock, so the sequencer
answers the inputs of clock ``n`` in clock ``n + 1`` at the earliest.

Ports
-----

``NB`` is ``CFG.num_branches``. Every struct is a type parameter with the
``sdf_pkg`` type below as its default.

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset.
   * - ``sched_cfg``
     - in
     - ``sched_cfg_t``
     - ``ENABLE`` bits, ``ENG_SLOT_LEN`` and ``ENG_SETTLE``.
   * - ``cap_cfg``
     - in
     - ``cap_cfg_t``
     - ``capture_words``, the capture length in words.
   * - ``eng_cfg``
     - in
     - ``eng_cfg_t``
     - Engine settings from the register file.
   * - ``slot_cfg``
     - out
     - ``eng_cfg_t``
     - Copy of ``eng_cfg`` taken in clock ``W`` of the last adaptation or
       build slot. Every engine unit takes its settings from it.
   * - ``cmd``
     - out
     - ``eng_cmd_t``
     - Decide strobe to the scheduler, start and cancel of every unit,
       buffer control.
   * - ``evt``
     - in
     - ``eng_evt_t``
     - Scheduler answer, done strobes, buffer states.
   * - ``build_request``
     - in
     - ``[NB]``
     - High for one clock when an ``ENG_BR_CMD.BUILD`` write is accepted.
   * - ``swap_busy``, ``tripped``, ``soft_reset``
     - in
     - ``[NB]``
     - ``SWAP_BUSY``, ``TRIPPED`` and ``SOFT_RESET`` of each branch.
   * - ``coef_state``
     - in
     - ``coef_state_t [NB]``
     - Coefficient state kept by the solver.
   * - ``align_result``, ``accum_result``, ``normalized_error``
     - in
     - ``align_result_t``, ``accum_result_t``, ``fp32_t``
     - Results of the last alignment, accumulation and solve.
   * - ``engine_own``
     - out
     - ``[NB]``
     - ``ENGINE_OWN`` of each branch, to the bank, the solver and the
       register file.
   * - ``bank_cmd``
     - out
     - ``eng_bank_cmd_t [NB]``
     - Swap and rollback strobes to each coefficient bank.
   * - ``readback``
     - out
     - ``eng_branch_stat_t [NB]``
     - Engine branch registers.
   * - ``branch_evt``
     - out
     - ``eng_branch_evt_t [NB]``
     - ``ENG_OUTCOME``, ``ENG_SWAP`` and ``ENG_ROLLBACK`` strobes.
   * - ``slot_stat``
     - out
     - ``eng_slot_stat_t``
     - ``ENG_SLOT_STATUS``.
   * - ``obs_sw_sel``, ``obs_sw_strobe``
     - out
     - ``SW`` bits, ``logic``
     - Observation switch, as at ``sdf_top``.

The register file passes ``ENG_CAP_LEN`` as ``capture_words``. It must pass
half the length when the length is even and at most ``CFG.max_capture``,
and 0 otherwise, so that every bad length reaches the sequencer as a short
one.

Slot grid
---------

The grid is off after reset. It starts when, in some clock while it is off,
an ``ENABLE`` bit of a branch that the build has is high or a build is
waiting. A build waits from the clock after its request until its build
slot is chosen. The next clock is then the first slot boundary, and the
clock in which the grid starts acts as clock ``E`` below. A slot lasts
``ENG_SLOT_LEN`` clocks from its boundary, and a value below 256 acts as
256. If the last clock of a slot is ``E``, the next boundary is clock
``E + 1``.

In clock ``E`` the sequencer takes ``ENG_SLOT_LEN`` and the ``ENABLE`` bits
for the next slot and chooses what that slot does, in this order:

#. If a build is waiting, the slot is a build slot for the lowest such
   branch. The scheduler is not asked.
#. Otherwise, if an ``ENABLE`` bit is high, ``cmd.sched.decide`` is high in
   the boundary clock with ``request`` holding the ``ENABLE`` bits of clock
   ``E``. The slot is an adaptation slot for the branch that the scheduler
   grants, or an idle slot if the answer carries no grant.
#. Otherwise the grid stops, and clock ``E + 1`` is not a boundary.

The scheduler takes ``WEIGHT`` and ``ENG_BOUND`` in the boundary clock,
with ``decide``. The settings of the slot's work (``ENG_SETTLE``,
``ENG_CAP_LEN`` and every field of ``eng_cfg``) are taken in clock ``W`` of
`Slot sequence`_. A write in any other clock applies from the next clock
in which its setting is taken.

``ENG_SLOT_STATUS.COUNT`` counts the boundaries and wraps at 65,536.
``BUSY`` is high from the clock after the grant, or after the boundary of a
build slot, to the stop clock, and ``BRANCH`` names the branch of the
current or last slot. A slot starts late when the slot before it stops in
clock ``X`` at or after the clock of the late slot's grant, or at or after
the boundary of a build slot (see `Outcomes`_). A late slot counts as
running from its grant or boundary, so ``BUSY`` stays high in clock
``X + 1`` between the two slots, and ``BRANCH`` names the late slot's
branch from clock ``X + 1``. ``BUSY`` is therefore never low while a
granted slot waits to start. The scheduler answers in clock ``B + 3`` of a
boundary ``B`` (see *Observation scheduler*), and a stop comes no later
than ``E + 1``, so in the full design only a build slot can start late. A slot whose grant comes after
clock ``X`` is not late, and ``BUSY`` is low from ``X + 1`` to its grant.

The bound of the scheduler counts adaptation slots, that is scheduler
decisions. A build slot takes its boundary without a decision, so every
build delays every requesting branch by one slot, and a branch can then
wait longer than the bound in slots of the grid. Repeated builds can starve
adaptation, so builds are meant for start-up and reconfiguration.

Slot sequence
-------------

An adaptation slot on branch ``b`` runs the steps below. The scheduler
answers in clock ``G`` with ``valid`` and ``grant`` high. Clock ``W`` is
the first clock, ``G + 3`` or later, in which ``swap_busy[b]`` is low, and
``S`` is ``ENG_SETTLE`` as taken in clock ``W``. Every start command names
branch ``b``, the buffer of the slot and the ``capture_words`` of clock
``W``. In clock ``W`` the sequencer also copies ``eng_cfg`` into
``slot_cfg``, so every unit of the slot works with the settings of that
clock.

.. list-table::
   :header-rows: 1
   :widths: 6 24 30 40

   * - Step
     - Action
     - Clock
     - Detail
   * - 1
     - Ownership
     - ``G + 1``
     - ``engine_own[b]`` rises.
   * - 2
     - Wait for the bank
     - ``G + 1`` to ``W``
     - Any swap or rollback pending on the branch completes.
   * - 3
     - Checks
     - ``W``
     - Capture length, basis count and ``C_VALID``, see `Outcomes`_.
       ``slot_cfg`` takes ``eng_cfg``.
   * - 4
     - Switch
     - ``W + 1``
     - ``obs_sw_sel`` becomes ``b`` and ``obs_sw_strobe`` is high.
   * - 5
     - Settle
     - ``W + 2`` to ``W + 1 + S``
     - ``obs_sw_sel`` holds until the capture has ended.
   * - 6
     - Capture
     - ``capture.start`` in ``W + 2 + S``
     - Into buffer 0 if ``cap_stat`` shows it free in ``W + 1 + S``, else
       into buffer 1 if that one is free.
   * - 7
     - Alignment
     - ``align.start`` in the clock after the capture's ``done``
     - ``cap_ctrl.consume`` of the buffer in the same clock.
   * - 8
     - Accumulation
     - ``accum.start`` in the clock after alignment's ``done``
     -
   * - 9
     - Solve
     - ``solver.start`` with ``OP_SOLVE`` in the clock after the
       accumulator's ``done``
     - If the solver is still running the ``OP_COMMIT`` of the slot
       before, the start comes two clocks after that ``done``.
   * - 10
     - Build
     - ``build.start`` with ``OP_SOLVE`` in the clock after the solver's
       ``done``
     - The builder writes the shadow bank of branch ``b``.
   * - 11
     - Slot end
     - ``E``
     - ``bank_cmd[b].swap``, ``solver.start`` with ``OP_COMMIT`` and
       ``cap_ctrl.retire`` of the buffer, outcome ``OUTCOME_OK`` recorded.
   * - 12
     - Release
     - ``E + 1``
     - ``engine_own[b]`` falls unless ``BUILD_BUSY`` of the branch is high.

Each step goes on only when the step before it ended with ``OUTCOME_OK``.
The slot end of step 11 needs the builder's ``done`` with ``OUTCOME_OK`` in
clock ``E - 1`` or earlier, and no trip, soft reset or cleared ``ENABLE`` of
the branch from clock ``G + 1`` to ``E - 1``. The solve of step 9 is the
only step that can wait for a unit, because the ``OP_COMMIT`` of a slot
runs into the next one.

The bank takes 65 clocks for the swap of clock ``E`` (see *DPD and PA
protection*, section Swap and rollback). ``swap_busy[b]`` is high from
``E + 1`` to ``E + 65``, and the new table shows in ``BR_STATUS`` from clock
``E + 66``, the first clock in which ``swap_busy[b]`` is low, which this
document calls the flip. If the next slot goes to the same branch, it waits
for that swap in step 2. Settle and capture therefore never see the old
table.

Outcomes
--------

From clock ``G + 1`` the sequencer checks in every clock for the events
below, in this order of priority. The first event found in clock ``c``
ends the slot.

#. ``tripped[b]`` or ``soft_reset[b]`` high, or a trip remembered from the
   trial of the branch's table (``OUTCOME_TRIPPED``).
#. ``ENABLE`` of the branch low (``OUTCOME_CANCELLED``).
#. A ``done`` with an outcome other than ``OUTCOME_OK`` from the unit of
   the running step, or a check of step 3 or 6 that fails.
#. Clock ``E - 1`` without the builder's ``done`` with ``OUTCOME_OK`` in it
   or before it (``OUTCOME_TIMEOUT``).

.. list-table::
   :header-rows: 1
   :widths: 8 24 32 36

   * - Code
     - Outcome
     - Cause
     - Action
   * - 0
     - ``OUTCOME_OK``
     - Every step succeeded.
     - Swap and ``OP_COMMIT`` in clock ``E``.
   * - 1
     - ``OUTCOME_ILL_CONDITIONED``
     - Solver.
     - None.
   * - 2
     - ``OUTCOME_DIVERGING``
     - Solver or builder.
     - None.
   * - 3, 4
     - ``OUTCOME_ALIGN_WEAK``, ``OUTCOME_ALIGN_EDGE``
     - Alignment.
     - Rollback if ``COMPARE_PENDING`` is set.
   * - 5
     - ``OUTCOME_ERROR_GREW``
     - Solver.
     - Rollback.
   * - 6
     - ``OUTCOME_BAD_SETTINGS``
     - Step 3, when ``capture_words`` is below 512 or above
       ``CFG.max_capture / 2``, or ``basis_count`` is 0 or above
       ``CFG.max_basis``. Also alignment and the accumulator.
     - None.
   * - 7
     - ``OUTCOME_COEF_INVALID``
     - Step 3, when ``C_VALID`` of the branch is low.
     - None.
   * - 8
     - ``OUTCOME_NO_BUFFER``
     - Step 6, when neither buffer is free.
     - None.
   * - 9
     - ``OUTCOME_CLIPPED``
     - Capture.
     - Rollback if ``COMPARE_PENDING`` is set.
   * - 10, 14, 15
     - ``OUTCOME_LOW_POWER``, ``OUTCOME_OBS_INVALID``,
       ``OUTCOME_GAIN_CHANGED``
     - Capture.
     - None. The comparison stays pending.
   * - 11
     - ``OUTCOME_TRIPPED``
     - Trip or soft reset of the branch.
     - Cancel, and rollback if ``COMPARE_PENDING`` is set.
   * - 12
     - ``OUTCOME_CANCELLED``
     - ``ENABLE`` of the branch cleared.
     - Cancel.
   * - 13
     - ``OUTCOME_TIMEOUT``
     - Work not finished by clock ``E - 1``.
     - Cancel.

In clock ``c + 1`` the unit of the running step gets ``cancel``, unless it
sent its ``done`` in clock ``c``. During accumulation the cancel goes to
both alignment and the accumulator, and alignment gets it even when the
accumulator sent its ``done`` in clock ``c``, because alignment keeps serving
passes until it is cancelled or started again. Settle and the waits of
steps 2 and 11 have no unit to cancel.

The slot stops in clock ``X``, which is ``c + 1`` for the outcomes that
never roll back. In clock ``X`` the sequencer records the outcome, sends
``cap_ctrl.retire`` for a buffer that it consumed in the slot and, for a
rollback, raises ``bank_cmd[b].rollback`` and starts the solver with
``OP_ROLLBACK``. ``engine_own[b]`` falls in clock ``X + 1`` unless
``BUILD_BUSY`` is high.

A buffer that the slot captured into but did not consume is looked at in
clock ``X + 1``, after the capture's ``cancel`` has acted. If ``cap_stat``
shows it full or consuming, the sequencer retires it in clock ``X + 2``.
This catches the capture whose ``done`` arrives in clock ``c`` or in the
clock of its ``cancel``, because the capture unit frees only a buffer that
is still filling (see *Capture*, section Cancel). A capture that refuses
its data releases the buffer itself, so nothing is retired after outcomes
9, 10, 14 and 15. Every buffer of a stopped slot is therefore free or held
from clock ``X + 3`` on.

A rollback needs the bank and the solver. For outcomes 3, 4, 5, 9 and 11,
clock ``X`` is therefore the clock after the first clock, ``c`` or later,
in which ``swap_busy[b]`` is low, the solver is idle and ``engine_own[b]``
has been high for two clocks. The solver counts as idle from the clock of
its ``cancel`` or the clock after its ``done``, so ``X`` is ``c + 2`` when
the solver itself sent the outcome or was cancelled. ``COMPARE_PENDING`` is
read in the clock before ``X``, so the result of a commit that was still
running in clock ``c`` counts. The wait is at most 66 clocks.

If the wait runs past the slot end, the next boundary, its ``decide`` and
``COUNT`` come on time, but the next slot starts late. Its steps run as if
its grant had come in clock ``X + 1``, so its ``engine_own`` rises in clock
``X + 2`` at the earliest, and the lost clocks count against that slot.
Up to clock ``X``, ``ENG_SLOT_STATUS`` shows ``BUSY`` and the ``BRANCH`` of
the stopping slot.

A table is on trial from the clock ``E`` of the slot that swapped it in,
not from the flip, because the actuator uses the new table from about
``E + 55`` and a trip near the flip cannot be told apart by cause. Charging
the new table keeps a diverging table out of service at the cost of one
adaptation. The trial lasts until its ``COMPARE_PENDING`` clears, or until the clock in which a slot
that rolls it back records its outcome (clock ``X``) or a build swaps it
out, whichever comes first. The sequencer remembers a trip or
soft reset of the branch in any clock of the trial, also outside the
branch's own slots, and the next adaptation slot on the branch then stops
with ``OUTCOME_TRIPPED`` from clock ``G + 1`` and rolls the table back, even
if ``TRIPPED`` has been cleared meanwhile. Outside a trial a trip ends
nothing, and the next slot stops with ``OUTCOME_TRIPPED`` only if
``TRIPPED`` or ``SOFT_RESET`` is high in one of its own clocks from
``G + 1`` on. A remembered trip is dropped when the trial ends, in that
clock, so a slot that starts right after a rollback or a build swap, before
the store has cleared ``COMPARE_PENDING``, is not charged with a trip of
the table that was replaced. Only a trip or soft reset that is high from
its own clock ``G + 1`` on ends such a slot.

Readback and events
-------------------

A slot records its outcome in clock ``X``, or ``E`` for a swap. In that
clock the engine branch registers of the branch (see *Interface
specification*, section Engine branch registers) show the values below, and
``branch_evt[b].outcome`` is high.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Register
     - Value
   * - ``ENG_BR_OUTCOME``
     - ``CODE`` is the outcome, and ``COUNT`` is one more than before.
       ``CLAMPED`` is the builder's ``clamped`` if the builder sent its
       ``done`` in the slot, in the clock of the record at the latest,
       else 0.
   * - ``ENG_BR_DELAY``, ``ENG_BR_INV_GAIN_RE``, ``ENG_BR_INV_GAIN_IM``
     - ``align_result`` if alignment sent its ``done`` in the slot, else 0.
   * - ``ENG_BR_X_ENERGY_LO`` to ``ENG_BR_E_ENERGY_HI``
     - ``Ex`` and ``Ee`` of ``accum_result`` if the accumulator sent its
       ``done`` in the slot, else 0.
   * - ``ENG_BR_NERR``
     - ``normalized_error`` if the solver sent the ``done`` of
       ``OP_SOLVE`` in the slot, else 0.
   * - ``ENG_BR_STATUS``, ``ENG_BR_NERR_REF``
     - Live from ``coef_state`` of the solver and the sequencer's
       ``BUILD_BUSY``, except that ``coef_state`` is held while
       ``swap_busy[b]`` is high (see below).

A build records only ``CODE``, ``COUNT`` and ``CLAMPED``, and the other readback
registers keep the values of the last adaptation slot.

The store commits about 44 clocks after the slot-end swap, and rolls back
two clocks after a rollback, but the bank flips in clock ``E + 66`` or
``X + 66``, the first clock in which ``swap_busy[b]`` is low again. So that software sees the coefficients and the table change
together, the sequencer holds the ``coef_state`` part of ``readback[b]`` at
its value of the last clock in which ``swap_busy[b]`` was low, for as long
as ``swap_busy[b]`` is high, and passes it through again in the clock in
which the bank flips. The register file also holds coefficient window
accesses to the branch in that time (see *Interface specification*,
section Coefficient window). A window access that reaches the solver in the
clock of the swap or rollback request (``E`` or ``X``) or earlier is served
before the commit or rollback starts, because the solver claims the store
only from the next clock, so it returns the coefficients of the table that
is still active. The sequencer's own decisions use the live
``coef_state``. The error power of a
slot is ``Ee`` of the accumulator, and the solver forms ``ENG_BR_NERR``
from it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - High for one clock
   * - ``ENG_OUTCOME``
     - In the clock in which an outcome is recorded.
   * - ``ENG_ROLLBACK``
     - In clock ``X`` of a slot that rolls its branch back.
   * - ``ENG_SWAP``
     - In the clock after the first clock in which ``swap_busy`` is low
       again after a slot-end or build swap, so ``E + 67`` after a slot
       end.

The bit positions of the events are set in *Interface specification*,
section Events and interrupts.

Ownership
---------

``engine_own[b]`` is high from clock ``G + 1`` of an adaptation slot to its
stop clock, and whenever ``BUILD_BUSY`` of the branch is high. While it is
high the bank accepts shadow writes only from the engine, the register file
refuses ``SWAP``, ``ROLLBACK`` and ``BUILD``, and the solver refuses host
writes to the current coefficients. The only commands that reach the bank
in that time are the sequencer's own swap and rollback.

Software build
--------------

An accepted ``ENG_BR_CMD.BUILD`` write raises ``build_request[b]`` for one
clock, and ``BUILD_BUSY`` of the branch rises in the next clock. The build
takes the next slot boundary ahead of the scheduler, or starts the grid.
In the build slot starting at boundary ``B``:

#. The sequencer waits for the bank as in step 2. Clock ``W`` is the
   first clock, ``B + 1`` or later, in which ``swap_busy[b]`` is low and
   ``engine_own[b]`` has been high for two clocks.
#. In clock ``W`` it checks ``C_VALID`` (``OUTCOME_COEF_INVALID``) and
   copies ``eng_cfg`` into ``slot_cfg``.
#. ``solver.start`` with ``OP_LOAD`` follows in ``W + 1``, or two clocks
   after the ``done`` of an ``OP_COMMIT`` that is still running.
#. ``build.start`` with ``OP_LOAD`` follows in the clock after the
   ``done`` of ``OP_LOAD``.
#. In the clock after the builder's ``done`` with ``OUTCOME_OK`` the
   sequencer raises ``bank_cmd[b].swap``, starts the solver with
   ``OP_COMMIT`` and records ``OUTCOME_OK``.

The ``OP_COMMIT`` of a build writes no coefficients, because the current
coefficients were built. It clears ``PREV_VALID`` and ``COMPARE_PENDING``
(see *Adaptation engine*, section Coefficient store). The swap copies the
table in use into the rollback copy of the bank, so the previous
coefficients no longer match that copy, and a comparison that was pending
would judge a table the build has replaced. The build therefore ends any
trial, like a software swap, and a later rollback finds no previous
coefficients and clears ``C_VALID``.

A builder outcome other than ``OUTCOME_OK`` is recorded and nothing is
swapped. A build that has not finished by clock ``E - 1`` is cancelled with
``OUTCOME_TIMEOUT`` as a slot is. A trip, soft reset or cleared ``ENABLE``
does not stop a build, and the build's swap goes ahead while the branch is
tripped. Because the build ends the trial, a trip remembered during the
trial is dropped. ``BUILD_BUSY`` falls with ``ENG_SWAP`` when the build's
swap has completed, or in the clock after the outcome when there was no
swap.

Adaptation engine rules
-----------------------

These rules tie the engine to the coefficient bank and the register file.

Slot start and bank choice
~~~~~~~~~~~~~~~~~~~~~~~~~~

A swap takes effect a fixed number of clocks after its request, because the
active bank is first copied into the rollback copy. When one branch is the
only requester it gets consecutive slots, so slot k + 1 can start while the
swap that ends slot k is still pending. The settle time of a slot therefore
starts only after every pending swap or rollback on that branch has
completed, and the LUT builder's target bank is chosen at that point, not at
the slot boundary. The wait counts against the slot's own time.

Divergence that blocks its own detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A table that overdrives the power amplifier can make the next capture clip,
fail the alignment quality check, or trip the branch. Each of these refuses
the capture, so no error is computed and the normal comparison never rolls
the table back. Until a newly swapped table has passed its first comparison,
a clipped capture, an alignment refusal or a trip on that branch is treated
as divergence and rolls the branch back. An alignment refused as ambiguous
(``AMBIGUOUS`` in ``ENG_BR_DELAY``) is such a refusal, so an ambiguous delay never keeps a trial
pending. With a held delay
(``ENG_BR_LAG``) no side-peak check is made, and a spaced carrier pair is
refused only when its delay strays from the held delay, so the case
arises when software clears the held delay. A trip counts whenever it happens
in that time, also between the branch's slots and when software clears it
before the next slot. A silent or low-power capture leaves the comparison
pending.

Step limit and drive level
~~~~~~~~~~~~~~~~~~~~~~~~~~

The step limit compares the diagonal energy of the damped step, relative
to the energy of the reference, with ``ENG_STEP_LIMIT`` (*Adaptation
engine*, section Update and step limit). A term of envelope power ``p``
gives ``c_t * (K / 64)^p`` at the capture's peak node ``K``, so its
coefficients grow as ``(64 / K)^p`` on a quieter signal while the energy
of its basis term falls as ``(K / 64)^(2 p)``. The two cancel, so one
limit serves every drive, within the factor of 4 that the power-of-two
scaling leaves. ``step`` grows as ``mu^2``, and the figures below are
taken at the reset ``ENG_MU`` of 0.5. You must scale the limit by
``(mu / 0.5)^2`` when you change ``ENG_MU``.

The table gives the first ``step`` from identity coefficients with the
loop PA models and one carrier 98.28 MHz wide at 737.28 Msps. The basis is
the 12-term odd-order polynomial of the closed-loop tests (powers 0, 2 and
4 at memory lags 0 to 3), ``ENG_LAMBDA`` is 0, and the captures are 2,048
samples long. A delay fault shifts the result of the alignment by the
amount given, and the compression is applied to the observation before the
alignment.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Capture
     - Peak node
     - ``step``
   * - Nominal loop PA, branches 0 to 3
     - 30
     - 0.0062 to 0.0083
   * - PA saturation 0.72 of full scale
     - 30
     - 0.0055
   * - PA saturation 0.72 of full scale, carrier gain 1.9
     - 58
     - 0.020
   * - PA saturation 1.6 times nominal, branches 0 to 3
     - 56 to 59
     - 0.0068 to 0.011
   * - Delay off by 1/8 sample
     - 30 to 59
     - 0.027 to 0.036
   * - Delay off by 1/4 sample
     - 30 to 59
     - 0.19 to 0.22
   * - Delay off by 1/2 sample
     - 30 to 59
     - 1.2 to 1.4
   * - Delay off by one sample
     - 30 to 59
     - 9.3 to 11
   * - Observation compressed to 0.6 of its peak
     - 30 to 59
     - 0.097 to 0.21

A sweep of the carrier gain on the PA that saturates at 0.72 of full scale
moves the peak node from 30 to 60 in 16 steps. There the sound steps
reach 0.021 and the steps with a delay off by 1/8 sample 0.040, while the
least step of a compressed observation is 0.094 and that of a delay off by
1/4 sample 0.070.

The reset value of 1/16 (``0x3D800000``) passes every sound step and every
step with a delay off by 1/8 sample, which the alignment may leave on a
sound capture, and refuses every other fault above. A delay off by 1/4
sample is therefore refused. The alignment does not leave that much on a
capture within the conditions of its tolerances, also when it takes the
lower integer of a delay whose fraction lies just above one half (see
*Adaptation engine*, section Fractional delay). The figures are measured by ``make test TEST_ARGS="-k
step_limit_model"``. A limit raised above the steps of a compressed
observation lets them through, and such a table is rolled back only if the
next slot's error grows by more than ``ENG_ERR_RATIO``.

LUT entries beyond the signal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A solve fits the LUTs only up to the largest amplitude in its slot's
stream, at LUT index ``K`` over the stream samples ``n = 3`` to
``Nu + 2``, so the fit node ``K + 1`` is the highest node that the fit
saw. The slot's table follows the polynomial up to the node limit ``L``,
a fixed margin of nodes above the fit node, and every LUT holds its entry
of node ``L`` above it. The margin is there because the signal outside the
capture has larger peaks than the capture, and a gain held flat just above
the fit node costs ACLR on them. An entry above the fit node that the
polynomial drives past the entry range is clamped to the largest magnitude
in its own phase and counted, and the slot goes on. A clamped entry at or
below the fit node ends the slot as diverging only where the table in
service followed its polynomial, that is below the held node of its LUT,
from which that LUT of the table in service is clamped or held up to node
63. The fit node and the held nodes are kept with the committed
coefficients, so a later software build of them
gives the same table. *Adaptation engine*, section LUT builder, gives the
rule and the margin.

Once a table has passed its trial, nothing reopens the trial when the
signal grows. If the signal then reaches amplitudes above the table's
limit, the table stays in use and gives those amplitudes the gain of its
limit node. The next slot on the branch captures the louder signal, fits
it up to its own fit node and swaps in a table for it, so the branch
adapts to the louder signal within the slots that follow. This holds only
while the louder observation stays below the capture's clip level, because
a clipped capture is refused and, outside a trial, nothing rolls the table
back. You must therefore set ``ENG_CLIP`` for the loudest signal that the
branch can carry. Where the table in service clamps or holds an entry at
or below the new fit node, the new table can clamp there too, and the slot
still swaps it in. The following slots see the error of the clamped
entries and pull the coefficients back into range.

Linear gain hold
~~~~~~~~~~~~~~~~

Scaling every coefficient by one complex factor changes the observation and
the alignment gain together, so the error and the update do not see it, and
the predistorter's gain and phase would drift from solve to solve. Before
the LUTs are built, the new coefficients are scaled by one complex factor so
that the correlation of the predistorter output with its input, divided by
the input energy, equals a programmed constant.

Disabling adaptation in mid-slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Clearing a branch's adaptation enable while a slot runs on that branch
cancels the slot's build and its end-of-slot swap. The engine keeps
ownership of the shadow bank until that slot has stopped, which
``ENGINE_OWN`` shows, and shadow writes and software swaps on that branch
complete with ``PSLVERR`` until then.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A software ``SWAP`` or ``ROLLBACK`` and the slot-end swap.
     - They never meet. The register file refuses the command while
       ``ENGINE_OWN`` or ``SWAP_BUSY`` is high. A command accepted just
       before ownership rises reaches the bank by clock ``G + 1``, and step
       2 waits for it.
   * - ``BUILD`` and a slot on the same branch.
     - ``BUILD`` is refused while the slot owns the branch. A build that
       was accepted earlier runs at the next boundary, and a later slot on
       the branch waits in step 2 for the build's swap.
   * - Builds waiting on several branches.
     - One build per slot, lowest branch first.
   * - ``ENABLE`` cleared and the slot-end swap.
     - Cleared in clock ``E - 1`` or earlier, the slot ends with
       ``OUTCOME_CANCELLED`` and nothing is swapped. Cleared in clock
       ``E``, the swap goes ahead and the outcome is ``OUTCOME_OK``.
   * - A trip or soft reset and the slot-end swap.
     - As for ``ENABLE``, with ``OUTCOME_TRIPPED``. A trip in clock ``E``
       leaves the swap in place, because the swap of clock ``E`` is a
       register decided in clock ``E - 1``. The new table is on trial from
       clock ``E``, so the trip is remembered and the next slot on the
       branch rolls it back. The protection ramps the output down as usual.
   * - A unit's ``done`` and a stopping event in the same clock.
     - The event decides the outcome. The unit is not cancelled, and a
       full buffer is retired in clock ``X + 2``.
   * - The capture's ``done`` in the clock of its ``cancel``.
     - The buffer is full and the cancel leaves it alone. It is retired in
       clock ``X + 2``.
   * - ``ENABLE`` cleared and set again during one slot.
     - The slot stays cancelled.
   * - A register write during a slot.
     - The sequencer takes ``capture_words``, ``ENG_SETTLE`` and
       ``eng_cfg`` in clock ``W``, and every unit uses the copy in
       ``slot_cfg``, so the write applies from clock ``W`` of the next
       adaptation or build slot. The accumulator takes the DPD lags of the
       branch at its own start.
