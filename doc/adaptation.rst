Job sequencing and adaptation rules
===================================

The job sequencer ``sdf_job_seq`` runs the adaptation engine of *Adaptation
engine*. It is placed in the register file and divides time into slots of
one programmed length. In each slot it adapts the branch that the
observation scheduler grants, runs one software build, or stays idle. In an
adaptation slot it points the observation switch at the branch, waits for
the switch to settle, and then starts the capture unit, alignment, the
accumulator, the solver and the LUT builder in turn on one capture buffer.
If every unit reports ``OUTCOME_OK``, the coefficient bank of the branch
swaps at the end of the slot. The sequencer records the outcome of every
slot and build, raises the engine events and owns the shadow bank of the
branch while it works on it.

The outputs are registered, except the live coefficient state in
``readback``. An input of clock ``n`` is answered in clock ``n + 1`` at the
earliest.

Ports
-----

``NB`` is ``CFG.num_branches``. Every struct is a type parameter with the
``sdf_pkg`` type as its default.

.. list-table:: Ports of ``sdf_job_seq``
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Clock and active-low asynchronous reset.
   * - ``sched_cfg``
     - in
     - ``ENABLE`` bits, ``ENG_SLOT_LEN`` and ``ENG_SETTLE``.
   * - ``cap_cfg``
     - in
     - ``capture_words``, the capture length in words.
   * - ``eng_cfg``
     - in
     - Engine settings from the register file.
   * - ``slot_cfg``
     - out
     - Copy of ``eng_cfg`` taken in clock ``W`` of the last adaptation or
       build slot. Every engine unit takes its settings from it.
   * - ``cmd``, ``evt``
     - out, in
     - Decide, start, cancel and buffer commands to the units, and their
       answers, done strobes and buffer states.
   * - ``build_request``
     - in
     - One-clock strobe of an accepted ``ENG_BR_CMD.BUILD`` write.
   * - ``swap_busy``, ``tripped``, ``soft_reset``
     - in
     - ``SWAP_BUSY``, ``TRIPPED`` and ``SOFT_RESET`` of each branch.
   * - ``coef_state``
     - in
     - Coefficient state kept by the solver.
   * - ``align_result``, ``accum_result``, ``normalized_error``
     - in
     - Results of the last alignment, accumulation and solve.
   * - ``engine_own``
     - out
     - ``ENGINE_OWN`` of each branch.
   * - ``bank_cmd``
     - out
     - Swap and rollback strobes to each coefficient bank.
   * - ``readback``, ``branch_evt``, ``slot_stat``
     - out
     - Engine branch registers, engine events and ``ENG_SLOT_STATUS``.
   * - ``slot_copy``
     - out
     - High for one clock for branch ``b`` in clock ``W`` of a slot of
       ``b``, when ``slot_cfg`` takes ``eng_cfg``.
   * - ``slot_ok``, ``slot_end``
     - out
     - Held delay updates of branch ``b`` in the clock of its record
       (`Readback and events`_). ``slot_ok[b]`` is high for an adaptation
       slot that ended with ``OUTCOME_OK``. ``slot_end[b].probe`` is the
       ``PROBE`` bit of ``ENG_BR_LAG`` that the slot took in clock ``W``,
       and 0 for a slot that stopped before ``W``.
       ``slot_end[b].solver_diverging`` is high for an adaptation slot
       whose ``OUTCOME_DIVERGING`` came from the solver, that is, whose
       builder sent no ``done``.
   * - ``obs_sw_sel``, ``obs_sw_strobe``
     - out
     - Observation switch, as at ``sdf_top``.

The register file passes ``ENG_CAP_LEN`` as ``capture_words``: half the
length when the length is even and at most ``CFG.max_capture``, and 0
otherwise, so every bad length arrives as a short one.

Slot grid
---------

