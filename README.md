# Silkeborg-DFE

Silkeborg-DFE is a four-branch transmit digital front end for a 5G radio unit
shared by two operators. Each branch combines up to four carriers, reduces the
crest factor in two peak-cancellation stages that respect each carrier's EVM
budget, and predistorts the result with a LUT-based generalized memory
polynomial at 737.28 Msps. One adaptation engine updates the predistorters.
The design is synthesizable SystemVerilog for one clock of 368.64 MHz with two
samples per clock, targeting ASAP7.

```
                 +------------------------------- sdf_branch (x4) -------------------------------+
carrier AXIS x4 -> combiner -> CFR stage 1 -> CFR stage 2 -> DPD actuator -> power monitor -> DAC
                 |  gain, 2x, 3x,   peak detect, allocate,    12 LUT terms,   mean and peak,  |
                 |  NCO, sums,      8 pulse generators,       lags 0 to 3,    trip ramp       |
                 |  group limit     EVM budget gate           bank swap (RAM)                 |
                 +-------------------------------------------------------------------------------+
APB4 (pprot checked) -> sdf_ctrl (host window, two operator windows, counters, interrupts,
                                  job sequencer, engine registers)

sdf_engine (one instance, one branch per slot):
  observation scheduler -> capture (DPD input and obs_data, 2 buffers) -> alignment
  -> basis and correlation accumulator -> solver (FP32 Cholesky, coefficient store)
  -> LUT builder -> shadow bank of the branch, swapped at the slot end
```

## Features

| Unit | What it does |
|---|---|
| Carrier combiner | AXI4-Stream input at 122.88 Msps, gain, 2x and 3x interpolation, 32-bit NCO with phase sync, power meters, per-group power limit |
| CFR | Two stages, 4x interpolated peak search, eight pulse generators per stage with shares per operator group, leaky-bucket EVM budget gate per carrier |
| DPD and protection | Twelve terms with lags 0 to 3, 64-entry LUTs, atomic bank swap with rollback, windowed mean and peak power trip with ramp-down |
| Control | APB4 register file with host and operator windows, `pprot` checks, sticky status, counters, interrupts, soft reset per branch |
| Adaptation engine | Weighted scheduler with a deadline bound, double-buffered capture with checks, alignment with a held delay and a delay probe, up to 40 basis terms, FP32 Cholesky solver with step limit and gain hold, LUT builder |

