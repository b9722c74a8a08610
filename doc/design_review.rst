Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no
part in it and got only the requirements and the plan. A second reading of the
plan against the requirements added six cases (S1 to S6), and the change of
the EVM budget gate to partial admission was reviewed the same way (G1 to G8).
The move of the coefficient bank into register-file RAMs and the protection
checks on the APB port were reviewed together before their RTL, by a reviewer
who got only the requirements and the two changed specifications (C1 to C10).
The specifications of the observation scheduler, the capture unit, the job
sequencer and their registers were reviewed before their integration at the
top level, by a reviewer who got only the requirements and those documents
(E1 to E7). A candidate rework of the CFR stages was reviewed the same way
(P1 to P6). It is not built, and its findings are open problems that its
specification must solve first (see the test plan, section CFR study).
The redesigned interpolation taps and tolerances of alignment were reviewed
the same way before their RTL (A1 to A8), as were the node limit of the LUT
builder (L1 to L4) and the fast meter, bucket hold and raw-composite split of
the EVM budget gate (Q1 to Q7).
The clamp of LUT entries above the fit node, with its count in the outcome
record and the node margin, was reviewed the same way (M1 to M5), but the
review arrived after its RTL was built, and L5 records the change. Rows U1
and U2 record the accumulator's clock allowance and the shared arithmetic.
The fix of U1, a workspace of two banks with a paired write-out, was
reviewed the same way (F1 to F6). That review arrived after the RTL had
been written, which already gated the first request on the basis count.
The status and store windows of the job sequencer and the NCO phase sync
were reviewed the same way (T1 to T8), but the review was made after their
RTL was built. Rows W1 to W3, N1 and N2 give the cases that this change
itself fixes.
The envelope search of alignment and its envelope check were reviewed the
same way (H1 to H4), also after their RTL was built. The side-peak check
that answers them was reviewed before its RTL (H5), and so was the held
delay of each branch (H6).
The held nodes of the LUT builder and the node words of the coefficient
window were reviewed the same way before their RTL (V1 to V5), and rows M1
and M3 give the cases that they fix.
The removal of empty peaks, the charge carried from stage 0 into stage 1's
budget gate and the bound of the saved budget were reviewed the same way
(K1 to K5). That review arrived after the RTL had been built, so its two
open findings were listed in the known issues until the fixes of K1 and K2,
whose specification was reviewed before their RTL (K6 to K12).
Row Y1, a fault that only synthesis showed, changes no architecture. The
step limit relative to the signal that fixes D1 was reviewed the same way
before its RTL (D2 to D8).
Each row gives the failing case, its severity, the fix or the reason for none,
and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Weights 15, 1, 1, 1 with a bound of 4 slots and every branch
       requesting. Plain weighted round-robin serves branch 0 four times,
       after which branches 1 to 3 are all due and branch 3 waits six slots.
     - high
     - Earliest deadline first takes over when at least ``s`` requesting
       branches have deadlines within the next ``s`` slots. Shares follow
       the weights only where every share is at least one over the bound.
     - Scheduler bound proof (``make formal``), scheduler unit test
       ``test_obs_sched.py``, and top-level tests ``test_sched_heavy.py``
       (every wait at weights 15,1,1,1 and 15,15,1,1), ``test_sched_equal.py``
       and ``test_sched_weighted.py`` (shares over 64 slots).
   * - R2
     - A software swap followed at once by a shadow write lets the rollback
       copy take parts of two table generations, and a swap in the middle of
       a build installs half-built LUTs.
     - high
     - The swap copies the never-written active bank before it flips, shadow
       writes wait while a swap is pending, and the engine's target bank is
       latched at slot start with APB shadow writes refused while the engine
       owns the branch.
     - DPD unit tests ``write_after_swap_request`` (rollback copy compared
       against the old active bank) and ``random_traffic`` (engine port
       ownership), and top-level tests ``ownership_refusals`` and
       ``back_to_back_slots`` (``dv/tests/top_sched``).
   * - R3
     - The first swap after reset saves a never-written bank as a valid
       rollback copy, and a rollback then drives the PA with unknown values.
     - high
     - A swap out of bypass records bypass as the rollback state, and a
       rollback to it re-enters bypass with identity coefficients.
     - DPD unit test ``rollback_to_bypass`` and top-level bit-true test of
       rollback to bypass. Every run starts from random register and memory
       contents.
   * - R4
     - Software loads a good table entry by entry and enables adaptation
       while the engine's coefficients are still identity, so every slot
       removes the linearization and the next one rolls it back.
     - medium
     - An entry-by-entry swap marks the coefficients invalid and slots on
       that branch are refused until software writes coefficients and
       commands a build.
     - Top-level test ``entry_loaded_refused`` (``test_engine_ownership.py``),
       and the identity build of every branch in ``test_drive.py``.
   * - R5
     - A trip at sample 6,000 of an 8,192-sample capture gives an accepted
       solve on a near-zero tail and a hot LUT.
     - medium
     - The capture records the protection gain and is refused if it left
       unity, and a trip or soft reset at any time in the slot cancels its
       swap.
     - Top-level tests ``trip_in_capture`` and ``trip_in_solve``
       (``test_engine_trips.py``) and ``test_contain_trip.py``, with the
       power monitor unit tests (``peak_trip_ramp``, ``mean_trip``).
   * - R6
     - A carrier drops 10 dB at a window edge and keeps a budget ten times
       too large for a whole window, reaching about 7.9% EVM.
     - medium
     - Leaky buckets for carrier and injected energy with the same leak
       rate, fed in the same time frame. A disabled carrier gets no pulses
       at once.
     - CFR testbench ``budget_step`` (power step of -10 dB and disable in
       mid-frame).
   * - R7
     - Overlapping pulses on one carrier add coherently, so the real
       injected energy was 1.67 times the charged energy.
     - high
     - The injected energy is measured on each carrier's summed cancellation
       signal, plus the predicted energy of admitted pulses in flight.
     - CFR testbench ``dense_peaks`` and ``budget_step``, and the NR frame
       tests at the top level.
   * - R8
     - With two stages and a 64-sample pulse, 7.5 dB PAPR and 2.5% EVM were
       not both reached in a model run.
     - high
     - No requirement is eased. Each group's share of a peak is cancelled in
       its own carriers, pulse shapes fill each carrier's band, and the
       budgets take precedence in hardware.
     - Top-level NR frame tests, which report the thresholds, budgets and
       figures.
   * - R9
     - The main-path delay left out about ten clocks of the cancellation
       path, so pulses landed about 20 samples after their peaks.
     - medium
     - The delay is the full latency from the peak sample to the first pulse
       sample at the subtractor, plus half the pulse span.
     - CFR testbench ``isolated_peaks`` (every pulse length, both slots).
   * - R10
     - The capture buffers were twice the needed size and the solver
       workspace could not hold the correlation vector at 40 terms.
     - medium
     - Capture buffers of 4,096 by 64 bits per stream and buffer, and a
       solver workspace of 1,024 complex words.
     - Solver test ``pa_solves`` and ``random_solves`` at 40 terms
       (``dv/tests/engine/test_solver.py``) with the workspace of 1,024
       words. Capture buffers of 4,096 by 64 bits per stream and buffer in
       the capture unit, 16 ``fakeram7_2048x39`` in module synthesis.
   * - R11
     - Normal equations in single precision lose the least-squares match
       when memory lags are nearly collinear.
     - medium
     - Exact power-of-two scaling to a unit diagonal before conversion, with
       the regularization on that scale. The relative error is measured.
     - Solver tests ``pa_solves``, ``random_solves`` (well-conditioned,
       near-singular and regularized against the augmented system) on the
       RTL, and ``test_solver_accuracy_pa_model`` and
       ``test_solver_accuracy_random_model`` at 8, 24 and 40 terms and
       1,024, 2,048 and 8,192 samples on the bit-true model, all against
       ``numpy.linalg.lstsq`` (``dv/tests/engine/test_solver.py``).
   * - S1
     - One branch alone gets slots k and k + 1. The swap that ends slot k is
       still copying when slot k + 1 starts, so slot k + 1 builds into the
       bank that then becomes active, and its own swap reinstalls the old
       table.
     - high
     - A slot's settle starts only after any pending swap or rollback on
       its branch has completed, and the target bank is chosen then (see
       *Job sequencing and adaptation rules*).
     - Top-level test ``back_to_back_slots`` (``test_engine_slots.py``) and
       the sequencer unit test of consecutive slots.
   * - S2
     - A diverging table clips the next capture, fails alignment or trips
       the branch, so every later capture is refused and the table is never
       rolled back.
     - high
     - Until a new table has passed its first comparison, such a refusal
       counts as divergence and rolls back. A silent capture leaves the
       check pending.
     - Top-level tests ``clip_after_swap_rolls_back`` and
       ``silent_after_swap_keeps_pending`` (``test_engine_rollback.py``), and
       the sequencer unit tests of rollback on outcomes 3, 4 and 9 and
       ``trip_on_trial``.
   * - S3
     - Stage 1 cuts a peak from 2.8 to 2.6 and stage 2 from 2.6 to 2.4 with
       pulses of the same position and phase. Each stage charges 0.2 squared
       but the carrier receives 0.4 squared, so its EVM reaches 3.54% with
       no refusal counted.
     - high
     - The stage bus carries each carrier's cancellation signal. Stage 2
       adds the delayed stage 1 signal to its own before measuring energy,
       and checks the sum against the whole budget.
     - CFR testbench ``two_stage_overlap``.
   * - S4
     - Scaling every coefficient by 1.1 leaves the error unchanged, so
       nothing holds the predistorter's gain, and solve noise makes it
       wander by decibels over a day.
     - medium
     - The new coefficients are scaled so that the output's correlation
       with the input over the input energy equals a programmed constant.
     - The gain hold is bit-true in every solve of the solver unit test
       (``test_solver.py``), and the scaled and rotated case runs at the top
       level in ``test_loop_gain_drift.py``.
   * - S5
     - Software clears adaptation enable in mid-slot, loads and swaps a
       table by hand, and the still-running slot then writes the now-active
       bank and swaps the old table back.
     - high
     - Clearing the enable cancels the running slot's build and swap, and
       the engine keeps ownership, shown in a status bit, until the slot
       has stopped.
     - Top-level test ``disable_then_manual_swap``
       (``test_engine_ownership.py``) and the sequencer unit test of a
       disable in mid-slot.
   * - S6
     - Operator 0 raises its own gain by 6 dB through its own window. The
       branch power monitor trips and takes operator 1 off air.
     - high
     - A host-programmed power limit per operator group, measured on the
       group's partial sum in the combiner, removes only that group's
       carriers before the branch monitor can trip.
     - Combiner unit tests ``containment`` and ``clear_while_loud``.
   * - G1
     - Partial admission shifts the coefficient right by 1 to 3 bits. A floor
       shift leaves a part of -1 at -1 while its charged energy drops to 0,
       so a carrier at its limit gets the pulse for free.
     - low
     - The coefficient is shifted toward zero, so the charged energy is never
       below the energy of the pulse applied.
     - CFR testbench ``small_fractions``.
   * - G4a
     - A carrier with no cancellation for a long time stores unused
       allowance, and after a power drop of 10 dB spends it in a burst. A
       model run gave 3.4% EVM over a 0.5 ms span at leak shift 14 against
       the 2.8% limit. The fault is older than partial admission.
     - high
     - None yet. A floor on the injected-energy bucket or a second bucket
       pair with a short leak would bound the credit. Listed as a known
       issue.
     - Not covered. The ``budget_step`` test has dense pulses before the
       step.
   * - G5
     - A disabled carrier must get nothing, not a fraction.
     - low
     - The enable check comes before the fraction search, as the CFR
       cancellation document states.
     - CFR testbench ``budget_step`` (disable in mid-frame).
   * - G6a
     - A peak split between both groups, with group 0 at its limit in stage
       1, leaves group 0's residual to stage 2, which splits it again and
       charges part of it to group 1.
     - medium
     - None yet. Stage 1 would forward each group's unadmitted part for
       stage 2 to charge to that group first. Listed as a known issue.
     - Not covered.
   * - G8
     - Partial admission still admits first come first served, so it may
       not reach the largest peaks.
     - medium
     - Confirmed by measurement. With the gate open, 7.5 dB needs about
       3.6% EVM on the widest carrier with the present pulses, so no
       admission rule meets both targets. Listed as a known issue.
     - Top-level NR frame test ``cfr_papr_evm``.
   * - C1
     - The engine owns a branch and has written half of the shadow when
       software writes ``SWAP``. The register file checked only the busy
       and rollback flags, so the half-built table went live and the
       engine's remaining writes landed in the old table.
     - high
     - ``SWAP`` and ``ROLLBACK`` complete with ``PSLVERR`` while the engine
       owns the branch, and ``ENGINE_OWN`` is shown in ``BR_STATUS``. The
       ownership source itself comes with the job sequencer.
     - Register file unit test ``engine_own_commands``.
   * - C2
     - A host shadow write waits behind a swap, and engine ownership rises
       while it waits. The specification did not say whether the refusal
       is decided once or at every edge, and deciding it once puts two
       writes on one write port at the end of the swap.
     - medium
     - Every refusal check, ownership included, is made again at every edge
       while a request waits.
     - DPD unit test ``ownership_while_waiting`` (ownership rising at
       k + 1, k + 30, k + 64 and k + 65).
   * - C3
     - The Interface specification listed no ``PSLVERR`` for a host shadow
       write while the engine owns the branch, and claimed that only one
       request is ever outstanding in the block.
     - medium
     - The refusal is listed under Error responses, the DPD LUT window and
       concurrent requests, and the one-request rule is limited to the
       register file.
     - Register file unit test ``engine_own_commands``. The bank side is
       DPD unit test ``random_traffic``.
   * - C4
     - A reset cuts a swap short while bank 1 is active. After reset bank 0
       is active and the old table sits in the shadow, and the wording
       invited software to repeat the swap.
     - medium
     - After every reset bank 1 is the shadow, and the specification tells
       you to reload it before the first swap.
     - DPD unit tests ``reset_during_swap`` and ``write_before_reset``.
   * - C5
     - The Ports table said ``pprot`` is ignored while the protection
       section refused host accesses that are not privileged and secure.
     - medium
     - The Ports table now says that ``pprot`` is checked on the host
       window.
     - Top-level test ``host_refusals``.
   * - C6
     - A ``BR_CMD`` write of both ``SWAP`` and ``ROLLBACK`` with ``pstrb``
       at zero was both error-free (strobe rule) and an error (command
       rule).
     - medium
     - A command or flag bit counts as set only when its data bit and byte
       strobe are both set. Protection, address and group checks come
       before the strobe rule.
     - Register file unit test ``strobes_after_checks``.
   * - C7
     - An operator-0 master writes a group-1 carrier register through the
       group-1 window with any ``pprot`` and is served, because APB4 carries
       no manager identity.
     - medium
     - The specification names the SoC interconnect or MPU, which must keep
       each operator's software in its own window, as the isolation
       boundary between the operators. The block separates host from
       operators by ``pprot`` and carriers by group.
     - Not testable at the block's ports. Top-level test
       ``operator_refusals`` covers every cross-window alias.
   * - C8
     - The specification said a refused LUT access ends one clock sooner
       than a served one, which is wrong for LUT reads and writes.
     - low
     - The Transfers table gives the access clock of every case once.
     - Top-level test ``refused_during_swap``, register file unit test
       ``random_refusals``.
   * - C9
     - The command descriptions ignored bypass. The first swap after reset
       records bypass and copies nothing, and the bank's choice when both
       commands arrive together was ambiguous.
     - low
     - The descriptions use the rollback state and name
       ``rollback_valid`` and ``rollback_bypass``.
     - DPD unit tests ``rollback_to_bypass`` and ``random_traffic``.
   * - C10
     - The specification claimed the register-file macros have no write
       mask, but the ASAP7 ``fakeregfile_128x64`` has a per-bit mask, which
       would remove the read-modify-write path and seven macros per branch.
     - low
     - The wording is corrected. ``sdf_ram_1r1w`` does not bring the mask
       out, so the read-modify-write path stays. The possible saving is in
       the known issues.
     - Module synthesis of ``sdf_coef_bank`` (``make synth``), 62
       register-file macros per branch.
   * - E1
     - A stop (timeout, trip, soft reset or cleared enable) found in the
       clock before the capture's ``done`` cancels a capture that has just
       filled its buffer. Nobody retires the full buffer, so both buffers
       stay full and every later slot ends with no buffer.
     - high
     - At the stop of a slot the sequencer retires every buffer that the
       slot captured into and that is not free, after the capture's cancel
       has acted.
     - Sequencer unit test ``capture_done_meets_cancel``
       (``dv/tests/ctrl/test_job_seq.py``).
   * - E2
     - A software build while a comparison is pending saves the diverging
       table as the rollback copy and leaves the comparison pending, so a
       later divergence rollback restores the diverging table while the
       coefficient store returns to older coefficients.
     - high
     - The build's swap comes with a commit that clears ``PREV_VALID`` and
       ``COMPARE_PENDING``, as a software swap does.
     - Sequencer unit test ``build_while_pending`` and solver smoke test
       ``build_commit``.
   * - E3
     - A basis-count or basis-table write between the accumulator's start
       and the solver's or builder's start makes the solver read the Gram
       matrix in the wrong layout or the builder fill the wrong LUTs.
     - medium
     - The sequencer takes one copy of the engine settings in the clock in
       which the slot's bank wait ends, and every unit uses that copy.
     - Sequencer unit test ``settings_held_for_the_slot``.
   * - E4
     - A build slot takes a boundary without a scheduler decision, so
       builds delay every requesting branch and repeated builds starve
       adaptation.
     - medium
     - The bound counts adaptation slots, each build slot delays every
       requesting branch by one slot, and builds are meant for start-up and
       reconfiguration (*Job sequencing and adaptation rules*).
     - None. The scheduling tests run without builds.
   * - E5
     - Weights 15, 1, 1, 1 at a bound of 4 cannot give each branch its
       weight share and serve every branch within four slots, and the
       specification did not state the shares that result.
     - medium
     - The bound takes precedence, and *Observation scheduler* states the
       resulting shares as a rule with a table.
     - Scheduler unit test (``dv/tests/engine/test_obs_sched.py``) and the
       top-level scheduling tests against the stated shares.
   * - E6
     - The reset lag range of 0 to 63 cannot hold the block's own 60 samples
       from the DPD input to the DAC plus any outside delay, so every slot
       after reset ends on the range edge.
     - medium
     - The reset range is 48 to 111, and the document tells you to set the
       range around the loop delay.
     - Register reset test ``test_engine_regs`` and the closed-loop tests,
       which program the range for their loop.
   * - E7
     - A trip in the slot's last clock lets the swap go ahead, and a trip
       outside the branch's slot is forgotten if software clears it before
       the branch's next slot.
     - low
     - A trip or soft reset at any time while a new table is on trial is
       latched per branch, and the branch's next slot rolls back. The swap
       of the last clock is decided a clock earlier, so a trip in that clock
       is caught by the latch instead.
     - Sequencer unit test ``trip_on_trial``.
   * - P1
     - A carrier quiet for a long time saves a quarter of its allowance,
       then drops 10 dB and spends it at once, reaching about 1.67 times its
       EVM budget.
     - high
     - The candidate is not built. The gate that was built instead holds
       its bucket at 7/8 of an allowance taken from the lower of the slow
       and a fast meter (see Q1 and Q2).
     - ``credit_after_drop`` (``test_cfr_gate.py``), which failed on the
       previous gate.
   * - P2
     - With the allowance nearly spent, a 0.25 dB lower threshold admits a
       smaller fraction of a larger excess and leaves the peak 0.11 dB
       higher.
     - medium
     - Open. The cancelled amount must be rounded towards the reachable
       level, with the level step chosen from the peak against the
       remaining allowance.
     - None, the candidate is not built.
   * - P3
     - The carried group split keeps the owner from the first stage, so a
       group-1 generator can hold a pulse whose parts are all zero, and a
       carried part can cancel more than the excess.
     - medium
     - The candidate is not built. The split that was built takes the
       raw composite's shares, clips each part to the excess and takes the
       owner from the larger component of the excess.
     - ``test_cfr_peak_raw.py`` and ``refused_group_split``
       (``test_cfr_gate.py``), which failed on the previous split.
   * - P4
     - The allocator's decision clock is given two different values.
     - medium
     - Open.
     - None, the candidate is not built.
   * - P5
     - The merge window of at most 16 samples cannot cover the main lobe of
       a 128-sample pulse for a 20 MHz carrier, so two peaks 17 to 38
       samples apart are both cancelled in full.
     - medium
     - Open. The merge distance must grow with the pulse.
     - None, the candidate is not built.
   * - P6
     - Eight low findings: a stale build register value, two definitions of
       a budget refusal, a charge one step low, a truncated table end, a
       wrong port count, a stale figure in a test, a guaranteed share that
       can starve the other group, and unequal flush lengths after a clear.
     - low
     - Open.
     - None, the candidate is not built.
   * - A1
     - Two 20 MHz carriers at -100 and +100 MHz have a reference
       autocorrelation with a second peak of 0.985 at 3.68 samples. With a
       true delay of 40.25 the integer search picks lag 44 and reports
       44.0, and the quality check passes.
     - high
     - Fixed. An envelope search over the lag range comes first, and the
       integer search takes the complex peak within one lag of it. A side
       peak within four lags, or a delay more than one sample from the
       envelope lag, is refused as ambiguous (see H1). With a held delay
       (``ENG_BR_LAG``) the integer delay is the lag nearest it, and the
       pair is found.
     - ``test_align_ambiguous_rtl.py`` (delay 40.25 among others),
       ``test_align_held_rtl.py``, ``test_spaced_and_narrow`` and
       ``test_far_pair_found_or_refused`` in ``test_align_tolerance.py``,
       and ``scripts/gen_align_taps.py --sweep``.
   * - A2
     - The phases reach only ``-4/8`` to ``+3/8``, while the integer
       tolerance allows the lower lag for a fraction up to 0.625. On one
       100 MHz carrier a delay of 40.5078 was reported as 40.375.
     - medium
     - A ninth phase at ``+4/8`` was modelled and made a 100 MHz carrier at
       170 MHz miss 52 of 384 delays, so it was not built. The delay
       tolerance is 1/4 sample when the lower lag is found for a fraction
       above one half.
     - ``test_just_above_half`` (``test_align_tolerance.py``) and the
       fractions group of ``test_align_tolerance_rtl.py``.
   * - A3
     - At a half-sample delay on carriers at -180 and +180 MHz the gain
       came out 2.01% low, outside the 2% tolerance.
     - medium
     - The gain limit in that case is 0.98 of ``|r(1/4)|``, the loss of the
       reference's own correlation at a quarter sample.
     - ``test_gain_and_phase`` and ``test_just_above_half``
       (``test_align_tolerance.py``), gains group of
       ``test_align_tolerance_rtl.py``.
   * - A4
     - At 1,024-sample captures the window is 634 samples, and a delay of
       302.156 was found as 302.0.
     - medium
     - The tolerances are stated for a window of 2,048 samples, with a
       wider expectation (3/16 sample) for shorter windows.
     - ``test_capture_length`` and ``test_short_window``
       (``test_align_tolerance.py``), ``test_align_smoke.py``.
   * - A5
     - With ``y`` at -50 dBFS the shift by 20 leaves too few bits in
       ``M_p``, so 27 of 64 runs tied and 17 were outside 1/8 sample.
     - medium
     - The tolerances require the larger part of ``C(D*)`` to be at least
       2\ :sup:`31`. No normalization was added.
     - Gains group of ``test_align_tolerance_rtl.py`` (lowest channel gain
       0.04).
   * - A6
     - The quality check used ``M_4`` of the integer lag, which falls to
       0.53 of the peak at a half-sample delay on wide composites, so a
       quality above about 34,600 refused good half-sample captures.
     - medium
     - The quality is tested on ``M_p*`` of the fractional peak, in the RTL
       and in the model.
     - ``test_quality_at_fractional_peak`` and ``test_quality_threshold``
       (``test_align_tolerance.py``), weak group of
       ``test_align_tolerance_rtl.py``.
   * - A7
     - The claim that the gain above the band stays near one was wrong. At
       320 MHz phase 0 has a gain of 0.614 and a phase error of 21 degrees.
     - medium
     - The claim is dropped, and the least gain and largest phase error
       above the band are stated.
     - ``scripts/gen_align_taps.py`` prints the figures.
   * - A8
     - "Away from the edges" had no distance, and the bandwidth condition
       did not say where the bandwidth is taken.
     - low
     - The true delay must lie at least 2 samples inside the lag range, and
       the bandwidth comes from the nominal carrier plan.
     - ``test_edge_refusal`` and ``test_next_to_edge``
       (``test_align_tolerance.py``), edges group of
       ``test_align_tolerance_rtl.py``.
   * - L1
     - Counting LUT saturation only up to the node above the capture's
       peak lets clamped entries of up to (2, 2) into the table above it.
       The actuator reads them for any peak louder than the capture's, which
       an 8,121-sample window misses with a probability of about 0.44 at
       the 0.01% level, and the error ratio over the capture never sees it.
     - high
     - Above the node limit ``L`` every entry repeats the entry at ``L``,
       so no entry outside the counted range can saturate. The limit was
       first ``K + 1``. That cost about 10 dB of ACLR where the signal
       outside the capture has larger peaks, so a margin of 12 nodes was
       added after the review, chosen with the model loop, and is not
       reviewed: ``L = min(63, K + 13)``.
     - ``test_lut_builder_smoke.py`` (node limits 0 to 63),
       ``test_loop_saturation_model.py``, ``test_drive.py`` and
       ``test_loop_gain_drift.py``.
   * - L2
     - After a table has passed its first comparison, a louder signal (a
       carrier enabled on the branch) reaches its held entries. Later
       captures clip, trip or diverge, and none of them rolls the table
       back, because no comparison is pending.
     - high
     - The hold removes the overdrive. A clamp that a louder fit meets
       where the table in service was clamped or held no longer refuses
       the slot (M1), so a louder signal whose observation stays below
       ``ENG_CLIP`` is adapted to. Reopening the trial when a capture's
       peak passes the table's limit is not built, and a clipped capture
       still rolls nothing back. Listed in the known issues.
     - ``held_node`` (``test_lut_builder_smoke.py``) for the louder signal,
       none for the clip. ``test_louder.py`` passes at the reset
       ``ENG_STEP_LIMIT``.
   * - L3
     - A software build of the coefficients that a slot committed counts
       all 64 nodes and refuses them as diverging.
     - medium
     - The coefficient store keeps the node limit of each half. A slot
       commit stores the slot's limit, a host write of the coefficients
       sets 63, and a software build uses the stored limit.
     - ``test_solver.py`` (stored limit) and ``test_job_seq.py`` (build
       operation).
   * - L4
     - Five wording faults: the diverging outcome's text, the samples that
       ``K`` covers, ``K + 1`` read as ``K + 2``, ``K`` defined on a lagged
       amplitude, and the limit of operations other than a solve.
     - low
     - Reworded in *Adaptation engine* and the adaptation rules.
     - None.
   * - Q1
     - After a power drop both CFR stages can spend their saved eighth on
       the same peak, because stage 0's pulse reaches stage 1's bucket 9
       to 41 clocks after stage 1 decides. The pulses add in amplitude,
       0.364 of the allowance instead of an eighth.
     - high
     - Each stage but the last sends its charge on each peak beside the
       peak's sample, and a later stage counts it as in flight when it
       decides on the same peak. The saved budget is bounded by 256 clocks,
       without which one stage alone exceeds the budget after a 20 dB drop
       at a leak shift of 14. *CFR cancellation* gives the largest drop per
       leak shift (20 dB at 10 and at 14).
     - ``slot_after_drop_leak14`` (``test_cfr_slot.py``), which failed on
       the previous gate with 5.67% after a 20 dB drop,
       ``slot_after_drop_leak10`` and ``credit_after_drop_two_stages``
       (``test_cfr_gate.py``).
   * - Q2
     - With a quiet carrier and a 20 dB drop at a leak shift of 14 the EVM
       reaches 1.31 times the budget over a slot, and nothing limits the
       leak shift.
     - high
     - The hardware does not limit the leak shift. *CFR cancellation*
       gives the largest drop for which each leak shift keeps every
       carrier within its budget plus 0.3 points over a 0.5 ms slot (17 dB
       at the reset value of 10).
     - ``test_cfr_meters.py`` (leak shifts 0, 1, 2 and 31, drops of 3, 13
       and 20 dB).
   * - Q3
     - The pass criterion was written as the budget plus 12%, with no
       window, while the requirement is the budget plus 0.3 points.
     - medium
     - The criterion is the budget plus 0.3 points over every 0.5 ms slot,
       and the budget-step test names its leak shift.
     - ``budget_step`` (``test_cfr.py``).
   * - Q4
     - A granted peak can carry no pulse at all (an excess of (1, 1) with a
       weight of 0x2000 gives zero coefficients) and still holds its
       generator for up to 47 clocks.
     - medium
     - A peak whose parts are all disabled or zero is removed before the
       allocator and takes no generator.
     - ``empty_peaks`` (``test_cfr_alloc.py``), which failed on the
       previous allocator.
   * - Q5
     - The hold level, the fast meter's edge shifts, rises, other drop
       sizes, saturation and a raw composite that differs from the stage
       input had no tests.
     - medium
     - Tests added.
     - ``test_cfr_meters.py``, ``test_cfr_gate.py``,
       ``test_cfr_peak_raw.py`` (322 split cases) and ``test_cfr_model.py``.
   * - Q6
     - The only PAPR figure of the change was at thresholds of 8.0 dB.
     - medium
     - *CFR cancellation* gives the float figures at leak shifts 10 and 14,
       within the budgets and at thresholds of 7.5 dB with every EVM. At the
       reset value of 10 the change costs 0.54 dB, at 14 it costs 0.05 dB.
     - ``dv/nr/cfr_study.py``, part ``leak10extra`` and the parts before it.
   * - Q7
     - Four wording faults in the figures, the leak shift of the tables,
       the reset of the allowance and the stage 0 share.
     - low
     - Reworded.
     - None.
   * - L5
     - At a capture peak node of 49 or more the node limit is 63, and an
       entry above the capture's range that the polynomial drives past the
       entry range refuses every slot as diverging, so a branch driven near
       full scale stops adapting (follows L2).
     - high
     - Entries above the fit node ``K + 1`` that pass the range are clamped
       in their own phase and counted in ``ENG_BR_OUTCOME.CLAMPED``. A
       clamped entry at or below the fit node still refuses the slot. The
       store keeps the fit node instead of the limit, and the limit is the
       fit node plus the margin of 12, whose reason is now stated. The
       trial is still not reopened for a louder signal.
     - ``saturation`` (``test_lut_builder_smoke.py``, fit nodes 0 to 63),
       ``clamped_count_recorded`` (``test_job_seq.py``),
       ``test_loop_saturation_model.py`` and ``test_loop_drive_model.py``.
   * - U1
     - The accumulator exceeds its allowance of ``passes * (Nu + 40)``
       clocks at 1 to 5 and 7 to 8 terms.
     - medium
     - Fixed for 6 to 40 terms. The workspace has an even and an odd bank,
       so the accumulator writes a pair of lanes per clock, and the lane
       selects are filled two per clock, so the first request goes out in
       the clock after ``start``. At 8 terms the accumulation now takes
       2,081 of the allowed 2,082 clocks. One pass of 1 to 5 terms still
       needs 37 clocks after its last sample before any write, against the
       24 that the allowance leaves, and stays in the known issues.
     - ``test_basis_accum_timing_small``, ``test_basis_accum_pass_budget``
       and ``test_basis_accum_timing_sweep``.
       ``test_basis_accum_timing_one_pass`` is an expected failure.
   * - F1
     - One pass of 1 to 5 terms takes ``Nu + d + P + 37`` clocks, over the
       allowance by ``d + P - 3`` at every legal ``d`` (1 to 12 clocks at
       ``d = 1``), while the text named only ``d = 16``.
     - medium
     - The allowance is unchanged. The text gives the count and the excess
       at every ``d``, and the case is in the known issues because these
       counts lie below the required sweep of 8 to 40.
     - ``test_basis_accum_timing_one_pass`` (expected failure).
   * - F2
     - The text had the first request go out in the clock after every
       ``start``, so a start refused for its basis count would have
       streamed a pass into an idle accumulator.
     - medium
     - A refused ``start`` raises no request, and an assertion checks it.
       The RTL already gated the request.
     - ``bad_settings_and_cancel`` (``test_basis_accum.py``) and
       ``cancel_and_settings`` (``test_basis_accum_smoke.py``), both with
       the new assertion.
   * - F3
     - At ``d = 1`` the lanes have 4 clocks between the last sample of a
       pass and the first summed sample of the next, too few to set 32
       selects, and the text gave neither the stream-to-lane delay nor the
       clock in which the selects switch.
     - medium
     - The text gives the delay of 27 clocks, the shadow copy that is
       filled in 16 clocks and the switch of every select for the first
       sample of its pass.
     - ``random_tables`` (delays of 1 to 16) and ``cancel_and_settings``
       (delay 1), with the assertion that the selects never load while
       they are being filled.
   * - F4
     - At 9 terms the last pass holds only ``Ee`` and writes nothing, so
       ``done`` is not one clock after the last write.
     - low
     - ``done`` is given as ``P + 37`` clocks after the last sample, and
       one clock after the last write only when the last pass writes.
     - ``timing_sweep`` (``test_basis_accum.py``, 9 terms).
   * - F5
     - The formula used one ``d`` for every pass, although alignment
       answers the first request sooner than the later ones.
     - low
     - The count is the sum of ``Nu + d_s`` over the passes plus ``P +
       37``.
     - None. The unit tests use one ``d`` for every pass.
   * - F6
     - The port of the second word of a pair split over two clocks, the
       value of ``WS_BANKS`` and the number of responses were not given.
     - low
     - The port table and the section Results give them.
     - ``test_basis_accum.py`` (write order over both ports).
   * - U2
     - The reciprocal and the reciprocal square root repeat their Newton
       steps, and four modules repeat the arming of their simulation
       checks.
     - low
     - The steps are shared in ``sdf_fp_newton_update`` and
       ``sdf_fp_newton_finish``, and the arming in ``sdf_check_arm``, which
       now also arms the control check of ``sdf_ram_1r1w``.
     - ``test_solver.py`` and ``test_solver_smoke.py`` (bit-true, unchanged),
       ``test_basis_accum_smoke.py``.
   * - M1
     - A committed table that clamps from node 36 above a fit node of 32
       meets a louder signal with a fit node of 46. The update corrects the
       clamped response, not the polynomial, so node 36 clamps again at or
       below the fit node, and every later slot ends diverging without a
       rollback.
     - high
     - The store keeps a held node for each LUT with the coefficients, the
       node from which every entry of that LUT up to node 63 is clamped or
       held, and a clamp at or below the fit node refuses a build only
       below the held node of its LUT in the table in service.
     - ``held_node`` (``test_lut_builder_smoke.py``). It was not run on the
       builder before the change, which lacks the held node ports and
       refuses its first case (clamped from node 52, fit node 56) as the
       ``saturation`` case at fit node 52 shows. The top-level test
       ``test_louder.py`` passes at the reset ``ENG_STEP_LIMIT``.
   * - M2
     - ``CLAMPED`` after a cancelled build could read the partial count or
       zero, and a ``done`` in the clock of the record was not placed.
     - medium
     - The builder's cancel sentence no longer mentions the record, and
       ``CLAMPED`` is the count of a ``done`` in the slot, in the clock of
       the record at the latest.
     - ``clamped_count_recorded`` (``test_job_seq.py``), without a
       cancelled build.
   * - M3
     - Coefficients read from the window and written back get a fit node
       of 63, so a converged table that clamps above its fit node cannot be
       rebuilt by software.
     - medium
     - Terms 62 and 63 of each half of the coefficient window are node
       words that hold the fit node and the held nodes. You read them with
       the coefficients and write them back after the coefficients, and the
       C header gives their offsets and fields.
     - ``node_words`` (``test_solver.py``). It was not run on the store
       before the change, which refuses term 62 and so cannot pass it.
   * - M4
     - ``K`` counts the three leading stream samples, which no sum sees with
       lags of zero, so ``F`` can lie above the fitted nodes.
     - low
     - Stated in *Adaptation engine*. ``K`` and its test are unchanged.
     - None.
   * - M5
     - The count after a bank error in the middle of a clamped entry was
       not defined.
     - low
     - ``clamped`` counts an entry when its I write is presented, so a
       refused entry is counted.
     - None.
   * - V1
     - The solver section on host accesses still refused every term at or
       above ``CFG.max_basis``, so the node word could not be read, and it
       mapped term 63 into the RAM, where it would hit another half's
       coefficients.
     - high
     - *Adaptation engine*, section Host accesses, serves terms 62 and 63
       from the node flip-flops and never from the RAMs, refuses their
       writes to the previous half and while the engine owns the branch,
       and states that ``CFG.max_basis`` is at most 40.
     - ``node_words`` (``test_solver.py``).
   * - V2
     - One held node for all 12 LUTs exempts nodes where the table in
       service followed its polynomial. A clamp at node 45 of LUT 5 with
       ``L = 53`` let a later clamp at node 46 of LUT 0 pass with a fit
       node of 48, and a LUT that comes back into range above its lowest
       clamp opened the same hole.
     - medium
     - Each LUT keeps its own held node, the start of the run of clamped
       entries that ends at node 63, or ``L + 1`` when the entry at node 63
       fits. The node words hold the 12 held nodes.
     - ``held_node`` (``test_lut_builder_smoke.py``, LUT 2 clamped at nodes
       0 to 11 only, and a held node of 64 in LUT 4 beside 0 in the
       others).
   * - V3
     - The software build paragraph gave only the ok and diverging
       outcomes, while a build slot too short for ``OP_LOAD`` and the build
       ends with ``OUTCOME_TIMEOUT``.
     - low
     - *Interface specification*, section Engine branch registers, names the other
       outcomes of the software build section and the timeout.
     - None.
   * - V4
     - The definition of ``H_b`` as the node where the table in service
       leaves its polynomial does not hold after a host coefficient write,
       after a node word write, or after a change of the basis table.
     - low
     - ``H_b`` is defined as the value stored with the coefficients and is
       trusted as written. *Adaptation engine* states the effect of a host
       write and of a held node of 0, and the condition for a software
       build to repeat a slot's table bit for bit.
     - ``node_words`` (``test_solver.py``) for the stored values.
   * - V5
     - Missing rules: the clock in which a commit samples and stores the
       nodes, the builder's held nodes after reset, reserved bits of a node
       word, node writes while ``C_VALID`` is low, and what ``commit_fit``
       carries for a commit after a build.
     - low
     - Stated in *Adaptation engine*, sections Coefficient store, Host
       accesses and LUT builder, and in *Interface specification*, section Coefficient
       window.
     - ``node_words`` (``test_solver.py``, a node write leaves ``C_VALID``
       low, the build commit keeps the fit node).
   * - W1
     - A solve that ends with ``OUTCOME_ERROR_GREW``, or is cancelled by a
       trip, in clock ``E - 1`` rolls back in clock ``X = E + 1``, which is
       the boundary of a waiting build slot, and the build slot starts in
       clock ``X + 1``. ``ENG_SLOT_STATUS`` read with access clock 3 in
       ``X + 1`` shows ``BUSY`` low although the build slot has begun.
     - medium
     - A slot granted or begun before the stop of the slot before it
       counts as running, so ``BUSY`` stays high and ``BRANCH`` names the
       late slot from clock ``X + 1`` (*Job sequencing and adaptation
       rules*, section Slot grid).
     - Sequencer unit tests ``late_build_slot_status`` and
       ``late_slot_after_rollback`` (``BUSY`` and ``BRANCH`` in every
       clock), ``trip_in_next_to_last_clock`` (the trip and the soft reset
       in ``E - 1``), and ``busy_through_late_start`` in
       ``top_sched/test_late_slot.py`` (the build slot at the top level).
   * - W2
     - The coefficient store commits about 44 clocks after a slot-end swap
       and the bank flips 65 clocks after it. ``ENG_BR_STATUS`` read in
       between shows the new ``CUR`` while ``ACTIVE_BANK`` still shows the
       old table, and a coefficient read returns the new coefficients
       beside the old table.
     - medium
     - ``ENG_BR_STATUS`` (apart from ``BUILD_BUSY``) and
       ``ENG_BR_NERR_REF`` hold their values while ``SWAP_BUSY`` is high,
       and coefficient window accesses wait for the flip (*Interface
       specification*, sections Engine branch registers and Coefficient
       window).
     - ``test_engine_status.py`` (reads from clock ``E + 46``), and the
       sequencer unit tests.
   * - W3
     - A trip remembered while a table is on trial outlives the rollback or
       build swap that replaces the table until the store clears
       ``COMPARE_PENDING``. A slot on the branch that starts right after a
       rollback (with a scheduler that answers at once), or within 44
       clocks of a build swap, stops with ``OUTCOME_TRIPPED`` for a trip of
       the table that is gone.
     - medium
     - The trial ends in the clock of the rollback stop or of the build's
       swap, and the remembered trip with it (*Job sequencing and adaptation
       rules*, section Outcomes).
     - Sequencer unit tests ``late_slot_after_rollback`` and
       ``build_ends_trial``, and ``slot_after_stop_not_charged`` in
       ``top_sched/test_late_slot.py`` (the next slot at the top level,
       granted after the stop).
   * - N1
     - Every branch's NCO phases start at the release of its reset or soft
       reset, and nothing aligns them later. After a soft reset of one
       branch the same carrier has an arbitrary phase on that branch against
       the other three, which breaks precoding across the branches of a
       4T4R radio.
     - high
     - ``NCO_SYNC`` loads ``BR_NCO_PHASE[c]`` into every selected carrier of
       every selected branch on one clock boundary, access clock 16 at the
       combiner output (*Interface specification*, section NCO
       synchronization, and *Carrier combiner*, section Phase sync).
     - ``test_combiner_sync.py`` against the model, and
       ``top_corner/test_nco_sync.py`` (four branches identical after a
       soft reset and a sync, a sync in traffic).
   * - N2
     - A sync that meets a soft reset. During the reset the branch cannot
       take it, and just after the release the combiner still flushes and
       would restart the phase from zero at the end of the flush.
     - medium
     - A branch in soft reset ignores the sync. A sync after the clearing
       write, from its next clock on, is taken and its phase runs on
       through the flush instead of the restart.
     - ``top_corner/test_nco_sync.py`` (sync during a soft reset and in the
       first clock after one), ``test_combiner_sync.py`` (during ``clear``,
       in the first clock after it and in the flush after reset).
   * - T1
     - A sync late in the flush after a soft reset, for example the third
       transfer after the release (``s = r + 16``), has no defined phase,
       because the rule that the loaded phase replaces the restart at
       ``f + 2`` gives a negative clock count.
     - medium
     - The rule is given by clock. With ``s <= f - 10`` the sync replaces
       the restart, and with ``s >= f - 9`` the restart happens and the
       sync then loads ``P(s + 12)`` (*Carrier combiner*, section Phase
       sync). The RTL already behaved so.
     - ``test_combiner_sync.py`` for ``s <= f - 10``. The case
       ``s >= f - 9`` is not tested.
   * - T2
     - A coefficient read presented in the clock of the sequencer's
       rollback (clock ``X``), before ``SWAP_BUSY`` rises, had no stated
       outcome, and could have returned the rolled-back coefficients beside
       the old table.
     - medium
     - The read is served first and returns the coefficients from before
       the rollback, because the solver claims the store only from the
       clock after the start. The same holds in clock ``E`` (*Interface
       specification*, section Coefficient window).
     - None. The case is not tested.
   * - T3
     - The trial starts at the swap request in clock ``E``, while the old
       table drives the PA for about 55 more clocks, so a trip caused by
       the old table in that time rolls back the new one.
     - medium
     - Not changed. A trip near the flip cannot be told apart by cause, and
       charging the new table keeps a diverging table out of service at the
       cost of one adaptation. The reason is given in *Job sequencing and
       adaptation rules*, section Outcomes.
     - ``trip_on_trial`` (sequencer unit test) for the trip in clock ``E``.
   * - T4
     - After a soft reset or retune of one branch, only a sync of every
       branch restores the phase relation, and it steps the carrier on the
       branches that kept their phase. A sync of one branch into the
       running phase of the others needs the clock distance between two
       syncs, which software cannot know.
     - medium
     - Not built. The Interface specification states that restoring the
       relation steps every selected branch. A common sample counter with a
       sync at a programmed count would remove the step. Listed in the known
       issues.
     - ``top_corner/test_nco_sync.py`` (a sync of every branch after a soft
       reset).
   * - T5
     - *Adaptation engine*, section Coefficient store, still said that the
       store and the bank change together at a commit.
     - low
     - Reworded. The store changes about 22 clocks before the flip, and the
       readback hides the difference.
     - None.
   * - T6
     - The flip was given as 65 clocks after ``E`` and also as the first
       clock with ``swap_busy`` low, one clock apart.
     - low
     - The flip is clock ``E + 66`` (or ``X + 66``), the first clock with
       ``swap_busy`` low, everywhere.
     - ``test_engine_status.py`` reads on both sides of the flip.
   * - T7
     - A phase step of a carrier in traffic splatters in the composite and
       can reach a neighbouring carrier of the other operator.
     - low
     - The Interface specification notes the splatter and tells you to
       sync a carrier before you enable it or while it carries no traffic.
     - ``top_corner/test_nco_sync.py`` shows that the other carrier's own
       samples are unchanged. The splatter is not measured.
   * - T8
     - The definition of a late build slot used the term it defined.
     - low
     - Reworded.
     - None.
   * - H1
     - The envelope check keeps the delay within one sample of the envelope
       lag, but nothing bounds the envelope lag's own error. On two 20 MHz
       carriers at -138.24 and +138.24 MHz (fringes 2.67 samples apart) a
       float model of the specification accepted 2 to 3 of 384 delays 2.6 to
       2.75 samples off, and on the -100 and +100 MHz pair 5 of 1,536 one
       fringe off, with the quality check passed.
     - high
     - Fixed. The integer pass walks the lags from ``De - 6`` to
       ``De + 6``, and a side peak of ``M`` within four lags of ``D*`` that
       reaches 7/8 of ``M(D*)`` refuses the delay as ambiguous
       (*Adaptation engine*, section Integer delay). Without a held delay
       such plans are refused at most delays. A held delay per branch,
       written by software or set by a successful slot, fixes ``D*`` at
       the lag nearest it and replaces the side-peak check, so the search
       cannot land on a fringe (section Held delay). ``test_drive.py``
       writes it for its -100 and +100 MHz branch.
     - ``test_align_ambiguous_rtl.py`` (three spaced pairs at 13 delays
       each, and a delay of 12.08 on the -138.24 and +138.24 MHz pair that
       was accepted 2.67 samples off before), ``test_align_held_rtl.py``
       (the same pairs, one 20 MHz carrier and the four-carrier plan at
       three delays, with and without a held delay),
       ``scripts/gen_align_taps.py --sweep``.
   * - H2
     - A single 20 MHz carrier is refused by the envelope check in 25 of 384
       delays, and during a trial ``OUTCOME_ALIGN_WEAK`` counts as
       divergence, so a good table can be rolled back.
     - medium
     - Kept and bounded. An ambiguous refusal is an alignment refusal and
       counts as divergence during a trial, so no refusal keeps a table on
       trial. The rule is given once, in *Job sequencing and adaptation
       rules*, section Divergence that blocks its own detection.
       ``AMBIGUOUS`` in ``ENG_BR_DELAY`` tells it from a quality refusal.
       With a held delay no side-peak refusal occurs, but a single narrow
       carrier can still be refused by the check against the held delay. Listed in the
       README's known issues.
     - ``rollback_on_divergence`` in ``test_job_seq.py`` (ambiguous
       refusal with the comparison pending), ``test_align_plans_rtl.py``
       and ``test_align_held_rtl.py`` (refusals of one 20 MHz carrier).
   * - H3
     - The side-peak condition of the tolerances can be read as a local
       maximum inside the interval or as the largest value on it, and the
       two readings put fringes 2.5 to 3.5 samples away inside or outside
       the conditions.
     - medium
     - Fixed. The condition is a local maximum, defined in *Adaptation
       engine*, section Accuracy, and the sweep of
       ``scripts/gen_align_taps.py`` uses it.
     - ``plan_side_peak`` in ``align_channel.py``.
   * - H4
     - The error quoted for a pair of 20 MHz carriers at -200 and +200 MHz
       (up to 1.91 samples) is one seed's figure, and a float model of the
       specification found errors up to 3.625 samples.
     - low
     - Fixed. The pair is now refused at every delay of the sweep without
       a held delay, and found within the tolerances with one.
     - ``test_far_pair_found_or_refused`` (no longer an expected failure),
       ``far20`` in ``test_align_ambiguous_rtl.py`` and
       ``test_align_held_rtl.py``.
   * - H5
     - Review of the side-peak check. (1) With a reach of two lags, two
       20 MHz carriers at -100 and +100 MHz were still aligned one fringe
       off in 8 of 3,072 delays. (2) An ambiguous refusal that left the
       trial pending could keep a diverging table in service. (3) The sweep
       table did not match the changed search. (4) The text on the -138.24
       and +138.24 MHz pair was wrong. (5) The trial rule was given in two
       documents that disagreed. (6) The stop and done clocks, the readback
       of ``ambiguous`` and the walk timing were missing.
     - high
     - (1) The reach is four lags (five after H6), and a held delay lets
       such plans adapt, see H1. (2) Ambiguous refusals roll back as before, see H2. (3) The
       table is regenerated. (4) Reworded with the sweep's figures. (5) The
       rule is stated once, in *Job sequencing and adaptation rules*,
       section Divergence that blocks its own detection. (6) An ambiguous
       refusal is outcome 3 in every respect and comes in the clock of a
       quality refusal. ``AMBIGUOUS`` reads back in ``ENG_BR_DELAY``. The
       Implementation section says which walks precede the next pass.
     - As for H1 to H4, and ``readback_registers`` in
       ``test_engine_regs.py``.
   * - H6
     - Review of the held lag. (1) Without a held lag the -100 and +100 MHz
       pair of 20 MHz carriers is refused at almost every delay, so a lag
       learned only from successful slots is almost never learned. (2) An
       integer lag held for the -200 and +200 MHz pair refuses about 16% of
       loop delays, those near a half sample. (3) A slot running when you
       clear ``VALID`` set it again from the old path. (4) A written lag one
       fringe off is accepted with nothing to show it. (5) A learned lag
       was not within the half sample required of it. (6) An ambiguous
       refusal during a trial rolls back a good table. (7) Soft reset
       cleared the lag although the loop delay does not change. (8) The
       side-peak check reached four lags where the text spoke of 4.5
       samples. (9) The result text contradicted the register map. (10) A
       change of ``ENG_LAG`` left a lag outside the new range. (11) Timing,
       strobes and read clocks were not given.
     - high
     - (1) Kept. A side peak within the reach is refused, because accepting
       it lets the pair settle one fringe off in about 0.3% of slots.
       Learning from agreeing candidates of several refused slots is not
       built, so without a written delay the pair adapts seldom (README,
       Known issues). (2) and (5) The register holds a delay in eighths,
       ``D*`` is the lag nearest it and the result must lie within four
       eighths of it. A slot sets it from its own ``EIGHTHS`` (*Adaptation
       engine*, section Held delay). (3) A slot sets it only if the slot
       took no held delay and nothing wrote it since the previous record
       of the branch. (4) ``ENVELOPE`` in ``ENG_BR_DELAY`` reads ``De``,
       and the envelope search runs in every slot. (6) Kept, because
       leaving the trial pending can keep a diverging table in service.
       With the delay held through soft reset the case arises only when
       software clears it. (7) Soft reset keeps it. (8) The reach is five
       lags, with the walk from ``De - 7`` to ``De + 7``. (9) Corrected,
       and an ambiguous delay is reported whatever the inverse gain. (10)
       A write to ``ENG_LAG`` clears ``VALID`` of every branch. (11) The
       timing is that of a slot without a held delay, the walk still runs,
       and the strobes and the read in the recording clock are given in
       *Interface specification*.
     - ``test_align_held_rtl.py`` (five plans at three delays with and
       without a held delay, and held delays on and beyond the edges),
       ``test_engine_lag.py`` (writes, strobes, learning, the write that
       meets a record, ``ENG_LAG``, soft reset), ``test_loop_held_lag.py``
       (write, readback, learning, use and soft reset on the top level),
       ``test_drive.py`` and ``scripts/gen_align_taps.py --sweep --held``.
   * - K1
     - A stage 1 peak one sample before stage 0's peak across a clock
       boundary is decided before stage 0's charge counts in its gate, so
       after a 20 dB drop both stages spend their saved budget on the same
       lobe (1.14 times the budget at a leak shift of 12 and a share of
       0.5).
     - high
     - Fixed. The charge of input clock ``u`` counts from ``u +
       PEAK_LATENCY - 4`` to ``u + PEAK_LATENCY + 54`` (``TAP_CARRY`` 32,
       ``CARRY_HOLD`` 59, model ``CARRY_FIRST``), so every stage 1 peak
       under stage 0's pulse is decided with it. *CFR cancellation*,
       section EVM budget gate.
     - ``charge_alignments`` (fails before the fix at -16 and -1 clocks),
       ``slot_after_drop_earlier_leak12``, ``slot_after_drop_leak10`` and
       ``slot_after_drop_leak14``.
   * - K2
     - Parts of one LSB (an excess of (2, 2) with a weight of 0x2000) are
       not empty, so a stream of them still holds a group's generators.
     - medium
     - Fixed. A part carries a pulse only when its carrier is enabled and
       a component of ``gamma_c`` is 2 or more in magnitude, and a peak
       without such a part is empty. *CFR cancellation*, section Pulse
       allocator.
     - ``faint_peaks`` (fails before the fix with 40 drops per stage).
   * - K3
     - The bound of 256 clocks raises the float PAPR within the budgets by
       0.52 dB at a leak shift of 14, and the float study leaves out the
       carried charge.
     - high
     - Kept, because the EVM requirement after a 20 dB drop needs it. The
       figures are marked as leaving out the carried charge, and the PAPR
       known issue names the cost. Applying the bound only after a drop is
       not built.
     - ``dv/nr/cfr_study.py``, part ``hold``.
   * - K4
     - The drops covered at leak shifts 11 to 13 rest on the worst case
       without overlapping pulses, which the dense stream of the tests
       exceeds.
     - medium
     - *CFR cancellation* states that the requirement is shown by test at
       leak shifts 10 and 14 with a share of 0.5 only.
     - ``slot_after_drop_leak10`` and ``slot_after_drop_leak14``.
   * - K5
     - The cost of the eighth at a leak shift of 10 was compared with no
       named reference.
     - low
     - Reworded.
     - None.
   * - K6
     - A stage 1 peak 17 to 76 clocks before stage 0's peak is decided
       before stage 0's charge counts (and one further back before stage 0
       decides), so both stages spend their saved allowance, ``(1 + f) *
       S`` together.
     - high
     - The claim is corrected, and the hardware is not changed. Passing
       stage 0's charge straight into stage 1's gate would still leave
       every stage 1 peak more than 76 clocks earlier, so it does not bound
       the burst. Such peaks are not the same peak, so their pulses add in
       power. The clock-by-clock run (``dv/nr/cfr_study.py credit``) now
       also runs stage 1 without the charge and with pulses that add in
       power, and the case with the charge is the worse in every entry of
       the table but two at a leak shift of 16 (by 0.001). The partial cross term of a stage 1 peak 17 to 32 clocks
       earlier is not in the run and is stated.
     - ``charge_alignments`` (-76 and -17 clocks admitted whole, as
       specified). The partial overlap is not tested.
   * - K7
     - The pass limit of budget plus 0.3 points is 1.12 times only at a
       2.5% budget, and the table's figures at 20 dB pass only up to 4.1%
       at a leak shift of 10 and 3.0% at 12.
     - high
     - *CFR cancellation* states the limit as ``1 + 0.3 / b`` for a budget
       of ``b`` percent, gives the budget range per leak shift and
       recommends a leak shift of 14 only, where every budget passes. No 5%
       case was added, because each slot test takes about 2.5 minutes.
     - None at other budgets than 2.5%.
   * - K8
     - The PAPR within the budgets (8.60 dB at a leak shift of 14) misses
       the 7.5 dB target, and the gate counts a part in ``F_c`` in full
       while its samples already enter ``B_c`` (and a carried charge from
       ``u + PEAK_LATENCY + 21`` to ``u + PEAK_LATENCY + 54``).
     - high
     - Open. It belongs to the rework of the CFR gate, and this change
       does not alter the PAPR behaviour for it. Listed in the README's
       known issues.
     - None.
   * - K9
     - A peak whose owner group's parts are all one LSB still takes a
       generator of the owner group for the other group's pulse (three
       group 0 carriers at 0x2AAB, one group 1 carrier at 0x8000, an
       excess of (4, 0) in each group).
     - medium
     - Fixed. Such a peak is handed to the other group in clock ``P + 7``.
       *CFR cancellation*, section Pulse allocator.
     - ``faint_owner_peaks``.
   * - K10
     - "At most one LSB" does not hold for table entries of 1.5 or more.
     - low
     - The reason now names table entries below 1.5 (24,576).
     - None.
   * - K11
     - The spacing of grants of one generator was given as 31 clocks in
       one place and 32 in another.
     - low
     - Both now say that a generator granted in clock ``A`` is not granted
       again before clock ``A + 32``, which is what the allocator's
       assertion checks.
     - ``dense_peaks``.
   * - K12
     - The EVM measure, the stimulus of the slot tests, the leak shift of
       each stage in the table and the share at which each entry is worst
       were not given.
     - low
     - *CFR cancellation* defines the EVM and the stimulus, and states the
       same leak shift in both stages. The share of each worst entry is
       not given, and the table gives the worst over the shares.
     - ``slot_after_drop_leak10``, ``slot_after_drop_leak14``,
       ``slot_after_drop_earlier_leak12``.
   * - Y1
     - The quality check of alignment split the 46-bit energy product into
       four 12-bit chunks, so the top chunk selected bits 47 and 46 past the
       end of the product. Verilator reads them as 0, but Yosys with
       read_slang reads them as X, the multiply by the quality word turns
       the whole chunk into X, and the optimizer then folds the check.
       Every alignment was refused in the netlist of ``sdf_align_gain``,
       and its gain outputs were constant.
     - high
     - The product is zero-extended to whole chunks before the split. The
       simulation results are unchanged.
     - ``make synth SYNTH_TOP=sdf_align_gain SYNTH_KEEP=``, whose constants
       report lists no output, and ``test_align_smoke.py``,
       ``test_align_tolerance_rtl.py``.
   * - D1
     - A carrier whose captures peak at node 30, on a loop PA that
       saturates at 0.72 of full scale, ends every slot from identity with
       ``OUTCOME_DIVERGING`` and no clamped entry. The first step is 0.41
       against the reset ``ENG_STEP_LIMIT`` of 0.25, most of it in the
       power-4 coefficients, which are large at low drive.
     - medium
     - The limit compares the step's energy through the diagonal of ``R``,
       relative to ``Ex``, which does not depend on the drive. The reset
       value is 1/16. The first step there is 0.0055, and the carrier
       adapts at the reset limit.
     - ``test_loop_step_limit_model.py``, ``step_limit``
       (``test_solver.py``) and ``test_louder.py`` at the reset limit.
   * - D2
     - Scaling by ``2^(-2 k_0)`` as well as by ``2^(2 k_t)`` lets the same
       correction read up to 16 times larger at one drive than at another,
       and the margin of the reset value is smaller than that.
     - high
     - The step is taken relative to ``Ex`` through the reciprocal of check
       2, so only the rounding of each term remains, and ``step`` lies
       between a quarter of and once the diagonal energy. A sweep from
       node 30 to 60 in 16 steps gave 0.27 to 0.94 of it, and every sound
       step passed. Weighting each term by its scaled diagonal would remove
       the rest, but that needs every ``R'[t][t]`` kept through the
       Cholesky, and it is not built. Listed in the known issues.
     - ``test_drive_sweep`` and ``test_first_steps``
       (``test_loop_step_limit_model.py``).
   * - D3
     - A fixed loop delay whose fraction lies just above one half, with the
       lower integer chosen by alignment, leaves up to 1/4 sample of delay
       error. Such a step reads 0.19 to 0.22 and is refused on every slot.
     - high
     - Not fixed in the limit, because the gap is in the alignment, whose
       fractional search does not reach ``D* + 1/2``. The coefficient-unit
       limit refused those steps as well. Listed in the known issues.
     - ``test_first_steps`` (``test_loop_step_limit_model.py``) shows the
       refusal. No alignment test covers the corner.
   * - D4
     - With nearly collinear memory lags, as a narrow carrier gives, a
       sound step is made of large terms that cancel, and the same PA and
       drive can land above the limit.
     - high
     - The figures now name their carrier plan, basis and ``ENG_LAMBDA``.
       Narrow carrier plans were not measured. Listed in the known issues.
     - none
   * - D5
     - A basis term 0 that is not the linear term of lag 0 made every step
       thousands of times larger, with no check.
     - medium
     - The step is relative to ``Ex``, so the basis order no longer matters.
     - ``step_limit`` (``test_solver.py``), bit-true against the model.
   * - D6
     - ``step`` grows as ``mu^2``, so the limit holds only at the reset
       ``ENG_MU``.
     - medium
     - The specification says to scale the limit by ``(mu / 0.5)^2``. The
       limit stays on the damped step, because that is what the table
       receives.
     - none
   * - D7
     - ``fl(mu * mu) * 2^(-2 k_0)`` could flush to zero, and a NaN step then
       passed. A NaN limit turned the check off.
     - low
     - The product is formed before the reciprocal of ``Ex``, the step must
       satisfy ``step <= ENG_STEP_LIMIT``, so a NaN step or limit refuses,
       and the legal range of the register is stated.
     - ``step_limit`` (``test_solver.py``), with a NaN limit.
   * - D8
     - The rounding bound gave no tolerance for a model that computes the
       exact measure, and ``delta`` is no longer stored.
     - low
     - The specification names the bit-true ``step`` as the only reference
       and says how a test forms ``delta[t]`` from word ``900 + t``.
     - ``test_solver_smoke.py`` forms ``delta`` that way.