The grid is off after reset. It starts in the first clock in which an
``ENABLE`` bit of a branch that the build has is high or a build waits, and
that clock acts as clock ``E`` below. A build waits from the clock after
its request until its slot is chosen. A slot lasts ``ENG_SLOT_LEN`` clocks
from its boundary, and the clock after its last clock ``E`` is the next
boundary. Values of ``ENG_SLOT_LEN`` below 256 act as 256.

In clock ``E`` the sequencer takes ``ENG_SLOT_LEN`` and the ``ENABLE`` bits
and chooses the next slot:

#. If a build waits, a build slot for the lowest such branch. The
   scheduler is not asked.
#. Otherwise, if an ``ENABLE`` bit is high, ``cmd.sched.decide`` is high in
   the boundary clock with the ``ENABLE`` bits of clock ``E``. The slot
   adapts the granted branch, or stays idle without a grant.
#. Otherwise the grid stops.

The scheduler takes ``WEIGHT`` and ``ENG_BOUND`` with ``decide``. The
settings of the slot's work (``ENG_SETTLE``, ``ENG_CAP_LEN`` and
``eng_cfg``) are taken in clock ``W`` of `Slot sequence`_. A write applies
from the next clock in which its setting is taken.

``ENG_SLOT_STATUS.COUNT`` counts the boundaries and wraps at 65,536.
``BUSY`` is high from the clock after the grant, or after the boundary of a
build slot, to the stop clock, and ``BRANCH`` names the branch of the
current or last slot. A slot starts late when the slot before it stops in
clock ``X`` at or after its grant or build boundary (see `Outcomes`_). A
late slot counts as running from its grant or boundary, so ``BUSY`` stays
high in clock ``X + 1`` and ``BRANCH`` names the late slot from then. The
scheduler answers in clock ``B + 3`` of boundary ``B`` and a stop comes by
``E + 1``, so in the full design only a build slot can start late.

Every build slot delays every requesting branch by one slot, so repeated
builds starve adaptation. Builds are meant for start-up and
reconfiguration.

Slot sequence
-------------

The scheduler grants branch ``b`` in clock ``G``. Clock ``W`` is the first
clock, ``G + 3`` or later, in which ``swap_busy[b]`` is low, and ``S`` is
``ENG_SETTLE`` of clock ``W``. Every start names branch ``b``, the slot's
buffer and the ``capture_words`` of clock ``W``.

.. list-table:: Steps of an adaptation slot
   :header-rows: 1
   :widths: 6 20 30 44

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
     - A pending swap or rollback of the branch completes.
   * - 3
     - Checks
     - ``W``
     - Capture length, basis count and ``C_VALID``. ``slot_cfg`` takes
       ``eng_cfg``.
   * - 4
     - Switch
     - ``W + 1``
     - ``obs_sw_sel`` becomes ``b`` with ``obs_sw_strobe``.
   * - 5
     - Settle
     - ``W + 2`` to ``W + 1 + S``
     - ``obs_sw_sel`` holds until the capture ends.
   * - 6
     - Capture
     - ``W + 2 + S``
     - Into buffer 0 if it is free in ``W + 1 + S``, else buffer 1 if free.
   * - 7
     - Alignment
     - After the capture's ``done``
     - ``cap_ctrl.consume`` of the buffer in the same clock.
   * - 8
     - Accumulation
     - After alignment's ``done``
     -
   * - 9
     - Solve
     - After the accumulator's ``done``
     - ``OP_SOLVE``. Two clocks after the ``done`` of the previous slot's
       ``OP_COMMIT`` if that still runs.
   * - 10
     - Build
     - After the solver's ``done``
     - ``OP_SOLVE``. The builder writes the shadow bank of branch ``b``.
   * - 11
     - Slot end
     - ``E``
     - ``bank_cmd[b].swap``, ``OP_COMMIT`` to the solver,
       ``cap_ctrl.retire`` of the buffer, ``OUTCOME_OK`` recorded.
   * - 12
     - Release
     - ``E + 1``
     - ``engine_own[b]`` falls unless ``BUILD_BUSY`` is high.