The register map is in `sw/sdf_regs.h` and in the Interface specification.
`doc/` holds the Interface specification, one specification per unit, the
job sequencing and adaptation rules, the Design review and the Verification
plan.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rtl/sdf.f` for the whole design and one `.f` list per unit group |
| `dv/` | cocotb tests, test inputs written by the project, reference model, testbench models, NR tools and the CFR study, formal proofs, mutants |
| `doc/` | Specifications, design review, verification plan |
| `syn/` | Lint waivers, synthesis, timing and layout scripts, constraints |
| `scripts/` | Generators of the constant tables, mutation tooling |
| `sw/` | C register header |

No test input is taken from elsewhere.

## Build and test

The test command is `bash .ci/run`. It installs the Debian packages and the
pinned Python packages it needs, runs `make lint`, `make elab` and
`make formal` beside `make test`, then `make coverage` and `make mutants`,
prints the time of each target and ends with one line `N passed, N failed`.
Every target runs from the repository root and writes to `build/`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four-branch and one-branch builds, and Verible's format check of `rtl/` |
| `make test` | Every cocotb test under `dv/tests` with assertions on, random initial state and coverage counters (`TEST_ARGS` passes options to pytest, and the test files it names run alone) |
| `make coverage` | Merges the coverage of the last `make test`, fails below 90% of lines or branches or on a cover point never hit |
| `make elab` | Yosys `read_slang`, failing on latches, loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the allocator, coefficient bank, scheduler and sequencer |
| `make mutants` | Planted test bugs of `dv/mutants/mutants.tsv` and their equivalence proofs |
| `make synth` | ASAP7 synthesis and timing before placement, each unique module once (outside CI) |
| `make netlist-sim` | Bit-true top-level test on the synthesized netlist of the reduced one-branch top (outside CI) |
| `make netlist-random` | Generic Yosys netlist of each module of `syn/netlist/random_lockstep.tsv` beside its RTL on random inputs or its unit test (outside CI) |
| `make pnr` | OpenROAD layout of every job of `syn/pnr/jobs.tsv` at both corners, with a netlist simulation from X through reset (outside CI) |
| `make cfr-study` | One part of the CFR study in the float model (outside CI) |

A test that fails for a known issue is a strict expected failure. `.ci/run`
must finish within 75 minutes on two cores (`taskset -c 0,1 bash .ci/run`).

## Measured results

| Figure | Target | Measured | Make target, commit |
|---|---|---|---|
| Latency, handshake to DAC | fixed, equal on all branches | 202 clocks on every branch | `make test` (`top_latency`), ff05b07 |
| Passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test` (`test_combiner_spectrum.py`) |
| Image rejection, worst of 70 | 76 dB | 77.7 dB | `make test` (`test_combiner_spectrum.py`) |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test` (`test_combiner_spectrum.py`) |
| PAPR at 0.01% CCDF, NR frame, one branch | 7.5 dB | 8.36 dB, missed | `make test` (`test_nr_one_branch.py`), 0dda913 |
| Carrier EVM on the same frame | 2.8% | 1.64% to 1.98% | `make test` (`test_nr_one_branch.py`), 0dda913 |
| PAPR within the budgets, plan `mixed`, 40 symbols | 7.5 dB | 8.23 dB, missed | `make cfr-study CFR_STUDY_PART=sweep`, 5f7fa95 |
| PAPR rise as both thresholds fall from 8.2 to 6.6 dB | at most 0.1 dB | 1.03 dB, missed | `make cfr-study CFR_STUDY_PART=sweep`, 5f7fa95 |
| Steady traffic on four adjacent carriers | gate keeps admitting, budget plus 0.3 points | 272 and 150 parts admitted in the second 60,000 clocks by stages 0 and 1, EVM 1.11% to 1.14% | `make test` (`test_cfr_adjacent.py`), 0dda913 |
| In-band EVM, plan `adjacent`, budgets 5% and 1% both ways round | budget plus 0.3 points | every carrier within (0.79% to 1.35% at 8647a5c) | `make test` (`test_nr_model.py`), 0dda913 |
| Top level against the model | bit-true | no mismatch | `make test` (`top_bittrue`) |
| Refused APB accesses | `PSLVERR`, nothing changed | all refused | `make test` (`test_top_isolation.py`) |
| Solver and accumulator against the model | bit-true | no mismatch, 1 to 40 terms | `make test` (`test_solver.py`, `test_basis_accum.py`) |
| Solve against lstsq, error over bound | at most 1 | at most 0.125 unit, 0.014 top level | `make test` (`test_solver.py`, `test_loop_sweep.py`) |
| ACLR after ten adaptations, every branch | 20 dB lower | 30.3, 33.9, 25.9 and 26.5 dB lower, branch 1 through a delay probe | `make test` (`test_drive.py`), d753788 |
| ACLR of branch 0 after an extra carrier | 20 dB below identity | 12.3 dB, missed | `make test` (`test_drive.py`), d753788 |
| The same in the model loop | 20 dB lower | 21.3 to 24.6 dB lower | `make test` (`test_loop_drive_model.py`) |
| One slot, 24 terms, 8,192 samples | 147,456 clocks | 115,385 clocks | `make test` (`test_loop_slot_time.py`) |
| Scheduling, every branch requesting | bound met, shares within 5% | met | `make test` (`test_sched_*.py`) |
| Allocator, bank, scheduler bound, capture, record and grant proofs | proved | all six proved | `make formal` |
| Phase of one carrier on four branches after `NCO_SYNC` | equal | identical from access clock 199 | `make test` (`test_nco_sync.py`) |
| Fault containment on one branch | others bit-identical | identical | `make test` (`test_contain_*.py`) |
| Mutants killed or proved equivalent | all, at most two waived | 37 killed, 5 equivalent, m029 waived | `make mutants`, abc56ac |
| Coverage of `rtl/` | 90% lines and branches, every cover point | 97.7%, 96.2%, 113 of 114 bins (one unreachable) | `make coverage`, abc56ac |
| Synthesis, whole design, slow corner | 368.64 MHz | +509 ps slack, 10.1 million cells, 452 macros, on an older tree | `make synth` |
| CI time, eight cores | about 30 min | 885 s, 524 passed, 0 failed, layout stopped | `bash .ci/run`, abc56ac |
| CI time, two cores | 75 min | 5,694 s, missed, not rerun | `taskset -c 0,1 bash .ci/run`, cf3f002 |
| Processor time of the simulations of `make test` | about 6,000 s | 5,046 s, builds 1,348 s of it | `make test` (`build/sim/times.log`), abc56ac |

The NR figures come from 8 symbols of plan `mixed` (*Verification plan*,
section Test signals) with thresholds of 8.2 dB, pulse length 8, leak shift
14 and a stage 0 share of 0.8. The whole-design synthesis predates the
module splits, the registered bank read, the budget gate rework and the
delay probe. The modules that changed since were synthesized alone at the
slow corner (`make synth SYNTH_TOP=<module>`), the first three on abc56ac
and the budget gate on 8ac79fa, whose text is the same:

| Module | Cells | Worst setup slack |
|---|---|---|
| `sdf_job_seq` | 9,764 | +1,283 ps |
| `sdf_ctrl` | 62,816 | +1,285 ps |
| `sdf_solver` | 123,086 | +1,114 ps |
| `sdf_cfr_budget` | 85,829 | -79 ps at the port budgets, +201 ps inside (Known issues) |

`sdf_cfr_stage`, `sdf_cfr_excess` and `sdf_align` were not synthesized
again. Their changed modules match their RTL as generic netlists
(`make netlist-random`).

## Place and route

`make pnr` lays out the design in jobs of at most about 30,000 cells listed
in `syn/pnr/jobs.tsv`, with units at reduced sizes. Every job is timed at
both corners, its port delays launched and captured by a clock whose latency
is the job's own smallest insertion delay after clock tree synthesis
(`syn/pnr/port_latency.tcl`), and its routed netlist is simulated from X
through reset. `make pnr-job JOB=<name>` runs one job. Slacks are in ps.

| Job | Cells | WC setup / hold | BC setup / hold | State | Commit |
|---|---|---|---|---|---|
| `obs_sched` | 1,994 | +1647 / +18 | +2024 / +32 | clean, 13 min | 11ad49a |
| `dpd_term` | 10,857 | +1081 / +18 | +1729 / +27 | clean, 44 min | 11ad49a |
| `power_protect` | 18,889 | +946 / +31 | +1666 / +21 | clean, 61 min | 11ad49a |
| `cfr_interp` | 27,408 | +867 / +55 | +1518 / -4 | BC hold on an output, a rerun stopped for memory | 7252645 |
| `cfr_peak_local` | 34,864 | +524 / +54 | +1341 / -14 | BC hold on an output | 7252645 |
| `cfr_cpg` | 45,046 | +858 / +75 | +1767 / -13 | BC hold on an output, 77 min | 7b3513e |
| `cfr_upconvert` | | | | stopped in detailed routing at 20 GB for the CI run | 7b3513e |
| `coef_bank` | 8,189, 64 macros | | | hold repaired at clock tree synthesis, then out of memory (17.8 GB) in detailed routing | 7252645 |
| `cfr_excess` | | | | stopped in global routing for the CI run | d4a5aae |
| `comb_group_limit` | 18,575 | +75 / +46 | +1142 / -3 | BC hold on an output, 12 min | 658ab25 |
| `cfr_alloc`, `comb_nco`, `comb_halfband`, `comb_phase`, `cfr_nms` | | | | clean with port delays from an ideal clock, not rerun | 5fa2320 to 8d041c7 |
| the other 16 jobs | | | | not run on the final RTL | |

The first five rows used the slow corner's latency at both corners. Later
jobs take the early latency from the fast corner and repair hold with 20 ps
to spare. The clean jobs leave reset with every control output known, and
`obs_sched` and `power_protect` match their RTL on their unit tests
(`syn/netlist/lockstep.py`).

## Known issues

| Issue | Reason |
|---|---|
| PAPR target missed (8.36 dB against 7.5 dB) | Each carrier's in-band cancellation error is the cost. The float study needs 3.2 to 4.5% EVM for 7.5 dB on plan `mixed`, and ideal clip-and-filter reaches 7.69 dB within the budgets. `test_nr_one_branch_cfr_papr` and `test_nr_four_branch_papr` (9.27 dB over one symbol) are expected failures. |
| Lower thresholds raise the PAPR | From 8.2 to 6.6 dB the bit-true sweep rises 1.03 dB, against at most 0.1 dB, with every EVM within its budget. Raised-level admission (review P2) is not specified or built (`make cfr-study CFR_STUDY_PART=sweep`). |
| CFR budget gate timing not closed | With port budgets `sdf_cfr_budget` misses by 79 ps from its spill sample port into the measured-energy adder, which the common peak shift left unchanged (39 ps from its carry ports before). The stage pair, last run before the room-sum fix, missed by 62 ps inside stage 0 and 468 ps from `clear`. |
| CFR budget gate area | The spend meter, spill table and room tests nearly double each gate (85,829 cells alone, `make synth SYNTH_TOP=sdf_cfr_budget`), about 300,000 more cells per branch. `make synth` of the whole design was not rerun. |
| Common peak shift | Every part of a peak goes in at the shift of the part with the least room, so a far carrier is cut back with its neighbours (review B6). |
| Reset release timed only inside the layout jobs | Each job times its `rst_n` port for recovery and removal with 20% of the period, but no job holds `sdf_top`, where the synchronizer drives about 70,900 reset flip-flops, and `make synth` leaves recovery and removal out (review Z10). The integrator must build and time that distribution. |
| Random start of the DPD bench | With the DPD bench's own start, 45 of 150 seeds stop at time 0 on a bank, swap or protection assertion, because a clock starting high gives Verilator an edge before any reset. `make test` runs seed 1, which starts cleanly. The top-level benches drive the clock low first. |
| Active carrier after a drop | A busy carrier dropping 13 dB at leak shift 14 and 2.5% reaches 2.99% over the slot (`slot_after_drop_active_leak14`, expected failure). The measured limit there is 10 dB. |
| Double count in the gate | A part is counted in flight and in the bucket for up to 34 clocks, on the safe side (review K8). No test isolates it. |
| Stale spill mark timing | The bit-true retune test checks `BR_CFR_STALE`, but no peak falls in the 8 clocks after the write, so the clock at which the mark takes effect is not checked at the top level. |
| Written held delay below a loop delay just above one half | A held delay that software writes as `8 D + 3` eighths for a loop delay of `D + 0.5` to `D + 0.625` keeps the search on lag `D`, and no probe starts on a branch with a valid held delay, so its steps stay refused until software writes another delay (review J2). |
| Delay set by a probe | A probe after a compressed capture on a sound delay can leave a held delay 1/8 sample late, which the held window never leaves. `PROBED` in `ENG_BR_LAG` shows such a delay, and software must clear `VALID` (review O4). The probe's quarter of the refused step is met with thin margins (0.232 on the quietest PA, 0.277 for compressed captures), measured in the model loop only (`test_loop_probe_model.py`). |
| Extra carrier in the four-branch drive loop | Branch 0 with an extra 20 MHz carrier at +30 MHz was accepted in 4 of 6 slots (two `OUTCOME_ERROR_GREW`) and reached 12.3 dB below its identity ACLR, against 20 dB (`test_drive_extra_carrier`, expected failure). The cause is not found. |
| Off-centre single carrier | One 100 MHz carrier centred 20 to 140 MHz from the band centre is aligned up to 3/16 sample off, which the reset `ENG_STEP_LIMIT` can refuse (review J7). |
| LUT node limit | A table past its trial is not put on trial again for a louder signal. The 12-node margin rests on model runs, and a held node of 0 disables the clamp check. |
| Step limit | Power-of-two scaling lets one correction read up to 4 times larger at one drive than another (review D2), and narrow carriers with collinear lags were not measured (D4). |
| Louder signal on a deeply compressing PA | `test_louder.py` improved the ACLR only from -31.5 to -32.6 dBc, because the PA saturating at 0.72 of full scale cannot follow the peaks. |
| `OUTCOME_GAIN_CHANGED` unreachable at the top level | A trip, which moves the protection gain, ends the slot first. |
| Accuracy bound at high condition numbers | Without regularization the bound says little at condition numbers of 10^6 and more. |
| Accumulator time at 1 to 5 terms | One pass exceeds the allowance by `d + P - 3` clocks, below the required 8 to 40 terms (`test_basis_accum_timing_one_pass`, expected failure). |
| Alignment on narrow or fringe-spaced carriers | Below 28 MHz RMS bandwidth the eighth-sample search can miss, and fringe-spaced pairs are refused as ambiguous until a held delay exists. `test_fractional_delay[offset-12-0.875]` is an expected failure. |
| Sequencer and scheduler limits | A late adaptation slot is tested only in the sequencer unit test. Decides must be two clocks apart, checked in simulation only. |
| Capture unit details | A refused start and a read of a buffer not consuming are assertion failures and are not tested. |
| Netlist simulation | `make netlist-sim` passes `dpd_path` on the reduced top's netlist (3.3 million cells, 1.78 million unique), with each kept module built alone within 8 GB, but as a two-state run from a random start. From X in Icarus only the layout jobs and the leaf modules' netlists alone were run (*Verification plan*, section Netlist simulation), and `sdf_align`, `sdf_basis_accum` and `sdf_carrier` keep unlisted data bits unknown. |
| Assertions sampled before reset | The grant assertions of `sdf_obs_sched` fire at time 0 on some random start states, before the testbench drives reset. |
| Layout not finished | Most jobs have not run on the final tree (Place and route). No job holds the changed budget gate, CFR stage, excess, side-peak check, engine registers, sequencer or solver, and `make synth` was not rerun on them. Fast-corner output hold fails by 3 to 14 ps on `cfr_interp`, `cfr_peak_local`, `cfr_cpg` and `comb_group_limit`, with the early port latency of the fast corner. Hold repair left these output paths short, and the cause was not looked into. |
| Operator separation and APB time-out | APB4 carries no manager identity, so the interconnect must keep each operator in its window. No time-out is built, because every window answers. |
| Phase sync needs every branch | After a soft reset of one branch only a sync of every branch restores the phase relation (review T4). |
| Mid-stream pulse length change | A `pulse_len` write mixes old and new merge windows for up to 38 clocks. |
| Reciprocal square root not checked exhaustively | No test checks the bounds of *CFR peak detection* over every input. |
| Repeated code | `sdf_align_envelope` repeats the amplitude pipeline of `sdf_basis_gen`, and `syn/sdf_top_reduced.sv` repeats `syn/sdf_top_one_branch.sv` with another configuration. |
| CI time on two cores | 5,694 s on cf3f002, over 75 minutes, and not measured since. The processor time of the simulations of `make test` rose from 4,130 s on 236b850 to 5,046 s on abc56ac (builds from 1,033 to 1,348 s), so the two-core run is expected to have grown by several minutes, against the rule that it never grows. The largest items are the four-branch drive loop (559 s), its build (275 s) and the gain drift loop (166 s). |
| Mutant m029 waived | Its eqy proof no longer finishes within 900 s since the budget gate grew, and no test kills it. |
