Known issues
============

These are the open issues of Silkeborg-DFE on the final RTL, each with its
reason. A test that fails for one of them is a strict expected failure.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Issue
     - Reason
   * - PAPR target missed (8.35 dB against 7.5 dB)
     - Each carrier's in-band cancellation error is the cost. The float study needs 3.2 to 4.5% EVM for 7.5 dB on plan ``mixed``, and ideal clip-and-filter reaches 7.69 dB within the budgets. ``test_nr_one_branch_cfr_papr`` and ``test_nr_four_branch_papr`` (9.27 dB over one symbol) are expected failures.
   * - Lower thresholds raise the PAPR
     - From 8.2 to 6.6 dB the bit-true sweep rises 1.02 dB, against at most 0.1 dB, with every EVM within its budget. Raised-level admission (review P2) is not specified or built (``make cfr-study CFR_STUDY_PART=sweep``).
   * - CFR budget gate area
     - The spend meter, spill table, room tests and the leak cap's second product more than double each gate (96,787 cells alone, ``make synth SYNTH_TOP=sdf_cfr_budget`` on 383f11b). In ``make synth`` of the whole design on e70c4b7 the eight CFR stages, which hold the 32 gates, take 4.79 million of the 12.09 million cells.
   * - Gate room on narrow carriers and short leaks
     - The fast meter's dips only slow the return of a carrier's room, but the slow meter's own swings still lower the allowance of a quiet carrier below its held bucket for short spells. They grow with a shorter leak and a narrower carrier. No project test measures carriers narrower than 20 MHz.
   * - Carriers below the gate's resolution
     - The allowance is an integer, so a carrier whose ``P_c * k_c`` lies below 2\ :sup:`30` (an rms of about 2 at leak shift 8 and a 2.5% budget, below 1 from leak shift 12) has an allowance of zero. It receives no cancellation, and every part that puts energy into it is refused while its power holds. Its budget is less than 2\ :sup:`-lambda` units of energy per clock.
   * - Simulation time of the budget gate's tests not fully paid for
     - The tests of the gate at leak shifts 8 and 10 and beside a faint carrier add about 100 s of simulation processor time to ``make test``, and the shortened scheduler, idle-engine and leak-shift-11 tests give back about 55 s. The two-core CI run was not shortened elsewhere by the rest.
   * - Common peak shift
     - Every part of a peak goes in at the shift of the part with the least room, so a far carrier is cut back with its neighbours (review B6).
   * - Reset release timed only inside the layout jobs
     - Each job times its ``rst_n`` port for recovery and removal with 20% of the period, but no job holds ``sdf_top``, where the synchronizer drives about 70,900 reset flip-flops, and ``make synth`` leaves recovery and removal out (review Z10). The integrator must build and time that distribution.
   * - Random start of other benches
     - The DPD bench and the scheduler test start from a random state with the clock low and reset before the first edge, and the DPD bench passed 150 of 150 seeds. The other unit benches were not run over many seeds. A bench whose build keeps each module's copy of the clock can see an edge at time 0 before reset.
   * - Active carrier after a drop
     - A busy carrier dropping 13 dB at leak shift 14 and 2.5% reaches 3.07% over the slot (``slot_after_drop_active_leak14``, expected failure). The measured limit there is 10 dB.
   * - Double count in the gate
     - A part is counted in flight and in the bucket for up to 34 clocks, on the safe side (review K8). No test isolates it.
   * - Stale spill mark timing
     - The bit-true retune test checks ``BR_CFR_STALE``, but no peak falls in the 8 clocks after the write, so the clock at which the mark takes effect is not checked at the top level.
   * - Written held delay below a loop delay just above one half
     - A held delay that software writes as ``8 D + 3`` eighths for a loop delay of ``D + 0.5`` to ``D + 0.625`` keeps the search on lag ``D``, and no probe starts on a branch with a valid held delay, so its steps stay refused until software writes another delay (review J2).
   * - Delay set by a probe
     - A probe after a compressed capture on a sound delay can leave a held delay 1/8 sample late, which the held window never leaves. ``PROBED`` in ``ENG_BR_LAG`` shows such a delay, and software must clear ``VALID`` (review O4). The probe's quarter of the refused step is met with thin margins (0.232 on the quietest PA, 0.277 for compressed captures), measured in the model loop only (``test_loop_probe_model.py``).
   * - Extra carrier at full drive
     - Branch 0 with an extra 20 MHz carrier at +30 MHz was accepted in 4 of 6 slots (two ``OUTCOME_ERROR_GREW``) and reached 12.3 dB below its identity ACLR, against 20 dB (``test_drive_extra_carrier``, expected failure). At unity carrier gain the extra carrier lifts the composite to LUT nodes 59 to 61, where the table in service asks for up to 36,400 of actuator output, past the 16-bit range, so the actuator clamps those peaks (``BR_CNT_DPD_SAT`` counts them). No table removes that splatter, and a clamped peak in a capture raises the normalized error above twice the reference, which ends the slot with ``OUTCOME_ERROR_GREW``. The engine model, run on the captures of the RTL, gives the same outcomes and 12.3 dB. The figure depends on where the new carrier's NCO phase puts the clamped peaks (27.7 dB with the ``CAR_FREQ`` write about 30 APB accesses later). With carrier 0 lowered to ``CAR_GAIN`` 0x3A00 the model has no clamp at any of 32 phases, and the RTL reached 30.6 dB in 4 of 4 slots in one run that is not part of ``make test``. Software must leave the table this room.
   * - Off-centre single carrier
     - One 100 MHz carrier centred 20 to 140 MHz from the band centre is aligned up to 3/16 sample off, which the reset ``ENG_STEP_LIMIT`` can refuse (review J7).
   * - LUT node limit
     - A table past its trial is not put on trial again for a louder signal. The 12-node margin rests on model runs, and a held node of 0 disables the clamp check.
   * - Step limit
     - Power-of-two scaling lets one correction read up to 4 times larger at one drive than another (review D2), and narrow carriers with collinear lags were not measured (D4).
   * - Louder signal on a deeply compressing PA
     - ``test_louder.py`` improved the ACLR only from -31.5 to -32.6 dBc, because the PA saturating at 0.72 of full scale cannot follow the peaks.
   * - ``OUTCOME_GAIN_CHANGED`` unreachable at the top level
     - A trip, which moves the protection gain, ends the slot first.
   * - Accuracy bound at high condition numbers
     - Without regularization the bound says little at condition numbers of 10^6 and more.
   * - Accumulator time at 1 to 5 terms
     - One pass exceeds the allowance by ``d + P - 3`` clocks, below the required 8 to 40 terms (``test_basis_accum_timing_one_pass``, expected failure).
   * - Alignment on narrow or fringe-spaced carriers
     - Below 28 MHz RMS bandwidth the eighth-sample search can miss, and fringe-spaced pairs are refused as ambiguous until a held delay exists. ``test_fractional_delay[offset-12-0.875]`` is an expected failure.
   * - Sequencer and scheduler limits
     - A late adaptation slot is tested only in the sequencer unit test. Decides must be two clocks apart, checked in simulation only.
   * - Capture unit details
     - A refused start and a read of a buffer not consuming are assertion failures and are not tested.
   * - Netlist simulation
     - ``make netlist-sim`` passes ``dpd_path`` on the reduced top's netlist (3.3 million cells, 1.78 million unique), with each kept module built alone within 8 GB, but as a two-state run from a random start. From X in Icarus only the layout jobs and the leaf modules' netlists alone were run (*Verification plan*, section Netlist simulation), and the leaf netlists keep only listed data fields unknown. The parents and the top were not run from X. ``make netlist-sim`` was last run on 4826608, before the budget gates were mapped inside their stage.
   * - ``make pnr`` does not pass
     - The flow runs every job within the machine's memory, but not every job has been laid out clean. ``cfr_budget_meter`` and ``cfr_budget_predict``, which hold the last RTL change, are clean on c027d9b, and the other clean jobs are listed with their trees in *Implementation*, section Place and route. ``coef_bank`` routes with no DRC violation but misses hold at the fast corner by 15.4 ps, from a read index register to a register file's read address, after hold repair with 20 ps to spare at clock tree synthesis (one run, its best figure). ``basis_accum`` (86,851 cells in its reduced form) reserves 24 GB and fails at once on a 24 GB machine, and needs a smaller form, which was not made. ``capture`` and ``solver_datapath`` reached detailed routing, where their routers passed 12 GB and 8.6 GB beside other jobs and were stopped, ``align_gain`` and ``align_interp`` were globally routed only, and the parents ``solver``, ``align``, ``dpd_actuator`` and ``cfr_peak_detect`` were not routed, so none of these has a clean run. The parents now read their blocks as port modules, which the frontend's handling of localparams required. No job holds ``sdf_cfr_stage`` itself, which is only synthesized (``make synth``).
   * - Operator separation and APB time-out
     - APB4 carries no manager identity, so the interconnect must keep each operator in its window. No time-out is built, because every window answers.
   * - Phase sync needs every branch
     - After a soft reset of one branch only a sync of every branch restores the phase relation (review T4).
   * - Mid-stream pulse length change
     - A ``pulse_len`` write mixes old and new merge windows for up to 38 clocks.
   * - Reciprocal square root not checked exhaustively
     - No test checks the bounds of *CFR peak detection* over every input.
   * - Repeated code
     - ``sdf_align_envelope`` repeats the amplitude pipeline of ``sdf_basis_gen``, and ``syn/sdf_top_reduced.sv`` repeats ``syn/sdf_top_one_branch.sv`` with another configuration.
   * - CI time on two cores not measured on the final tree
     - ``taskset -c 0,1 bash .ci/run`` took 2,633 s on 544026c from a clean clone with an empty HOME and the other cores idle, within the 75 minutes. It was not repeated on 8abe3fe, whose run on eight cores took 1,291 s beside a layout job on two of them.
   * - Mutant m029 waived
     - Its eqy proof no longer finishes within 900 s since the budget gate grew, and no test kills it.