Each step follows the one before only on ``OUTCOME_OK``, in the clock after
its ``done``. The slot end needs the builder's ``done`` by clock ``E - 1``
and no trip, soft reset or cleared ``ENABLE`` from ``G + 1`` to ``E - 1``.

The bank takes 65 clocks for the swap of clock ``E`` (*DPD and PA
protection*, section Swap and rollback). ``swap_busy[b]`` is high from
``E + 1`` to ``E + 65``, and the new table shows in ``BR_STATUS`` from clock
``E + 66``, the flip. A next slot on the same branch waits for that in
step 2, so settle and capture never see the old table.

Outcomes
--------

From clock ``G + 1`` the sequencer checks every clock for the events below,
in this order, and the first one found in clock ``c`` ends the slot:

#. ``tripped[b]`` or ``soft_reset[b]``, or a trip remembered from the trial
   of the branch's table (``OUTCOME_TRIPPED``).
#. ``ENABLE`` of the branch low (``OUTCOME_CANCELLED``).
#. A ``done`` with another outcome than ``OUTCOME_OK`` from the running
   unit, or a failed check of step 3 or 6.
#. Clock ``E - 1`` without the builder's successful ``done``
   (``OUTCOME_TIMEOUT``).

A failed check of step 6 is found in clock ``W + 1 + S``.

.. list-table:: Outcome codes
   :header-rows: 1
   :widths: 8 28 32 32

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
     - Step 3 (``capture_words`` below 512 or above
       ``CFG.max_capture / 2``, or ``basis_count`` 0 or above
       ``CFG.max_basis``), alignment or accumulator.
     - None.
   * - 7
     - ``OUTCOME_COEF_INVALID``
     - Step 3, ``C_VALID`` low.
     - None.
   * - 8
     - ``OUTCOME_NO_BUFFER``
     - Step 6, neither buffer free.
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
     - Trip or soft reset.
     - Cancel, and rollback if ``COMPARE_PENDING`` is set.
   * - 12
     - ``OUTCOME_CANCELLED``
     - ``ENABLE`` cleared.
     - Cancel.
   * - 13
     - ``OUTCOME_TIMEOUT``
     - Work not finished by ``E - 1``.
     - Cancel.

In clock ``c + 1`` the running unit gets ``cancel`` unless it sent its
``done`` in clock ``c``. During accumulation both alignment and the
accumulator are cancelled, because alignment serves passes until it is
cancelled.

The slot stops in clock ``X``, which is ``c + 1`` for the outcomes that
never roll back. In clock ``X`` the sequencer records the outcome, retires
a buffer that the slot consumed and, for a rollback, raises
``bank_cmd[b].rollback`` and starts the solver with ``OP_ROLLBACK``.
``engine_own[b]`` falls in ``X + 1`` unless ``BUILD_BUSY`` is high. A
buffer that the slot captured into but did not consume is retired in
``X + 2`` if it is full or consuming in ``X + 1``, so every buffer of a
stopped slot is free or held from ``X + 3``.

For outcomes 3, 4, 5, 9 and 11 clock ``X`` is the clock after the first
clock, ``c`` or later, in which ``swap_busy[b]`` is low, the solver is idle
and ``engine_own[b]`` was high in the two clocks before it. Clock ``X``
follows this rule whether or not a rollback follows. The wait
is at most 66 clocks, and ``COMPARE_PENDING`` is read in the clock before
``X``. If the wait runs past the slot end, the next boundary comes on time
but the next slot starts late, as if granted in ``X + 1``, and the lost
clocks count against it.

A table is on trial from clock ``E`` of the slot that swapped it in, not
from the flip, because the actuator uses it from about ``E + 55`` and a trip
near the flip cannot be told apart by cause. The trial ends when its
``COMPARE_PENDING`` clears, when a slot that rolls it back records its
outcome, or when a build swaps it out. A trip or soft reset of the branch in
any clock of the trial is remembered, and the next adaptation slot on the
branch stops with ``OUTCOME_TRIPPED`` from ``G + 1`` and rolls back, even if
``TRIPPED`` was cleared meanwhile. The memory is dropped when the trial
ends. Outside a trial a slot stops on a trip only if ``TRIPPED`` or
``SOFT_RESET`` is high in one of its own clocks from ``G + 1`` on.

