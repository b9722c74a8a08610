Design review
=============

The specifications and their changes were reviewed against the
requirements, with only the requirements and the documents under review as
input. The reviews of rows F1 to F6, H1 to H4, K1 to K5, M1 to M5 and T1 to
T8 took place after the RTL was built, and the final text of rows J5 to J7
was not reviewed again. The change of rows J1 to J6 was taken out (J8), and the final text of
rows B5 and O1 to O6 was not reviewed again. Rows U1, U2, Y1 and Z1 to
Z10 record faults found by measurement, synthesis and layout, and so do
rows I1, I9 and I19, whose changes rows I2 to I8 and I10 to I18
reviewed. The corrected text of rows I2 to I8 and I10 to I18 was not
reviewed again. Rows P3 to P6 concern candidates of the
CFR study that are not built (*Verification plan*, section CFR study). A
decision marked "known issue" is listed in *Known issues*.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Decision
     - Test or run
   * - R1
     - Weights 15, 1, 1, 1 at a bound of 4 with every branch requesting.
       Plain weighted round-robin lets branch 3 wait six slots.
     - high
     - Fixed. Earliest deadline first takes over when at least ``s`` branches
       have deadlines within ``s`` slots.
     - ``make formal`` (``dv/formal/sched``), ``test_obs_sched.py``,
       ``test_sched_heavy.py``, ``test_sched_equal.py``,
       ``test_sched_weighted.py``.
   * - R2
     - A shadow write right after a software swap mixes two tables in the
       rollback copy, and a swap in mid-build installs half-built LUTs.
     - high
     - Fixed. The swap copies the active bank before it flips, shadow writes
       wait while it is pending, and APB shadow writes are refused while the
       engine owns the branch.
     - DPD unit tests ``write_after_swap_request`` and ``random_traffic``,
       top-level ``ownership_refusals`` and ``back_to_back_slots``.
   * - R3
     - The first swap after reset saves a never-written bank as a valid
       rollback copy.
     - high
     - Fixed. A swap out of bypass records bypass as the rollback state, and
       a rollback to it re-enters bypass.
     - DPD unit test ``rollback_to_bypass`` and the top-level bit-true
       rollback test, from random initial state.
   * - R4
     - A table loaded entry by entry beside identity engine coefficients is
       undone by every slot.
     - medium
     - Fixed. An entry-by-entry swap clears ``C_VALID``, and slots are
       refused until software writes coefficients and builds.
     - ``entry_loaded_refused`` (``test_engine_ownership.py``),
       ``test_drive.py``.
   * - R5
     - A trip late in a capture gives an accepted solve on a near-zero tail.
     - medium
     - Fixed. A capture is refused if the protection gain left unity, and a
       trip or soft reset in the slot cancels its swap.
     - ``trip_in_capture``, ``trip_in_solve`` (``test_engine_trips.py``),
       ``test_contain_trip.py``, ``peak_trip_ramp``, ``mean_trip``.
   * - R6
     - A carrier that drops 10 dB at a window edge keeps a budget ten times
       too large, about 7.9% EVM.
     - medium
     - Fixed. Leaky buckets for carrier and injected energy with the same
       leak, and no pulses for a disabled carrier.
     - ``budget_step``.
   * - R7
     - Overlapping pulses on one carrier add coherently, so 1.67 times the
       charged energy was injected.
     - high
     - Fixed. The injected energy is measured on each carrier's summed
       cancellation, plus the predicted energy of pulses in flight.
     - ``dense_peaks``, ``budget_step``, top-level NR tests.
   * - R8
     - With two stages and 64-sample pulses, 7.5 dB PAPR and 2.5% EVM were
       not reached together in a model run.
     - high
     - No requirement eased. Each group's share is cancelled in its own
       carriers and the budgets take precedence. The PAPR target stays a
       known issue.
     - Top-level NR frame tests.
   * - R9
     - The main-path delay left out about ten clocks, so pulses landed about
       20 samples late.
     - medium
     - Fixed. The delay is the full peak-to-subtractor latency plus half the
       pulse span.
     - ``isolated_peaks`` (CFR).
   * - R10
     - The capture buffers were twice the needed size and the solver
       workspace could not hold 40 terms.
     - medium
     - Fixed. Buffers of 4,096 by 64 bits per stream, and a workspace of
       1,024 complex words.
     - ``pa_solves``, ``random_solves`` at 40 terms, module synthesis of the
       capture unit.
   * - R11
     - Single-precision normal equations lose accuracy on nearly collinear
       memory lags.
     - medium
     - Fixed. Power-of-two scaling to a unit diagonal before conversion, with
       the regularization on that scale.
     - ``pa_solves``, ``random_solves`` and the model accuracy tests in
       ``test_solver.py``, against ``numpy.linalg.lstsq``.
   * - S1
     - One branch alone gets consecutive slots, and the second builds into
       the bank that the first slot's swap is about to activate.
     - high
     - Fixed. A slot waits for any pending swap or rollback of its branch
       before it settles.
     - ``back_to_back_slots`` (``test_engine_slots.py``), sequencer unit
       test.
   * - S2
     - A diverging table makes every later capture clip, misalign or trip, so
       it is never rolled back.
     - high
     - Fixed. During a table's trial such a refusal counts as divergence and
       rolls back.
     - ``clip_after_swap_rolls_back``, ``silent_after_swap_keeps_pending``,
       sequencer unit tests incl. ``trip_on_trial``.
   * - S3
     - Two stages cancel one peak with aligned pulses, each charging its own
       part, and the carrier reaches 3.54% EVM.
     - high
     - Fixed. Stage 2 adds stage 1's delayed cancellation to its own before
       it measures energy.
     - ``two_stage_overlap``.
   * - S4
     - Nothing holds the predistorter's overall gain, so solve noise makes it
       wander.
     - medium
     - Fixed. The linear gain hold scales each new solution to a programmed
       gain.
     - ``test_solver.py`` (bit-true), ``test_loop_gain_drift.py``.
   * - S5
     - A slot still running after adaptation is disabled writes over a table
       that software swapped in by hand.
     - high
     - Fixed. Clearing the enable cancels the slot's build and swap, and
       ``ENGINE_OWN`` stays high until the slot stops.
     - ``disable_then_manual_swap``, sequencer unit test.
   * - S6
     - One operator raises its gain by 6 dB and the branch monitor takes the
       other operator off air.
     - high
     - Fixed. A per-group power limit in the combiner removes only that group
       first.
     - Combiner unit test ``test_combiner_group_limit``.
   * - G1
     - A floor shift in partial admission lets a part of -1 through at zero
       charge.
     - low
     - Fixed. The coefficient is shifted toward zero.
     - ``small_fractions``.
   * - G4a
     - A carrier that saved allowance spends it in a burst after a 10 dB drop
       (3.4% EVM in a model run).
     - high
     - No fix in this row. The fast meter and bucket hold of P1 and Q1
       address the same burst.
     - None of its own. ``credit_after_drop`` (P1) covers the burst.
   * - G5
     - A disabled carrier must get nothing, not a fraction.
     - low
     - Fixed. The enable check comes before the fraction search.
     - ``budget_step``.
   * - G6a
     - Stage 2 splits again a residual that group 0 was refused in stage 1
       and charges part of it to group 1.
     - medium
     - No fix in this row. The split against the raw composite (P3)
       addresses the same case.
     - None of its own. ``refused_group_split`` (P3) covers the case.
   * - G8
     - Admission is first come first served, so the budget may not reach the
       largest peaks.
     - medium
     - Confirmed. With the gate open 7.5 dB needs about 3.6% EVM, so no
       admission rule meets both targets. Known issue.
     - ``cfr_papr_evm``.
   * - C1
     - ``SWAP`` while the engine owns the branch puts a half-built table
       live.
     - high
     - Fixed. ``SWAP`` and ``ROLLBACK`` complete with ``PSLVERR`` while
       ``ENGINE_OWN`` is high.
     - ``engine_own_commands``.
   * - C2
     - Ownership rises while a host shadow write waits behind a swap.
     - medium
     - Fixed. Every refusal check is made again at every edge while a request
       waits.
     - ``ownership_while_waiting``.
   * - C3
     - The Interface specification lacked the ``PSLVERR`` for a host shadow
       write while the engine owns the branch.
     - medium
     - Fixed in the Interface specification.
     - ``engine_own_commands``, ``random_traffic``.
   * - C4
     - A reset in mid-swap leaves the old table in the shadow, and the text
       invited a repeated swap.
     - medium
     - Fixed. Bank 1 is the shadow after every reset, and you must reload it
       before the first swap.
     - ``reset_during_swap``, ``write_before_reset``.
   * - C5
     - The ports table said that ``pprot`` is ignored.
     - medium
     - Fixed. ``pprot`` is checked on the host window.
     - ``host_refusals``.
   * - C6
     - A ``BR_CMD`` write of ``SWAP`` and ``ROLLBACK`` with ``pstrb`` zero
       was both legal and an error.
     - medium
     - Fixed. A bit counts only with its byte strobe, after the protection,
       address and group checks.
     - ``strobes_after_checks``.
   * - C7
     - An operator-0 master can write a group-1 carrier through the group-1
       window, because APB4 has no manager identity.
     - medium
     - Not fixable at the ports. The SoC interconnect or MPU is the isolation
       boundary. Known issue.
     - ``operator_refusals`` covers every cross-window alias.
   * - C8
     - A refused LUT access was said to end one clock sooner than a served
       one.
     - low
     - Fixed. The access clock of every case is given once.
     - ``refused_during_swap``, ``random_refusals``.
   * - C9
     - The command descriptions ignored bypass and the case of both commands
       together.
     - low
     - Fixed. They name ``rollback_valid`` and ``rollback_bypass``.
     - ``rollback_to_bypass``, ``random_traffic``.
   * - C10
     - ``fakeregfile_128x64`` has a write mask that the text denied.
     - low
     - Text fixed. ``sdf_ram_1r1w`` does not bring the mask out, so the read-
       modify-write path stays. Known issue.
     - ``make synth`` of ``sdf_coef_bank``.
   * - E1
     - A stop in the clock before the capture's ``done`` leaves a full buffer
       that nobody retires.
     - high
     - Fixed. At a stop the sequencer retires every buffer of the slot that
       is not free.
     - ``capture_done_meets_cancel``.
   * - E2
     - A software build during a pending comparison lets a later rollback
       restore the diverging table.
     - high
     - Fixed. The build's commit clears ``PREV_VALID`` and
       ``COMPARE_PENDING``.
     - ``build_while_pending``, ``build_commit``.
   * - E3
     - A basis write in mid-slot makes the solver or builder read the wrong
       layout.
     - medium
     - Fixed. Every unit uses one copy of the settings taken in clock ``W``.
     - ``settings_held_for_the_slot``.
   * - E4
     - Build slots take boundaries without a decision and can starve
       adaptation.
     - medium
     - Accepted. The bound counts adaptation slots, and builds are for start-
       up and reconfiguration.
     - None. The scheduling tests run without builds.
   * - E5
     - Weights 15, 1, 1, 1 at bound 4 cannot meet both the weights and the
       bound, and the shares were not stated.
     - medium
     - Fixed. The bound takes precedence, and *Observation scheduler* states
       the shares.
     - ``test_obs_sched.py``, top-level scheduling tests.
   * - E6
     - The reset lag range of 0 to 63 cannot hold the block's own loop delay.
     - medium
     - Fixed. The reset range is 48 to 111.
     - ``test_engine_regs``, closed-loop tests.
   * - E7
     - A trip in a slot's last clock, or one cleared before the next slot, is
       missed.
     - low
     - Fixed. A trip during a trial is latched per branch and the next slot
       rolls back.
     - ``trip_on_trial``.
   * - P1
     - A carrier quiet for a long time saves a quarter of its allowance,
       then drops 10 dB and spends it at once, reaching about 1.67 times its
       EVM budget.
     - high
     - The bound of 256 clocks on the saved budget is replaced by a spend
       meter (the cancellation of the last 2\ :sup:`lambda_f` clocks). A
       carrier keeps at most an eighth of its allowance and no more than
       the spend meter, and a quiet one at most ``Z >> h`` (see B2 and
       B7). *CFR cancellation*, section EVM budget gate, gives the drop limits of
       quiet and active carriers per leak shift and budget.
     - ``saved_room`` (``test_cfr_spill.py``), the slot tests of
       ``test_cfr_slot.py`` and ``credit_after_drop``. The bit-true sweep
       gave 8.23 dB within the budgets at thresholds of 8.2 dB against 8.77
       dB with the bound (``make cfr-study CFR_STUDY_PART=sweep``), and the
       one-branch top 8.28 dB over 8 symbols (``make test``,
       ``test_nr_one_branch.py``), both measured by the verifier.
   * - P2
     - With the allowance nearly spent, a 0.25 dB lower threshold admits a
       smaller fraction of a larger excess and leaves the peak 0.11 dB
       higher.
     - medium
     - Open. The raised-level admission that would solve it is not
       specified or built in this change. The bit-true sweep still rises by
       1.15 dB from thresholds of 8.2 to 6.6 dB.
     - ``make cfr-study CFR_STUDY_PART=sweep``, which fails its rule of at
       most 0.1 dB.
   * - P3
     - The candidate's carried split can hold a generator with empty parts
       and cancel more than the excess.
     - medium
     - Candidate not built. The split as built uses the raw composite, clips
       each part to the excess and takes the owner from the larger component.
     - ``test_cfr_peak_raw.py``, ``refused_group_split``.
   * - P4
     - The candidate gives two allocator decision clocks.
     - medium
     - Open. The candidate is not built.
     - None.
   * - P5
     - The merge window of 16 samples cannot cover a 128-sample pulse, so
       peaks 17 to 38 samples apart are both cancelled in full.
     - medium
     - Open. The merge distance must grow with the pulse.
     - None.
   * - P6
     - Eight low findings of consistency in the candidate's text.
     - low
     - Open. The candidate is not built.
     - None.
   * - A1
     - Two 20 MHz carriers at -100 and +100 MHz have a side peak of 0.985 at
       3.68 samples, and the integer search lands on it.
     - high
     - Fixed. An envelope search comes first, a side peak within five lags is
       refused as ambiguous, and a held delay fixes the lag.
     - ``test_align_ambiguous_rtl.py``, ``test_align_held_rtl.py``,
       ``test_align_tolerance.py``, ``gen_align_taps.py --sweep``.
   * - A2
     - The fractional phases reach only -4/8 to +3/8, so a fraction just
       above one half is off by up to 1/4 sample.
     - medium
     - Accepted. A ninth phase cost more misses elsewhere. The tolerance is
       1/4 sample in that case. Known issue.
     - ``test_just_above_half``, ``test_align_tolerance_rtl.py``.
   * - A3
     - At a half-sample delay on carriers at -180 and +180 MHz the gain was
       2.01% low.
     - medium
     - Fixed in the text. The gain limit in that case is 0.98 of
       ``|r(1/4)|``.
     - ``test_gain_and_phase``, ``test_just_above_half``.
   * - A4
     - At 1,024-sample captures a delay of 302.156 was found as 302.0.
     - medium
     - Fixed in the text. The tolerances hold for a window of 2,048 samples,
       with 3/16 sample for shorter ones.
     - ``test_capture_length``, ``test_short_window``,
       ``test_align_smoke.py``.
   * - A5
     - At -50 dBFS the correlation keeps too few bits and the search ties.
     - medium
     - Fixed in the text. The tolerances need the larger part of ``C(D*)`` at
       2\ :sup:`31` or more.
     - ``test_align_tolerance_rtl.py`` (gain 0.04).
   * - A6
     - The quality check used the integer lag's magnitude, which halves at
       half-sample delays.
     - medium
     - Fixed. The quality is tested at the fractional peak.
     - ``test_quality_at_fractional_peak``, ``test_quality_threshold``.
   * - A7
     - The interpolator's gain above the band was said to stay near one.
     - medium
     - Fixed. The least gain and largest phase error above the band are
       stated.
     - ``gen_align_taps.py``.
   * - A8
     - "Away from the edges" and the bandwidth condition had no definition.
     - low
     - Fixed. The delay must lie 2 samples inside the lag range, and the
       bandwidth comes from the carrier plan.
     - ``test_edge_refusal``, ``test_next_to_edge``.
   * - L1
     - Clamped LUT entries above the counted range reach the actuator on
       peaks louder than the capture.
     - high
     - Fixed. Entries above the node limit repeat the entry at the limit,
       with a margin of 12 nodes.
     - ``test_lut_builder_smoke.py``, ``test_loop_saturation_model.py``,
       ``test_drive.py``.
   * - L2
     - A louder signal after a table's trial clips or diverges, and nothing
       rolls the table back.
     - high
     - Partly fixed. A louder signal below ``ENG_CLIP`` is adapted to (M1),
       but the trial is not reopened. Known issue.
     - ``held_node``, ``test_louder.py``. None for the clip.
   * - L3
     - A software build of a slot's coefficients counts all 64 nodes and
       refuses them.
     - medium
     - Fixed. The store keeps the fit node with the coefficients, and a build
       uses it.
     - ``test_solver.py``, ``test_job_seq.py``.
   * - L4
     - Five wording faults in the node limit text.
     - low
     - Fixed.
     - None.
   * - Q1
     - After a power drop both CFR stages spend their saved eighth on the
       same peak.
     - high
     - Fixed. Each stage passes its charge on with the peak, and the saved
       budget is bounded by 256 clocks.
     - ``slot_after_drop_leak14``, ``slot_after_drop_leak10``,
       ``credit_after_drop_two_stages``.
   * - Q2
     - A 20 dB drop at a leak shift of 14 reaches 1.31 times the budget, and
       nothing limits the leak shift.
     - high
     - Not limited in hardware. *CFR cancellation* gives the largest drop per
       leak shift.
     - ``test_cfr_meters.py``.
   * - Q3
     - The pass criterion was the budget plus 12%, with no window.
     - medium
     - Fixed. The budget plus 0.3 points over every 0.5 ms slot.
     - ``budget_step``.
   * - Q4
     - A peak with no pulse holds a generator for up to 47 clocks.
     - medium
     - Fixed. Empty peaks are removed before the allocator.
     - ``empty_peaks``.
   * - Q5
     - The hold, the fast meter, rises, saturation and a differing raw
       composite had no tests.
     - medium
     - Fixed. Tests added.
     - ``test_cfr_meters.py``, ``test_cfr_gate.py``,
       ``test_cfr_peak_raw.py``, ``test_cfr_model.py``.
   * - Q6
     - The only PAPR figure was at thresholds of 8.0 dB.
     - medium
     - Fixed. *CFR cancellation* gives float figures at leak shifts 10 and
       14.
     - ``dv/nr/cfr_study.py``.
   * - Q7
     - Four wording faults.
     - low
     - Fixed.
     - None.
   * - L5
     - Near full drive an entry above the capture's range refuses every slot,
       so the branch stops adapting.
     - high
     - Fixed. Entries above the fit node are clamped and counted in
       ``CLAMPED``. A clamp at or below it still refuses.
     - ``saturation``, ``clamped_count_recorded``,
       ``test_loop_saturation_model.py``, ``test_loop_drive_model.py``.
   * - U1
     - The accumulator exceeds its clock allowance at 1 to 5 and 7 to 8
       terms.
     - medium
     - Fixed for 6 to 40 terms by a paired write-out. One pass of 1 to 5
       terms stays over. Known issue.
     - ``test_basis_accum_timing_sweep``,
       ``test_basis_accum_timing_one_pass`` (expected failure).
   * - F1
     - One pass of 1 to 5 terms is over the allowance by ``d + P - 3`` clocks
       at every ``d``.
     - medium
     - Accepted, below the required sweep of 8 to 40 terms. Known issue.
     - ``test_basis_accum_timing_one_pass`` (expected failure).
   * - F2
     - A start refused for its basis count would still have streamed a pass.
     - medium
     - Fixed. A refused start raises no request, and an assertion checks it.
     - ``bad_settings_and_cancel``, ``cancel_and_settings``.
   * - F3
     - At ``d = 1`` the lanes have too few clocks to set their selects
       between passes.
     - medium
     - Fixed. A shadow copy fills in 16 clocks and switches for the first
       sample of its pass.
     - ``random_tables``, ``cancel_and_settings``.
   * - F4
     - At 9 terms the last pass writes nothing, so ``done`` is not one clock
       after the last write.
     - low
     - Fixed. ``done`` comes ``P + 37`` clocks after the last sample.
     - ``timing_sweep``.
   * - F5
     - The clock count used one ``d`` for every pass.
     - low
     - Fixed. The count sums ``Nu + d_s`` over the passes.
     - None.
   * - F6
     - The port of a split pair, ``WS_BANKS`` and the number of responses
       were not given.
     - low
     - Fixed.
     - ``test_basis_accum.py``.
   * - U2
     - The Newton steps and the arming of simulation checks were repeated.
     - low
     - Fixed. Shared modules ``sdf_fp_newton_update``,
       ``sdf_fp_newton_finish`` and ``sdf_check_arm``.
     - ``test_solver.py``, ``test_solver_smoke.py``,
       ``test_basis_accum_smoke.py``.
   * - M1
     - A louder signal meets a table clamped below its new fit node, and
       every slot ends diverging.
     - high
     - Fixed. Each LUT keeps a held node, and a clamp refuses only below it.
     - ``held_node``, ``test_louder.py``.
   * - M2
     - ``CLAMPED`` after a cancelled build was undefined.
     - medium
     - Fixed. ``CLAMPED`` is the count of a ``done`` in the slot.
     - ``clamped_count_recorded``.
   * - M3
     - Coefficients written back by software get a fit node of 63.
     - medium
     - Fixed. Terms 62 and 63 of each window half are node words that you
       read and write back.
     - ``node_words``.
   * - M4
     - ``K`` counts three leading samples that no sum sees.
     - low
     - Stated in *Adaptation engine*.
     - None.
   * - M5
     - The clamp count after a bank error was undefined.
     - low
     - Fixed. An entry is counted when its I write is presented.
     - None.
   * - V1
     - Host accesses refused the node words and mapped term 63 into the RAM.
     - high
     - Fixed. Terms 62 and 63 come from flip-flops, never from the RAMs.
     - ``node_words``.
   * - V2
     - One held node for all 12 LUTs exempted nodes where another LUT
       followed its polynomial.
     - medium
     - Fixed. Each LUT keeps its own held node.
     - ``held_node``.
   * - V3
     - The build outcomes named only ok and diverging.
     - low
     - Fixed in the Interface specification.
     - None.
   * - V4
     - The held node's definition fails after host writes.
     - low
     - Fixed. The held node is the stored value and is trusted as written.
     - ``node_words``.
   * - V5
     - Commit timing, reset values, reserved bits and build commits of the
       node words were missing.
     - low
     - Fixed in *Adaptation engine* and the Interface specification.
     - ``node_words``.
   * - W1
     - A rollback stop on the boundary of a waiting build slot shows ``BUSY``
       low while the build has begun.
     - medium
     - Fixed. A late slot counts as running from its grant.
     - ``late_build_slot_status``, ``late_slot_after_rollback``,
       ``busy_through_late_start``.
   * - W2
     - Between the store's commit and the bank's flip, status and
       coefficients show the new table beside the old bank.
     - medium
     - Fixed. The status holds and window accesses wait while ``SWAP_BUSY``
       is high.
     - ``test_engine_status.py``, sequencer unit tests.
   * - W3
     - A trip remembered on trial outlives the rollback or build that
       replaced the table.
     - medium
     - Fixed. The trial and the remembered trip end with the rollback or the
       build's swap.
     - ``late_slot_after_rollback``, ``build_ends_trial``,
       ``slot_after_stop_not_charged``.
   * - N1
     - After a soft reset of one branch a carrier's phase differs from the
       other branches, which breaks precoding.
     - high
     - Fixed. ``NCO_SYNC`` loads ``BR_NCO_PHASE[c]`` into every selected
       carrier and branch on one clock.
     - ``test_combiner_sync.py``, ``test_nco_sync.py``.
   * - N2
     - A sync that meets a soft reset or its flush.
     - medium
     - Fixed. A branch in soft reset ignores the sync, and one after the
       release runs through the flush.
     - ``test_nco_sync.py``, ``test_combiner_sync.py``.
   * - T1
     - A sync late in the flush had no defined phase.
     - medium
     - Fixed. The rule is given by clock (*Carrier combiner*, section Phase
       sync).
     - ``test_combiner_sync.py`` for ``s <= f - 10``. ``s >= f - 9`` is not
       tested.
   * - T2
     - A coefficient read in the clock of a rollback had no stated outcome.
     - medium
     - Fixed in the text. It is served first and returns the coefficients
       from before the rollback.
     - Not tested.
   * - T3
     - The trial starts at the swap request, so a trip caused by the old
       table rolls back the new one.
     - medium
     - Accepted. A trip near the flip cannot be told apart by cause.
     - ``trip_on_trial``.
   * - T4
     - Restoring the phase relation after one branch's soft reset steps every
       branch.
     - medium
     - Not built. A sync at a common sample count would avoid it. Known
       issue.
     - ``test_nco_sync.py``.
   * - T5
     - The store and bank were said to change together.
     - low
     - Fixed.
     - None.
   * - T6
     - The flip was given as two different clocks.
     - low
     - Fixed. The flip is ``E + 66``.
     - ``test_engine_status.py``.
   * - T7
     - A phase step in traffic splatters onto the other operator's carriers.
     - low
     - Documented. Sync a carrier before you enable it.
     - ``test_nco_sync.py``. The splatter is not measured.
   * - T8
     - A definition used the term it defined.
     - low
     - Fixed.
     - None.
   * - H1
     - The envelope lag's own error was not bounded, and fringe-spaced pairs
       were accepted a fringe off.
     - high
     - Fixed. The integer walk is bounded around the envelope lag, a side
       peak is refused, and a held delay replaces the check.
     - ``test_align_ambiguous_rtl.py``, ``test_align_held_rtl.py``,
       ``gen_align_taps.py --sweep``.
   * - H2
     - One 20 MHz carrier is refused in 25 of 384 delays, which rolls back a
       good table on trial.
     - medium
     - Accepted. No refusal may keep a table on trial. Known issue.
     - ``rollback_on_divergence``, ``test_align_plans_rtl.py``,
       ``test_align_held_rtl.py``.
   * - H3
     - The side-peak condition had two readings.
     - medium
     - Fixed. It is a local maximum (*Adaptation engine*, section Accuracy).
     - ``plan_side_peak``.
   * - H4
     - The error quoted for the -200 and +200 MHz pair was one seed's figure.
     - low
     - Fixed. The pair is refused without a held delay and found with one.
     - ``test_far_pair_found_or_refused``, ``test_align_held_rtl.py``.
   * - H5
     - Six faults of the side-peak check, among them a reach of two lags that
       still allowed fringe errors.
     - high
     - Fixed. The reach is five lags and the trial rule is stated once.
     - As H1 to H4, and ``readback_registers``.
   * - H6
     - Eleven faults of the held lag, among them a pair almost never learned
       without it.
     - high
     - Fixed or accepted item by item. The held delay is in eighths, kept
       through soft reset, and cleared by an ``ENG_LAG`` write.
     - ``test_align_held_rtl.py``, ``test_engine_lag.py``,
       ``test_loop_held_lag.py``, ``test_drive.py``.
   * - K1
     - A stage 1 peak just before stage 0's across a clock boundary is
       decided without stage 0's charge.
     - high
     - Fixed. The charge counts from ``PEAK_LATENCY - 4`` to ``PEAK_LATENCY +
       54`` clocks after its input clock.
     - ``charge_alignments`` (a stage 1 peak -1 clock from stage 0's).
   * - K2
     - Parts of one LSB still hold generators.
     - medium
     - Fixed. A part carries a pulse only if a component of ``gamma_c`` is 2
       or more.
     - ``faint_peaks``.
   * - K3
     - The bound of 256 clocks raises the PAPR within the budgets by 0.52 dB
       at a leak shift of 14.
     - high
     - Accepted, because the EVM after a 20 dB drop needs it. Known issue.
     - ``dv/nr/cfr_study.py``, part ``hold``.
   * - K4
     - The drops covered at leak shifts 11 to 13 rest on a worst case without
       overlapping pulses.
     - medium
     - Fixed in the text. The requirement is shown by test at leak shifts 10
       and 14 only.
     - ``slot_after_drop_leak10``, ``slot_after_drop_leak14``.
   * - K5
     - A cost was compared with no named reference.
     - low
     - Fixed.
     - None.
   * - K6
     - A stage 1 peak 17 to 76 clocks before stage 0's peak is decided
       before stage 0's charge counts, so both stages spend their saved
       allowance, and the partial cross term of a stage 1 peak 17 to 32
       clocks earlier was in no run.
     - high
     - Fixed for every overlap. The carried charge enters stage 1's
       in-flight energy at ``u + PEAK_LATENCY - 20``, so every stage 1 peak
       whose pulse overlaps stage 0's pulse is decided with the charge. A
       peak further back does not overlap and adds in power, which the
       clock-by-clock run covers.
     - ``charge_alignments`` (-76 and -33 clocks admitted whole, -32 to +15
       refused).
   * - K7
     - The drop guarantee at leak shifts 10 and 12 held only up to budgets
       of 4.1% and 3.0%.
     - high
     - Fixed for quiet carriers, whose saved room is at most 256 clocks
       of budget (B2, B7): 20 dB drops hold up to 15% at a leak shift of 10
       and for every budget from 12. Active carriers keep up to an eighth of the
       allowance, and *CFR cancellation*, section Limits after a power
       drop, gives their limits per budget and the measured limit of 10 dB
       at a leak shift of 14 and 2.5% under dense peaks.
     - ``slot_after_drop_wide_budget_leak10`` (passes) and
       ``slot_after_drop_active_leak14`` (strict expected failure, 3.07%
       after 13 dB) in ``test_cfr_slot.py``.
   * - K8
     - The gate counts a part in ``F_c`` in full while its samples already
       enter ``B_c`` (and a carried charge likewise).
     - medium
     - Stated as a limit. The double count lasts at most 34 clocks and is
       on the safe side. Releasing the prediction sample by sample would
       need a second energy per sample.
     - Every bit-true CFR unit test runs with it, none isolates it.
   * - K9
     - A peak whose owner parts are all one LSB takes the owner's generator
       for the other group's pulse.
     - medium
     - Fixed. Such a peak is handed to the other group.
     - ``faint_owner_peaks``.
   * - K10
     - "At most one LSB" fails for table entries of 1.5 or more.
     - low
     - Fixed.
     - None.
   * - K11
     - The spacing of one generator's grants was given as 31 and as 32
       clocks.
     - low
     - Fixed. 32 clocks, as the allocator's assertion checks.
     - ``dense_peaks``.
   * - K12
     - The EVM measure, stimulus and leak shifts of the slot tests were not
       given.
     - low
     - Fixed in *CFR cancellation*.
     - ``slot_after_drop_leak10``, ``slot_after_drop_leak14``.
   * - Y1
     - The alignment quality check selected bits past the product, which
       Yosys reads as X and folds.
     - high
     - Fixed. The product is zero-extended before the split.
     - ``make synth SYNTH_TOP=sdf_align_gain SYNTH_KEEP=``,
       ``test_align_smoke.py``.
   * - D1
     - At low drive on a saturating PA every slot from identity ends
       diverging.
     - medium
     - Fixed. The step limit is relative to ``Ex``, with a reset value of
       1/16.
     - ``test_loop_step_limit_model.py``, ``step_limit``, ``test_louder.py``.
   * - D2
     - Power-of-two scaling lets one correction read up to 4 times larger at
       one drive than another.
     - high
     - Accepted, within the margin of the reset value. Known issue.
     - ``test_drive_sweep``, ``test_first_steps``.
   * - D3
     - A delay left 1/4 sample off by alignment gives a step that is refused
       on every slot.
     - high
     - Fixed by the delay probe (rows O1 to O6), which tries the next lag
       after such a refusal.
     - ``test_loop_probe_model.py``, ``test_drive_lower_lag_branch``.
   * - D4
     - Narrow carriers with collinear lags can give sound steps above the
       limit.
     - high
     - Not measured. Known issue.
     - None.
   * - D5
     - A basis whose term 0 is not the linear term made every step huge.
     - medium
     - Fixed by the step relative to ``Ex``.
     - ``step_limit``.
   * - D6
     - The step grows as ``mu^2``.
     - medium
     - Documented. You must scale the limit by ``(mu / 0.5)^2``.
     - None.
   * - D7
     - A flushed product or a NaN could pass or disable the check.
     - low
     - Fixed. The step must satisfy ``step <= ENG_STEP_LIMIT``, so a NaN
       refuses.
     - ``step_limit``.
   * - D8
     - The rounding bound had no tolerance for an exact model.
     - low
     - Fixed. The bit-true ``step`` is the only reference.
     - ``test_solver_smoke.py``.
   * - X1
     - The cross term of a carrier's spill and the neighbour's own pulse on
       one peak is uncharged and always adds, so the neighbour reaches 1.16
       times its budget.
     - high
     - Fixed. Each spill table entry holds a cross-term bound ``xi`` beside
       the spill ``eta``, and the gate charges the bound split between the
       two parts.
     - ``spill_neighbour`` (``test_cfr_spill.py``), with parts of both
       groups on one peak.
   * - X2
     - A part refused for a quiet neighbour's room is refused whole and for
       ever, so one operator's budget or gain setting starves the other
       operator's cancellation.
     - high
     - Fixed. The neighbour test is tried at every fraction, and the part
       goes in at the largest fraction that fits every neighbour. A quiet
       neighbour still cuts the part, often to an eighth, which is stated.
     - ``spill_neighbour``.
   * - X3
     - An operator's retune or pulse change leaves the host's spill table
       stale, and the other operator's carrier is charged too little (1.51%
       against 1.3% in the reviewer's case).
     - high
     - Fixed. An operator write to the frequency, pulse energy or pulse
       table of a carrier while a detector is on sets its bit of
       ``BR_CFR_STALE``, and the gates charge that carrier's row and column
       at full scale until the host rewrites them and clears the bit.
       *Interface specification*, ``BR_CFR_STALE``, and *CFR cancellation*,
       section Spill between carriers.
     - ``spill_stale`` (``test_cfr_spill.py``) and
       ``spill_table_and_stale`` (``test_regfile.py``).
   * - X4
     - The leak-shift guidance does not hold for budgets above 3.5 to 4.2%.
     - medium
     - Fixed. *CFR cancellation* gives the largest drop of an active
       carrier per leak shift and budget, and the guidance per budget.
     - None (figures from ``make cfr-study CFR_STUDY_PART=credit`` with
       the hold shift of the new rule).
   * - X5
     - The quiet room of 32 clocks does not hold above a leak shift of 16
       with a quiet time of 2\ :sup:`lambda + 1` clocks.
     - low
     - Fixed. Quiet is defined as 2\ :sup:`lambda + 2` clocks, which holds
       up to a leak shift of 27.
     - None.
   * - X6
     - The 42-bit charge and spill fields and a 48-bit ``F_c`` can
       saturate with coefficients near the clamp and large spill energies.
     - low
     - ``F_c`` is 50 bits wide and never saturates. The saturation of the
       charge, the spill field and ``X_d`` at 2\ :sup:`42` - 1 is stated.
     - None.
   * - J1
     - Review of the second fractional pass around ``D* - 1`` or
       ``D* + 1``, run when ``p*`` is 0 or 7 (first version of the fix of
       D3). The pass ranks phase 7 of one lag against phase 0 of the next,
       the two filters whose gains differ most (0.60% over the band). On one
       100 MHz carrier at 0 MHz a delay of 16.52 was moved from 16.500 to
       16.375, and at 170 MHz 16.36 from 16.375 to 16.500, in 40 of 40
       captures, and 14 of 256 delays of each plan left 1/8 sample.
     - high
     - Taken out. The ninth phase was built bit-true and then removed with every later change to it, see J8.
     - ``scripts/gen_align_taps.py --sweep`` and ``--sweep --held`` (all 13
       plans), ``test_align_tolerance.py`` (model),
       ``test_align_tolerance_rtl.py`` and ``test_align_held_rtl.py`` (unit,
       bit-true).
   * - J2
     - A held delay of ``8 D + 3`` eighths, within 1/4 sample of a loop
       delay from ``D + 0.5`` to ``D + 0.625``, fixes ``D*`` at ``D`` in every
       slot. The phases reached only ``D + 3/8``, so the delay was found up
       to 1/4 sample off and every step was refused by the reset
       ``ENG_STEP_LIMIT``. A second search pass did not fix it (16.375 kept
       for a loop delay of 16.6 in 40 of 40 captures).
     - high
     - Taken out. The ninth phase was built bit-true and then removed with every later change to it, see J8.
     - ``test_held_below_half`` (``test_align_tolerance.py``, three plans at
       ``D + 0.53``, ``0.58`` and ``0.62``) and ``held_lag_below_half``
       (``test_align_held_rtl.py``, unit, ``D + 0.6``, result and stream
       bit-true). On the RTL before the change the unit case found 0.17 and
       0.24 sample off at ``D + 0.55`` and ``D + 0.62``.
   * - J3
     - The slot minimum for 40 terms (280,000 clocks) no longer covered the
       step bounds with the alignment bound of the second pass (280,296).
     - medium
     - Taken out. The ninth phase was built bit-true and then removed with every later change to it, see J8.
     - ``test_align_smoke.py`` (clock bound of every case).
   * - J4
     - D3 at the top level. A branch whose PA has a negative first memory
       tap and whose loop delay lies 0.575 sample past a whole sample is
       found on the lower lag in every slot. On the RTL before the change it
       ended diverging in 16 of 16 slots, never learned a held delay and
       kept its identity ACLR.
     - high
     - Fixed by the delay probe (rows O1 to O6). The ninth phase was taken
       out, see J8.
     - ``test_drive_lower_lag_branch`` (``test_drive.py``), 10 of 11 slots
       accepted and 33.9 dB lower ACLR.
   * - J5
     - A held delay of ``8 D + 4`` eighths gives ``Dh = D + 1``, whose phases
       start at ``D + 1/2``. A loop delay of ``D + 0.25`` to ``D + 0.375``,
       within the 1/4 sample that Held delay allows, was found 1/8 to 1/4
       sample off in every slot, and the reset ``ENG_STEP_LIMIT`` refused
       every step, so the branch never adapted. On the RTL before the fix a
       loop delay of 30.30 with ``Hd = 244`` was found at 30.500 (0.20 off,
       gain 2.45% low).
     - high
     - Taken out. The ninth phase was built bit-true and then removed with every later change to it, see J8.
     - ``held_lag_below_half`` (``test_align_held_rtl.py``, unit, result and
       stream bit-true) at ``Hd = 8 D + 4`` with ``D + 0.30`` and
       ``Hd = 8 D + 3`` with ``D + 0.6`` and ``D + 0.625``.
       ``test_held_below_half`` (``test_align_tolerance.py``, model, three
       plans each at ``8 D + 4`` with ``D + 0.25`` to ``D + 0.375`` and at
       ``8 D + 3`` with ``D + 0.53`` to ``D + 0.623``).
       ``scripts/gen_align_taps.py --sweep --held --held-offset 1.5`` and
       ``-1.5``. ``test_loop_held_lag.py`` (top level).
   * - J6
     - Phase 8 of ``D*`` and phase 0 of ``D* + 1`` report the same
       ``delay_eighths``, so the lag recovered from the delay does not name
       the filter of the stream and of ``G``.
     - low
     - Taken out. The ninth phase was built bit-true and then removed with every later change to it, see J8.
     - The stream comparison of ``held_lag_below_half``. On the RTL before
       the R4 fix, ``D + 0.6`` with ``Hd = 8 D + 3`` reported the same delay
       as the model (30.500) from lag 30 phase 8 against the model's lag 31
       phase 0, and all 2,105 stream samples differed.
   * - J7
     - A single 100 MHz carrier at -50 or +60 MHz meets every stated
       condition, yet 37 and 43 of 384 sweep delays were found more than 1/8
       sample off (largest 3/16).
     - medium
     - Open, listed in *Known issues*. The narrowed conditions were taken out with the ninth phase, and the sweep shows the same misses with eight phases.
     - ``scripts/gen_align_taps.py --sweep`` with the added plans at
       -50, +20, +60 and +140 MHz (20 and 140 MHz found within 1/8).
   * - Z1
     - The coefficient bank drove its point RAMs' read addresses from the
       ``lut_req`` port, and the write replica's read port from the host and
       engine ports. Laid out alone, every such path missed hold (worst -764
       ps, 1,370 endpoints), and in the whole design the actuator's index
       register fanned out through the port to 64 macros.
     - high
     - Fixed. The bank registers every index, the bank select and bypass at
       one edge and reads the RAMs at the next, and registers shadow writes
       before the replica read. The actuator latency is 22 clocks and the
       handshake-to-DAC latency 202 clocks on every branch (*DPD actuator
       and coefficient banks*).
     - Bank proof of ``make formal``, ``dv/tests/dpd``,
       ``top_latency``, ``dpd_swap_midstream``.
   * - Z2
     - Layout jobs failed hold repair because input delays were counted
       from an ideal clock while the job's own clock reached its registers
       about one insertion delay later.
     - high
     - Fixed in the layout constraints. After clock tree synthesis the
       port delays are given with ``-reference_pin`` at the register clock
       pin that the job's own tree reaches first, so both ends of every
       port check take the clock of one corner. Hold is repaired with 20 ps
       to spare (*Implementation*, section Port timing).
     - ``make pnr``: eleven jobs laid out with the reference pin on
       the final RTL meet hold at both corners (worst +22 ps), and
       ``align_peak``, which failed hold repair at -117 ps with an ideal
       port clock, needed no hold buffer. The routed ``cfr_cpg``, timed
       again with the reference pin, has +110 ps on the output whose hold
       failed.
   * - Z3
     - The smallest top with every unit is about 2.6 million cells, too
       large for Icarus.
     - medium
     - Partly closed. ``make netlist-sim`` builds each kept module of its
       netlist alone in Verilator, within 8 GB, and passes ``dpd_path``. It
       is two-state, and only the leaf modules' netlists were run from X in
       Icarus.
     - ``make netlist-sim`` (passing on 4826608), ``syn/netlist/lockstep.py``
       on ``obs_sched`` and ``power_protect`` (passing).
   * - Z4
     - Three modules exceeded about 600 lines of logic, 24 RTL files
       differed from Verible's format, and the README and documents had
       grown past what an integrator reads.
     - low
     - Fixed. ``sdf_align``, ``sdf_solver_seq``, ``sdf_job_seq`` and
       ``sdf_cfr_stage`` are split, every RTL file is formatted, and
       ``make lint`` fails on a file that differs.
     - ``make lint``, bit-true unit tests of the split modules.
   * - J8
     - With the ninth phase the loop models' sound captures, whose true
       delay lies near the middle of two eighths, were aligned at 16.5
       instead of 16.375. The step of a compressed observation then fell
       to 0.061, under the reset ``ENG_STEP_LIMIT``, and an eighth-sample
       fault counted from the found delay became 3/16.
     - high
     - The ninth phase and the held pick of J5 are taken out. The
       quarter-sample starvation (D3) is ended by the delay probe (O1 to
       O6).
     - ``test_loop_step_limit_model.py``, ``test_loop_saturation_model.py``
       (failed with the change, pass without).
   * - B1
     - A first version of the budget gate mend tried a whole peak again at
       an eighth only when no part passed. A far carrier with weak spill
       entries passing at ``r = 2`` shut that retry, and two adjacent quiet
       carriers of the other operator stayed refused for good.
     - high
     - Fixed before the RTL. Every test counts the other parts at the
       tried shift, and every admitted part goes in at the peak's shift
       ``R``.
     - ``test_cfr_adjacent.py``, CFR unit tests against the model.
   * - B2
     - At ``lambda = 14`` a quiet carrier kept ``Z >> 9``, less than the
       eighth of a large peak's own part, so a stream of such peaks was
       refused whole for good.
     - medium
     - Fixed. The quiet room's shift is at most 6 up to ``lambda = 14``.
     - ``test_cfr_adjacent.py``.
   * - B3
     - The pending spill of a peak stayed in flight at full size for four
       clocks and refused the next peak whole.
     - low
     - Fixed. The pending spill is ``Y_d(R)``.
     - CFR unit tests against the model.
   * - B4
     - The strobe of a part that carries no pulse was left open by the
       first version.
     - low
     - Fixed in the text. Only parts that carry a pulse are admitted or
       refused.
     - CFR unit tests against the model.
   * - B5
     - A carrier 20 dB below its neighbours fails its neighbour test at
       every shift on large peaks, and the shared test refused the parts of
       the other operator's carriers, which put almost nothing into it.
     - high
     - Fixed as the review suggested. Weak pairs meet a carrier through a
       test of the weak parts alone once its full test fails at every
       shift. This text was not reviewed again.
     - CFR unit tests against the model.
   * - B6
     - The common shift ties a far carrier to the carrier with the least
       room, and a little less room can give the other carriers more
       cancellation.
     - medium
     - Known issue. It costs cancellation, never budget.
     - None.
   * - B7
     - A quiet room of 2\ :sup:`lambda - 6` clocks lets a quiet carrier
       pass 1.03 times its budget after a 20 dB drop at ``lambda = 16``.
     - medium
     - Fixed. The quiet room is at most 256 clocks of budget
       (``h >= lambda - 8``).
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - B8
     - The text claimed that a quiet carrier always takes peaks back in,
       which fails for peaks above its allowance.
     - low
     - Fixed in the text, which gives the condition.
     - None.
   * - Z5
     - Four adjacent 20 MHz carriers at the shipped settings. Once every
       carrier had gone quiet, each part's tests counted the other parts
       at full size, which exceeded every quiet room, and the gate refused
       every part for good.
     - high
     - Fixed by the change of rows B1 to B8.
     - ``test_cfr_adjacent.py`` (failed before the change).
   * - Z6
     - Yosys ``read_slang`` reads a bit- or part-select of a variable of a
       signed typedef as signed. The rounding bits of ``sdf_cfr_excess``
       then subtracted one in the netlist, and ``sdf_align_side`` indexed
       its lane mask out of range.
     - high
     - Fixed. Each such select that is widened goes through
       ``unsigned'()``. Every module of the list was compared as a generic
       netlist against its RTL.
     - ``make netlist-random`` (87 modules matched, outside CI).
   * - Z7
     - A group trip clear in the clock of the trip pulse released the
       group, because the clear lost only to the decision of the clock
       before.
     - medium
     - Fixed. The trip pulse also wins over a clear.
     - ``test_combiner_group_trip_over_clear`` (failed before the fix).
   * - Z8
     - A write with ``pstrb`` at zero to ``ENG_LAG`` cleared every held
       delay, and one to ``ENG_BR_LAG`` stopped the running slot from
       learning its held delay.
     - medium
     - Fixed. Both writes act only with a byte strobe set.
     - ``test_engine_lag_zero_strobes`` (failed before the fix).
   * - Z9
     - The coefficient bank's mirror recorded writes of the first clock
       edge while reset had not yet acted, and its assertion then stopped
       simulations whose bank returned what its RAMs held.
     - medium
     - Fixed. The mirror's written flags are reset by ``rst_n`` and count
       only writes made with ``rst_n`` high.
     - ``test_dpd_random_start`` (both cases failed before the fix).
   * - Z10
     - The synchronizer's release reaches about 70,900 reset flip-flops
       through a net that no layout job holds, and ``make synth`` leaves
       recovery and removal out.
     - medium
     - Known issue. Each layout job times its reset port for recovery and
       removal with 20% of the period. The net in ``sdf_top`` is not timed.
     - ``make pnr`` (per job only).
   * - O1
     - A first version of the delay probe let a write with no byte strobe,
       or with only reserved bytes strobed, end the probe while ``VALID``
       stayed set, so a refused probe delay became a held delay.
     - medium
     - Fixed. A write without a strobe is no write, and ``VALID`` and
       ``PROBE`` follow the byte that holds them.
     - ``test_engine_lag.py``.
   * - O2
     - The priority of a write and a record in the same clock did not say
       which fields the record still changed.
     - medium
     - Fixed. A write that takes effect in the record clock suppresses
       every record update of that clock.
     - ``test_engine_lag.py``.
   * - O3
     - The first version held a probe slot to half of ``ENG_STEP_LIMIT``.
       The starving cases passed by 4% and compressed ones were refused by
       6%, on a step that changes by up to a factor of 4 with the drive.
     - high
     - Fixed. A probe slot must also keep its step within a quarter of the
       refused slot's step, taken at the same drive. The starving cases
       give 0.05 to 0.23 of the refused step at six drives, and compressed
       probes 0.28 or more.
     - ``test_loop_probe_model.py``, ``test_solver.py`` (``probe_step``).
   * - O4
     - A probe after a compressed capture on a sound delay can leave a held
       delay 1/8 sample late, which the window never leaves.
     - medium
     - Known issue. ``PROBED`` shows a delay that a probe set, so that
       software can clear ``VALID``.
     - ``test_engine_lag.py``.
   * - O5
     - A software write that cleared ``VALID`` blocked learning by the next
       slot even when it came before that slot's copy.
     - low
     - Fixed. Only writes from clock ``W`` of the recorded slot on block it.
     - ``test_engine_lag.py``.
   * - O6
     - A slot that stopped before clock ``W`` ended a probe that it had not
       taken.
     - low
     - Fixed. A probe ends only at the record of a slot that took its copy.
     - ``test_engine_lag.py``, ``test_job_seq.py``.
   * - I1
     - Four adjacent 20 MHz carriers at the shipped thresholds and leak
       shifts 10 to 13. The fast meter's dips pulled the allowance below
       buckets held at an earlier, higher allowance, and some carrier had no
       room in most clocks, so the gate admitted almost nothing.
     - high
     - Fixed. The meter takes the fast meter with a margin of a quarter,
       so the allowance follows the slow meter, which falls no faster than
       a bucket leaks, unless the power drops by more than about 2 dB.
     - ``adjacent_traffic_leak11`` and ``adjacent_traffic_leak13`` in
       ``test_cfr_adjacent.py`` (fail before the change).
   * - I2
     - Two entries of the table of largest drops were above a smaller
       drop that failed (leak shift 15 at 10%, 16 at 5%).
     - medium
     - Fixed. An entry is the largest drop up to which every drop of the
       grid passes.
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - I3
     - The margin was said to act on drops of more than 1 dB. The slow
       meter falls as well, so the allowance leaves it only after about
       2 dB, and the worst drop then lay below the grid's 3 dB.
     - medium
     - Fixed in the text. The grid has drops of 1.5, 2 and 2.5 dB.
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - I4
     - The closed-form bound with ``ln(0.8 * D)`` fell below the
       clock-by-clock run, because the carrier spends at its new rate
       until the allowance leaves the slow meter.
     - medium
     - Fixed. The section gives the plain bound without a refusal term and
       takes its figures from the run.
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - I5
     - On narrower carriers and shorter leaks the fast meter still dips
       below 0.8 of the slow meter often (5 MHz carriers at leak shift 10
       without room in about half the clocks, in a float run of the
       reviewer's own).
     - medium
     - Fixed by row I9. The fast meter only caps the bucket's leak, so its
       dips take no room away.
     - ``adjacent_traffic_leak8`` and ``adjacent_traffic_leak10``
       (``test_cfr_adjacent.py``), 20 MHz carriers only.
   * - I6
     - A carrier whose allowance lies below 2\ :sup:`lambda` (a mean
       ``e_c`` below 2\ :sup:`30` / ``k_c``) has a floored leak of zero, and
       a bucket held above a falling allowance stays refused.
     - medium
     - Fixed by row I9. Every meter leaks exactly on average.
     - ``adjacent_weak_carrier`` and ``adjacent_weak_carrier_budget1``
       (``test_cfr_adjacent.py``).
   * - I7
     - The measured drop figures in the text came from the earlier meter.
     - medium
     - Fixed. The slot tests were run again on the changed RTL.
     - ``test_cfr_slot.py``.
   * - I8
     - No test covered the new meter rule near its threshold.
     - low
     - Fixed. The gate asserts the rule in every clock of every test, and
       the model is checked against it clock by clock at leak shifts 0 to
       31.
     - ``test_meter_rule_every_leak`` (``test_cfr_model.py``), the gate's
       assertions.
   * - I9
     - The gate still refused every part for good on four adjacent 20 MHz
       carriers at leak shifts 8 to 10, where a quiet carrier's room
       ``Z_c >> h`` is smaller than the fast meter's dips below 0.8 of the
       slow meter, and beside a carrier whose allowance lies below
       2\ :sup:`lambda`, whose bucket did not leak.
     - high
     - Fixed. The allowance comes from the slow meter, the fast meter caps
       only the bucket's leak, and every meter leaks exactly on average
       through a remainder and a carry.
     - ``adjacent_traffic_leak8``, ``adjacent_traffic_leak10``,
       ``adjacent_weak_carrier`` and ``adjacent_weak_carrier_budget1``
       (fail before the change), ``test_gate_registers_every_leak`` and
       ``test_bucket_registers_with_peaks`` (``test_cfr_model.py``).
   * - I10
     - A quiet carrier whose ``Z_c >> h`` rounds to zero, or any carrier
       with an allowance below 8, was held at its allowance, so every part
       that put one unit into it stayed refused while its allowance was
       not zero (leak shift 14, rms 1.5, 134 of 134 parts refused in a run
       made in the review).
     - high
     - Fixed. The hold level leaves at least one unit of room wherever the
       allowance is not zero.
     - ``test_gate_registers_every_leak`` checks the hold level. No test
       drives a carrier at that power through the RTL.
   * - I11
     - The text said that the gate admits little until ``P_c`` settles
       after a drop, but with the cap acting only below the allowance a
       carrier that spent all its room tracked the falling allowance and
       spent its saved room on top of its new budget.
     - medium
     - Fixed together with row I19. The cap acts up to an eighth above the
       allowance, and the text describes the refusal and its length.
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - I12
     - Soft reset did not say that it holds the remainders, carries and
       cap flag at zero.
     - medium
     - Fixed in the text.
     - ``test_gate_registers_every_leak`` (clear in clock 400).
   * - I13
     - The leak can exceed ``U_c / 2**lambda`` in the clock after the
       bucket crosses the allowance, because the cap flag is a clock late,
       and where ``U_c`` rises in one clock. "A leak above the bucket gives
       the hold level" was not exact.
     - low
     - Fixed in the text. The rate is given as about ``U_c / 2**lambda``,
       and the signed sum is stated as it is formed.
     - None beyond the register checks of row I9.
   * - I14
     - The names ``L`` and ``V_c`` clashed with the stage latency and the
       spill terms ``V_cd``.
     - low
     - Fixed. The text uses ``leak(V, s)`` and ``base_c``.
     - None.
   * - I15
     - "Only admitted cancellation and spill lower the room" and "``M_c``
       leaves ``P_c`` only after a drop" were false at steady power, and
       the cap's cost to a busy carrier's rate was not stated.
     - low
     - Fixed in the text.
     - None.
   * - I16
     - The room figures for leak shifts 8 and 10 were not traceable, and
       leak shifts 9, 12, 15 and 16 were not covered.
     - low
     - Fixed in part. The text names the tests and the leak shifts that
       were not run.
     - ``test_cfr_adjacent.py``.
   * - I17
     - Section Limits after a power drop named the quiet carrier as the
       worst case, while its tables show the active carrier worse.
     - low
     - Fixed in the text.
     - None.
   * - I18
     - Style of the added text (chains of "so", possessives, an argued
       rather than specified paragraph).
     - low
     - Fixed in the text, which was not reviewed again.
     - None.
   * - I19
     - With the cap acting only while the bucket was at or below the
       allowance, the drop study lowered 13 of the 24 largest-drop entries
       (leak shift 14 at 2.5% from 13 to 10 dB), because the bucket of a
       carrier that spends all its room stays just above the falling
       allowance and leaks at its own rate.
     - high
     - Fixed. The cap acts up to an eighth above the allowance, so the
       bucket pays back the saved room while ``P_c`` settles. Every entry
       is at or above its earlier value.
     - ``make cfr-study CFR_STUDY_PART=credit``.
   * - I20
     - A carry left from a longer leak shift after ``leak_shift`` falls to
       zero would take ``P_c``, ``Q_c`` or ``K_c`` below zero.
     - low
     - Fixed. These meters drop the carry at a shift of zero, and the gate
       asserts that no meter leaks more than it holds.
     - The gate's assertions. No test changes the leak shift while the
       stage runs.