Readback and events
-------------------

A slot records its outcome in clock ``X``, or ``E`` for a swap. In that
clock the engine branch registers of the branch show the values below, and
``branch_evt[b].outcome`` is high.

.. list-table:: Engine branch registers at the record
   :header-rows: 1
   :widths: 34 66

   * - Register
     - Value
   * - ``ENG_BR_OUTCOME``
     - ``CODE`` is the outcome and ``COUNT`` one more than before.
       ``CLAMPED`` is the builder's count if it sent its ``done`` in the
       slot, by the clock of the record, else 0.
   * - ``ENG_BR_DELAY``, ``ENG_BR_INV_GAIN_RE``, ``ENG_BR_INV_GAIN_IM``
     - ``align_result`` if alignment sent its ``done`` in the slot, else 0.
   * - ``ENG_BR_X_ENERGY_LO`` to ``ENG_BR_E_ENERGY_HI``
     - ``Ex`` and ``Ee`` if the accumulator sent its ``done`` in the slot,
       else 0.
   * - ``ENG_BR_NERR``
     - ``normalized_error`` if the solver sent the ``done`` of
       ``OP_SOLVE`` in the slot, else 0.
   * - ``ENG_BR_STATUS``, ``ENG_BR_NERR_REF``
     - Live from the solver's ``coef_state`` and ``BUILD_BUSY``, but held
       while ``swap_busy[b]`` is high.

A build records only ``CODE``, ``COUNT`` and ``CLAMPED``.

The store commits about 44 clocks after the slot-end swap, but the bank
flips in ``E + 66`` (or ``X + 66``). So that software sees the coefficients
and the table change together, ``coef_state`` in ``readback[b]`` holds its
value from the last clock with ``swap_busy[b]`` low, and the register file
holds coefficient window accesses to the branch for the same time. A window
access that reaches the solver by the clock of the swap or rollback request
is served first and returns the coefficients of the table still active.

.. list-table:: Engine events
   :header-rows: 1
   :widths: 22 78

   * - Event
     - High for one clock
   * - ``ENG_OUTCOME``
     - In the clock in which an outcome is recorded.
   * - ``ENG_ROLLBACK``
     - In clock ``X`` of a slot that rolls back.
   * - ``ENG_SWAP``
     - In the clock after ``swap_busy`` falls after a slot-end or build
       swap, ``E + 67`` after a slot end.

Ownership
---------

``engine_own[b]`` is high from ``G + 1`` to the stop clock of an adaptation
slot, and whenever ``BUILD_BUSY`` is high. While it is high the bank takes
shadow writes only from the engine, the register file refuses ``SWAP``,
``ROLLBACK`` and ``BUILD``, and the solver refuses host writes to the
current coefficients.

Software build
--------------

An accepted ``ENG_BR_CMD.BUILD`` raises ``build_request[b]`` for one clock,
and ``BUILD_BUSY`` rises in the next. The build takes the next boundary
``B`` ahead of the scheduler, or starts the grid:

#. Clock ``W`` is the first clock from ``B + 1`` in which ``swap_busy[b]``
   is low and ``engine_own[b]`` has been high for two clocks. There
   ``C_VALID`` is checked (``OUTCOME_COEF_INVALID``) and ``slot_cfg`` is
   loaded.
#. ``OP_LOAD`` starts in ``W + 1``, or two clocks after the ``done`` of an
   ``OP_COMMIT`` that still runs.
#. The builder starts with ``OP_LOAD`` after the solver's ``done``.
#. After the builder's ``done`` with ``OUTCOME_OK`` the sequencer raises
   ``bank_cmd[b].swap``, starts ``OP_COMMIT`` and records ``OUTCOME_OK``.

The build's ``OP_COMMIT`` writes no coefficients. It clears ``PREV_VALID``
and ``COMPARE_PENDING`` (*Adaptation engine*, section Coefficient store),
so the build ends any trial and drops a remembered trip. A builder outcome
other than ``OUTCOME_OK`` is recorded and nothing swaps, and a build not
finished by ``E - 1`` ends with ``OUTCOME_TIMEOUT``. A trip, soft reset or
cleared ``ENABLE`` does not stop a build. ``BUILD_BUSY`` falls with
``ENG_SWAP``, or in the clock after the outcome when nothing swapped.

Adaptation engine rules
-----------------------

Divergence that blocks its own detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A table that overdrives the PA can make the next capture clip, fail
alignment or trip the branch, and each of these refuses the capture before
an error is computed. Until a newly swapped table has passed its first
comparison, a clipped capture, an alignment refusal (an ambiguous one
included) or a trip on that branch is therefore treated as divergence and
rolls the branch back. A trip counts whenever it happens in that time. A
silent or low-power capture leaves the comparison pending.

Step limit and drive level
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ENG_STEP_LIMIT`` is compared with the diagonal energy of the damped step
relative to the reference energy (*Adaptation engine*, section Update and
step limit), so one limit serves every drive within the factor of 4 that
the power-of-two scaling leaves. ``step`` grows as ``mu^2``, so you must
scale the limit by ``(mu / 0.5)^2`` when you change ``ENG_MU``.

The table gives the first ``step`` from identity coefficients at the reset
``ENG_MU`` on the loop PA models, with one carrier 98.28 MHz wide, the
12-term odd-order basis (powers 0, 2 and 4 at lags 0 to 3), ``ENG_LAMBDA``
0 and 2,048-sample captures, measured by
``make test TEST_ARGS="-k step_limit_model"``.

.. list-table:: First step from identity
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

On these models the reset value of 1/16 (``0x3D800000``) passes every
sound step and every step with a delay off by 1/8 sample, which the
alignment may leave on a sound capture, and refuses the other faults. A limit above the steps of a
compressed observation lets them through, and such a table is then rolled
back only if the next error grows by more than ``ENG_ERR_RATIO``.

A delay off by 1/4 sample is refused, although the alignment allows that
much when the fraction of the loop delay lies just above one half and the
lower integer delay is chosen. Such a refusal on phase 7 starts a delay
probe (*Adaptation engine*, section Delay probe), whose slot searches the
next lag and passes only a step of at most a quarter of the refused one.
The table gives the model figures behind that quarter. The starving cases
are the loop PA models above with the first memory tap replaced by
-0.08 + 0.03j and loop delays of ``D + 0.53``, ``0.55``, ``0.575``, ``0.6`` and
``0.625``, on four PAs (nominal branch 1, saturation 0.72 of full scale,
the same with carrier gain 1.9, and saturation 1.6 times nominal branch 1)
and on the 0.72 PA at carrier gains 1.38 and 1.96. The compressed cases
are the ten loop PA models with a sound delay and every capture compressed
as above, eight slots each. The figures come from closed loops of the
engine model, up to 12 slots per case, and are measured by
``make test TEST_ARGS="-k probe_model"`` (``test_loop_probe_model.py``).

.. list-table:: Steps of the delay probe
   :header-rows: 1
   :widths: 50 22 28

   * - Capture
     - ``step``
     - Probe step over refused step
   * - Starving cases, refused slot on phase 7 of ``D``
     - 0.066 to 0.14
     -
   * - Same, probe slot on ``D + 1``
     - 0.0033 to 0.030
     - 0.050 to 0.23
   * - Compressed cases, probe slot
     - 0.034 to 0.24
     - 0.28 to 2.7

Every starving case adapted by its second slot, either on phase 7 of ``D``
at once or through one probe slot, and every probe slot of a starving
case was accepted. A quarter of the refused step separates the two rows
at every drive, with margins of 8 % (0.23) and 11 % (0.28). A limit of
half ``ENG_STEP_LIMIT`` passes the same starving cases with a margin of
3 % (probe step 0.030 against 1/32 at ``D + 0.625``), which a drive that
raises every step by more than that removes. None of the ten
loop models started a probe on sound captures, and each kept its delay
of ``D + 3/8``.

A probe that fails clears the held delay, so a branch whose observation
stays compressed alternates between slots without a held delay and
refused probe slots. Of 80 compressed slots on the ten loop models, 24
were accepted with the probe and 40 without it, all on the sound delay.
The loss costs little, because a table fitted to a compressed observation
makes the leakage worse. On the 0.72 PA the worst ACLR went from -43.6 dB
to -28.8 dB over the eight slots without the probe and to -30.5 dB with
it.

A branch whose first capture is compressed and whose next one is sound
can learn a held delay 1/8 sample late, because the step of a sound
capture 1/8 sample late (0.027 to 0.036) is below a quarter of a
compressed step. Four of the ten loop models did so (ratios 0.14 to 0.23).
Such a delay is within the alignment tolerances, but the window around it
does not reach the sound delay again. ``PROBED`` of ``ENG_BR_LAG`` shows
every held delay that a probe slot set, so you should clear ``VALID``
when ``PROBED`` is set and the first slots of the branch were refused as
diverging.

The top-level test ``test_drive_probe.py`` runs the drive test's branch with
a first memory tap of -0.08 + 0.03j and a loop delay of ``D + 0.575`` on the
RTL. Its branch must adapt within two slots of its first refusal and keep
the probed delay ``8 * D + 4``.

LUT entries beyond the signal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A solve fits the LUTs only up to the largest amplitude of its capture, the
fit node. The table follows the polynomial up to a fixed margin of nodes
above it and holds that entry above, because the signal outside the capture
has larger peaks. An entry above the fit node that passes the entry range
is clamped and counted, and the slot goes on. A clamped entry at or below
the fit node ends the slot as diverging only below the held node of its LUT
in the table in service (*Adaptation engine*, section LUT builder).

A table that has passed its trial is not put on trial again when the signal
grows. The next slots capture the louder signal and adapt to it, but only
while its observation stays below the clip level, because a clipped capture
outside a trial rolls nothing back. You must therefore set ``ENG_CLIP`` for
the loudest signal that the branch can carry.

Linear gain hold
~~~~~~~~~~~~~~~~

Scaling every coefficient by one complex factor changes the observation and
the alignment gain together, so the error does not see it. Before the LUTs
are built, the new coefficients are therefore scaled so that the
correlation of the predistorter output with its input, over the input
energy, equals a programmed constant.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A software ``SWAP``, ``ROLLBACK`` or ``BUILD`` accepted just before
       a slot on the same branch.
     - The slot waits in step 2 for a pending swap or rollback. An accepted
       build runs at the next boundary, and a later slot on the branch
       waits in step 2 for the build's swap.
   * - Builds waiting on several branches.
     - One build per slot, lowest branch first.
   * - ``ENABLE`` cleared and the slot-end swap.
     - Cleared by ``E - 1``, the slot ends with ``OUTCOME_CANCELLED`` and
       nothing swaps. Cleared in ``E``, the swap goes ahead with
       ``OUTCOME_OK``. Cleared and set again in one slot, the slot stays
       cancelled.
   * - A trip or soft reset and the slot-end swap.
     - As for ``ENABLE``, with ``OUTCOME_TRIPPED``. A trip in clock ``E``
       leaves the swap in place, because it was decided in ``E - 1``. The
       trip is remembered for the trial and the next slot rolls back.
   * - A unit's ``done`` and a stopping event in one clock.
     - The event decides the outcome. The unit is not cancelled, and a full
       buffer is retired in ``X + 2``.
   * - The capture's ``done`` in the clock of its ``cancel``.
     - The buffer is full and is retired in ``X + 2``.
