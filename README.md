# Silkeborg-DFE

Silkeborg-DFE is a four-branch transmit digital front end for a 5G radio unit
shared by two operators. Each branch combines up to four carriers, reduces the
crest factor in two peak-cancellation stages that respect each carrier's own
EVM budget, and predistorts the result with a LUT-based generalized memory
polynomial at 737.28 Msps. The design is synthesizable SystemVerilog for one
clock of 368.64 MHz with two samples per clock, targeting ASAP7.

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
  obs_sw_sel and obs_sw_strobe steer the observation switch
```

## Features

| Unit | What it does |
|---|---|
| Carrier combiner | Rate-locked AXI4-Stream input at 122.88 Msps, real gain, half-band 2x and polyphase 3x interpolation, 32-bit NCO and mixer, per-carrier power meter, composite and group-0 sums, per-group power limit |
| CFR peak detector | 4x interpolated peak search, threshold, merge within one pulse length, excess and split between operator groups |
| CFR stage | Eight pulse generators per stage with guaranteed shares per operator group, per-carrier pulses from programmable tables, leaky-bucket EVM budget gate that also counts the earlier stage's cancellation, upconversion and subtraction |
| DPD actuator | Twelve branch terms with memory and envelope lags from 0 to 3, 64-entry interpolated LUTs of 18-bit complex entries, two samples per clock, bypass after reset |
| Coefficient bank | Active and shadow banks in register-file RAMs, replicated per read port, atomic swap on a clock boundary with a rollback copy in SRAM, rollback to the previous table or to bypass |
| Power monitor | Windowed mean and peak power, trip with a programmed ramp-down contained to the branch |
| Control | APB4 register file with host and per-operator windows, `pprot` checks on the host window, sticky status, event counters, per-branch interrupts and soft reset |
| Basis and correlation accumulator | Up to 40 basis terms `x(n-m) * |x(n-l)|^k`, Gram matrix upper triangle, error correlation and energies on 32 complex MAC lanes, exact 48-bit sums |
| Solver | Power-of-two scaling, FP32 conversion, regularized Cholesky with substitution, pipelined reciprocal and reciprocal square root, damped update with step limit, linear gain hold, current and previous coefficients per branch |
| LUT builder | Expands the coefficients into twelve 64-entry LUTs in FP32, rounds to 18-bit entries, flags saturation, writes the shadow bank through the engine port |
| Observation scheduler | Smooth weighted round-robin over the requesting branches with an earliest-deadline override, so every branch is served within the bound |
| Capture | Two buffers of 8,192 reference and observation samples in SRAM macros, clip, power, `obs_valid` and protection-gain checks with their own outcomes, APB readback of a held buffer |
| Alignment | Integer delay over 64 lags on 16 MAC lanes, eighth-sample fractional delay, complex gain and its FP32 inverse, aligned error stream for the accumulator |
| Job sequencer | Fixed-length slots: switch, settle, capture, align, accumulate, solve, build, swap at the slot end, timeout, rollback on divergence, software builds, engine ownership and outcome records |

The register map is in `sw/sdf_regs.h` for software and in the Interface
specification for hardware. The documents in `doc/` are the Interface
specification, one specification per unit (Carrier combiner, CFR peak
detection, CFR cancellation, DPD and PA protection, Adaptation engine,
Observation scheduler, Capture), Job sequencing and adaptation rules, the
Design review and the Verification plan.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rtl/sdf.f` listing the whole design in compile order and one `.f` list per unit group (`rtl/engine.f` for the adaptation engine) |
| `dv/` | cocotb tests (`dv/tests`), test inputs that the project writes (`dv/tests/cases`), reference model (`dv/model`), drivers and the PA, switch and receiver models (`dv/tb`), NR signal tools and the CFR study (`dv/nr`), formal proofs (`dv/formal`), mutant table and equivalence proofs (`dv/mutants`) |
| `doc/` | Interface specification, unit specifications, design review, verification plan |
| `syn/` | Lint waivers, synthesis and timing scripts, SDC, the one-branch build |
| `scripts/` | Generators of the constant tables (combiner coefficients, reciprocal and square-root seeds) and mutation tooling |
| `sw/` | C register header |

No test input is taken from elsewhere, so there is no `dv/tests/fixtures`.

## Build and test

The test command is `bash .ci/run`. It installs the Debian and Python
packages it needs, runs the lint and elaboration checks beside `make test`,
then `make mutants`, and prints one line `N passed, N failed`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four-branch and one-branch builds |
| `make test` | Every cocotb test under `dv/tests` on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys `read_slang` of the same builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of `dv/mutants/eqy` |
| `make synth` | ASAP7 synthesis and static timing of the full four-branch build, each unique module once (outside CI) |
| `make formal` | SymbiYosys proof of the scheduler's bound (outside CI) |

Every target runs from the repository root, prints its progress and stops
with an error when a check fails or cannot run. Scratch files, logs and
netlists go to `build/`, which is not committed. `make test` runs one
pytest-xdist worker per core (`TEST_JOBS`) and starts the long tests first
(`LONG_TESTS` in `dv/common/sim.py`). Set `TEST_ARGS` to pass options to
pytest, for example `TEST_ARGS="-k combiner"`. `make mutants` runs one mutant
per core (`MUTANT_JOBS`), and `.ci/run` hands it the test results as the
fault-free baseline.

Verilator waivers sit next to their line with the reason. Two rules are waived
for whole files in `syn/lint.vlt` (unused package constants, and the reset
synchronizer's last stage, which is the block's asynchronous reset). One slang
warning, a `unique case` with a `default` branch, is off for the whole build,
with the reason in the Makefile.

`make synth` reads `rtl/sdf.f` with the behavioral RAM models replaced by the
synthesis wrappers in `syn/ram_asap7.f`, which tile every array over 4,096 bits
from the platform's `fakeram7` and `fakeregfile` macros. `syn/synth.py` splits
the design at the modules of `SYNTH_KEEP`, synthesizes each unique module once
to the RVT cells of the slow corner (children as black boxes, `SYNTH_JOBS` at a
time, results cached by a hash of the module's elaborated RTL), and times it
with OpenSTA from `syn/constraints.sdc`. Each parent is timed through the
extracted timing models of its children, up to `sdf_top`. Timing is before
placement: ideal clock, no wire delays or fan-out buffering, input and output
delays of 20% of the period with separate minimum delays, and the reset input
as a false path because it is an unbuffered net before placement. The whole
design's cell count is each module's cells times its instances.
`make synth SYNTH_TOP=sdf_carrier SYNTH_KEEP=` synthesizes one module on its
own.

The mutant table `dv/mutants/mutants.tsv` holds deliberate test bugs. Each
row is a one-line fault that `scripts/mutants_run.py` plants in a copy of the
tree under `build/mutants/` to check that the named test catches it. The
product RTL never contains them. Rows are drawn per unit with
`scripts/mutants_draw.py` (lines picked with `shuf`, half in control logic,
faults from a fixed operator list) once the unit's own tests pass, and are
only ever added. A row whose fault no documented access can observe is
proved equivalent with eqy (`dv/mutants/eqy/<id>.eqy`), and only a proof that
eqy reports as passed counts.

## Measured results

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Latency, accepting handshake to DAC | fixed, equal on all branches | 201 clocks in every configuration tried, all branches | `make test`, `dv/tests/top_latency` |
| Half-band and 3x passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| Interpolation image rejection, worst of 70 images | 76 dB | 77.7 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| PAPR at 0.01% CCDF, NR-like frame, one branch | 7.5 dB (raw composite 9.55 dB) | 8.15 dB, missed (7.95 dB before the budget gate's fast meter and hold), measured before the bound on the saved budget | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Carrier EVM on the same frame | budget 2.5% plus 0.3 points | 2.31, 2.01, 2.06, 2.08% | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Top-level bit-true comparison with the reference model | every stage, every branch | no mismatch | `make test`, `dv/tests/top_bittrue` |
| Refused APB accesses (wrong `pprot`, other group's window, aliases) | `PSLVERR`, nothing changed | every access of the map walk refused, map read back unchanged | `make test`, `dv/tests/top_corner/test_top_isolation.py` |
| Solver against the reference model | bit-true | every output word equal at 8, 24 and 40 terms | `make test`, `dv/tests/engine/test_solver.py` |
| Solve against `numpy.linalg.lstsq`, relative error over the specification's bound | at most 1 | at most 0.125 on the RTL (8 to 40 terms), at most 0.123 in the model at 8, 24 and 40 terms and 1,024, 2,048 and 8,192 samples | `make test`, `dv/tests/engine/test_solver.py` |
| Accumulator against the reference model | bit-true, no overflow at full scale | every sum equal, 1 to 40 terms, full-scale 8,192-sample capture | `make test`, `dv/tests/engine/test_basis_accum.py` |
| ACLR after ten adaptations from identity, 2,048-sample captures, Welch PSD through the PA model | at least 20 dB lower, every branch | 32.0, 31.0, 31.0 and 34.1 dB lower on branches 0 to 3, ten slots each | `make test`, `dv/tests/top_loop/test_loop_closed.py` |
| Solve at the top level against `numpy.linalg.lstsq` on the held capture | within the stated bound | ratio of error to bound 0.003 to 0.014 over the sweeps, 0.004 on the last closed-loop adaptation | `make test`, `dv/tests/top_loop/test_loop_sweep.py`, `test_loop_closed.py` |
| One adaptation slot at 24 terms and 8,192-sample captures | 147,456 clocks (400 us) | 113,191 clocks | `make test`, `dv/tests/top_loop/test_loop_slot_time.py` |
| Scheduling with every branch requesting | every branch within 4 slots, shares within 5% over 64 slots | every wait within the bound and every share within 5 points of the specified share, for equal weights, 2,1,1 at bound 4, 4,2,1,1 at bound 8, 15,1,1,1 and 15,15,1,1 at bound 4 | `make test`, `dv/tests/top_sched/test_sched_*.py` |
| Scheduler bound, formal | every requesting branch within the bound | proved by abc pdr (four branches, bound 4, any weights and requests) | `make formal` |
| Fault containment (clipped capture, diverging solve, PA trip on one branch) | other branches bit-identical | every other branch's DAC output identical sample by sample | `make test`, `dv/tests/top_sched/test_contain_*.py` |
| Mutants killed or proved equivalent | all, at most two waived | 39 killed, 5 proved equivalent, 1 waived (m019), of 45 rows (m022 left the table because its line is gone) | `make mutants` |
| CI run time, 6 cores (`taskset -c 0-5`) | under 30 min on 8 cores | 2,804 s (368 checks passed, 0 failed, 5 known-issue tests and 1 waived mutant listed), with another test run on the remaining two cores | `bash .ci/run` |
| CI run time, pinned to 2 cores | under 100 min | not met as measured: 7,592 s (183 checks passed, 0 failed) on the tree before the alignment, node-limit and budget-gate changes, pinned to two cores while eight other jobs shared the whole machine and those two cores. The tree with those changes was not measured on two cores. Its whole run took 2,804 s on six cores, against 2,318 s for the tree before | `taskset -c 6,7 bash .ci/run` |

The PAPR and EVM figures come from 8 OFDM symbols (210,816 samples, about 21
samples beyond the 0.01% point) of the plan `mixed` in
`dv/tests/cases/nr_frames.json` (100, 20, 50 and 100 MHz carriers, two per
operator group) with both stage thresholds at 7.9 dB over the composite RMS,
pulse length 8, leak shift 14 and a stage 0 share of 0.8. The settings search
is tabulated in the test plan.

The steps of one adaptation slot at default sizes (24 basis terms, 8,192-sample
capture, lags 0 to 63) against the slot of 400 us (147,456 clocks). The
alignment, accumulator, solver and LUT builder counts are measured in their
unit tests, and settle and capture are programmed or fixed lengths. The whole
slot measured at the top level, from the grid start to the outcome record of
a slot whose builder ends at once, took 113,191 clocks
(`dv/tests/top_loop/test_loop_slot_time.py`).

| Step | Clocks | Source |
|---|---|---|
| Settle (5 us) | 1,843 | programmed |
| Capture, 8,192 samples | 4,096 | two samples per clock |
| Alignment | 10,477 | `dv/tests/engine/test_align_smoke.py` |
| Accumulation, 11 passes | 89,581 | `dv/tests/engine/test_basis_accum.py` |
| Solve, 24 terms | 5,371 | `dv/tests/engine/test_solver.py` |
| LUT build and shadow write | 3,095 | `dv/tests/engine/test_lut_builder_smoke.py` |
| Total | 114,463 | against 147,456 |

A 40-term solve takes 16,691 clocks and its accumulation 29 passes, so a
40-term build needs a slot of at least 280,000 clocks, as the specification
states.

Synthesis of the full four-branch build with the adaptation engine at the
slow ASAP7 corner, 368.64 MHz, before placement (`make synth`). It took
8,548 s from an empty module cache with two jobs on a shared 8-core machine.
"Setup slack" is each module's own logic and the paths through its children's
timing models, and "with port budgets" adds input and output delays of 20% of
the period at its ports. The run was made on the tree before the changes of
the alignment taps, the LUT node limit and the budget gate listed below it.

| Module | Instances | Cells each | Cells in total | Macros each | Setup slack | With port budgets |
|---|---|---|---|---|---|---|
| `sdf_top` | 1 | 887 | 887 | 0 | +589 ps | +589 ps |
| `sdf_branch` | 4 | 10,845 | 43,380 | 0 | +517 ps | +245 ps |
| `sdf_carrier` | 16 | 76,193 | 1,219,088 | 0 | +771 ps | +771 ps |
| `sdf_cfr_budget` | 32 | 41,975 | 1,343,200 | 0 | +793 ps | +320 ps |
| `sdf_cfr_cpg` | 64 | 39,643 | 2,537,152 | 0 | +1,061 ps | +1,061 ps |
| `sdf_cfr_peak_detect` | 8 | 103,677 | 829,416 | 0 | +903 ps | +903 ps |
| `sdf_cfr_stage`, stage 0 | 4 | 206,707 | 826,828 | 22 | +509 ps | +286 ps |
| `sdf_cfr_stage`, stage 1 | 4 | 207,355 | 829,420 | 22 | +541 ps | +286 ps |
| `sdf_coef_bank` | 4 | 7,350 | 29,400 | 64 | +1,893 ps | +1,438 ps |
| `sdf_combiner` | 4 | 61,456 | 245,824 | 0 | +752 ps | +752 ps |
| `sdf_dpd_actuator` | 4 | 29,865 | 119,460 | 0 | +1,213 ps | +1,213 ps |
| `sdf_dpd_term` | 96 | 10,730 | 1,030,080 | 0 | +1,024 ps | +1,024 ps |
| `sdf_power_protect` | 4 | 18,396 | 73,584 | 0 | +1,131 ps | +1,131 ps |
| `sdf_ctrl` | 1 | 45,317 | 45,317 | 0 | +1,896 ps | +1,495 ps |
| `sdf_obs_sched` | 1 | 1,856 | 1,856 | 0 | +1,785 ps | +1,785 ps |
| `sdf_capture` | 1 | 19,336 | 19,336 | 16 | +1,056 ps | +1,056 ps |
| `sdf_align` | 1 | 232,670 | 232,670 | 0 | +654 ps | +654 ps |
| `sdf_basis_accum` | 1 | 521,986 | 521,986 | 0 | +814 ps | +814 ps |
| `sdf_solver` | 1 | 114,109 | 114,109 | 4 | +1,055 ps | +1,055 ps |
| `sdf_lut_builder` | 1 | 20,179 | 20,179 | 0 | +1,387 ps | +1,387 ps |
| Whole design | | | 10,083,172 | 452 | +509 ps | |

The worst path runs in CFR stage 0 from a pulse generator's product register
to the upconversion. The macros are 248 `fakeregfile_128x64` (coefficient
banks, 62 per branch), 176 `fakeregfile_64x64` (CFR main-path delays), 8
`fakeram7_64x256` (rollback copies) and 20 `fakeram7_2048x39` (capture
buffers, solver workspace and coefficient store). The read data of each
branch's engine port is tied to zero, and the timing check lists those 32
outputs as tied instead of counting them as unconstrained endpoints.

The modules changed since that run were synthesized alone (`make synth
SYNTH_TOP=<module> SYNTH_KEEP=`, or with their kept children):

| Module | Cells | Macros | Setup slack | With port budgets |
|---|---|---|---|---|
| `sdf_cfr_stage`, stage 0 | 207,064 | 22 | +181 ps | |
| `sdf_cfr_stage`, stage 1 | 207,460 | 24 (2 more `fakeregfile_128x64` for the raw composite) | +213 ps | |
| `sdf_cfr_peak_detect` | 110,212 | none | +850 ps | |
| `sdf_cfr_budget` | 45,261 | none | +920 ps | +474 ps |
| `sdf_align` | 234,335 | none | +617 ps | +617 ps |
| `sdf_lut_builder` | 20,481 | none | +1,485 ps | |
| `sdf_solver_store` | 1,310 | 2 `fakeram7_2048x39` | +1,758 ps | |

The budget gate's fast meter and the raw composite add about 27,800 cells
and 2 macros per branch. The worst path of stage 0 now runs from `clear` to
a budget gate's feed input. `sdf_basis_accum` gained a 6-bit peak register
and was not synthesized again.

## Known issues

| Issue | Reason |
|---|---|
| PAPR target missed: 8.15 dB against 7.5 dB at 0.01% CCDF | Two attempts on the present stages gave 7.97 and 7.95 dB with every carrier within its budget, and lower thresholds raise the PAPR. The budget gate's fast meter and hold, which fix the credit burst after a power drop, raise it to 8.15 dB on the same frame and settings (thresholds 7.9 dB, leak shift 14), with EVMs of 2.31, 2.01, 2.06 and 2.08%. A float study of reworked stages (test plan, section CFR study, `dv/nr/cfr_study.py`) found no candidate that reaches 7.5 dB within the budgets on the mixed plan: the present design at its best threshold gives 8.03 dB, a candidate with 128-sample pulses at the quarter-sample peak and raised-level admission 8.19 dB (with a PAPR that no longer rises at lower thresholds), and clip-and-filter with eight iterations 7.69 dB. Each carrier's own in-band cancellation error is the cost: every candidate needs 3.2 to 4.5% EVM for 7.5 dB. The candidate's review found one high and four medium open problems (P1 to P5 in the review table), so it is not built. Tests `test_nr_one_branch_cfr` and `test_nr_four_branch` stay in as expected failures. These NR figures were measured before the bound of 256 clocks on the saved budget, which raises the float PAPR within the budgets at leak shift 14 by 0.52 dB. |
| Budget gate after a power drop | The fast meter, the bucket hold of at most an eighth of the allowance and 256 clocks of budget, and the charge that stage 0 sends on beside each peak keep every carrier within its budget plus 0.3 points over each 0.5 ms slot for drops up to 20 dB at every leak shift from 8 to 16 except 11 (17 dB), in the worst case of *CFR cancellation*, section Limits after a power drop. That case assumes each admitted pulse costs its predicted energy. Overlapping pulses of neighbouring peaks and the cross term of two stages' pulses on one peak are measured only when they reach the bucket, and the stage tests measure a dense stream of peaks at leak shifts 10 and 14 only. The hardware does not limit the leak shift. In the float study the bound of 256 clocks raises the PAPR within the budgets by 0.52 dB at leak shift 14 (8.60 against 8.08 dB), and the NR tests were not run again after it. A stage 1 peak one sample before stage 0's peak across a clock boundary is decided before stage 0's charge counts, which reaches 1.14 times the budget at leak shift 12 (review finding K1). |
| Empty peaks of one LSB | A peak is removed before the allocator only when every part is zero. Parts of one LSB (an excess of (2, 2) with a weight of 0x2000) still take a generator for 32 clocks, so a stream of them can hold every generator of a group (review finding K2). |
| CFR stage timing after the carried charge | `make synth SYNTH_TOP=sdf_cfr_stage SYNTH_KEEP="sdf_cfr_cpg sdf_cfr_budget sdf_cfr_peak_detect"` on the stage with the carried charge (before the hold bound of 256 clocks and the feed change) gave 211,028 cells, 22 macros and -149 ps on the path from `clear` to a budget gate's feed input. The feed no longer takes `clear`, which the gate's own reset already covers, and the stage was not synthesized again. Stage 1 with its two new charge delays was not synthesized. |
| LUT node limit | A slot's LUTs follow the polynomial up to 12 nodes above the capture's peak node and repeat that node above it. The margin was chosen with the model loop and was not part of the reviewed change. A table that has passed its first comparison and then meets a louder signal (a carrier enabled on the branch) stays in service, and its later slots can clip, trip or diverge without a rollback (review finding L2). With a peak node of 49 or more the limit is node 63 again, where branch 3's PA saturates the table, and no test drives such a signal. The limit kept with the coefficients cannot be read over APB. |
| `OUTCOME_GAIN_CHANGED` not reachable at the top level | The protection gain leaves unity only after a trip, and the sequencer ends a slot on the trip first. |
| Accuracy bound at very high condition numbers | With no regularization an oversampled carrier's memory terms give condition numbers of 10^6 and more, where the bound of *Adaptation engine*, section Accuracy, says little. The top-level comparison also allows for the gain hold, because the coefficient window holds the coefficients after it. The reset basis fits an odd-order PA poorly, and `ENG_PIVOT` refuses the memory terms of a 38 MHz carrier without regularization. |
| Accumulator clock allowance at small basis counts | The specification allows `passes * (Nu + 40)` clocks. At 1 to 5 and 7 to 8 terms the fixed 46 clocks of the last pass's write-out exceed that (2,004 against 1,986 clocks at 8 terms and 1,024 samples). Tests `test_basis_accum_timing_small` and `test_basis_accum_pass_budget` stay in as expected failures. Default and 40-term sizes are within the allowance. |
| Alignment on narrow or widely spaced carriers | The eighth-sample search holds only for a reference whose RMS bandwidth about its centroid is at least 28 MHz (*Adaptation engine*, section Accuracy). On one carrier of 80 MHz it missed 36 of 384 delays by more than 1/8 sample, and on one of 20 MHz 296 (`scripts/gen_align_taps.py --sweep`). On a 100 MHz carrier at 170 MHz a delay of 12.875 is found 1/8 + 0.0009 sample off (`test_fractional_delay[offset-12-0.875]` in `test_align_tolerance.py`, expected failure). Narrow carriers far apart give the integer search false peaks: two 20 MHz carriers at -100 and +100 MHz were aligned up to 3.75 samples off, and this is not refused (review finding A1). Narrowing the lag range helps only for carriers less than 46 MHz apart. When the lower lag is found for a fraction just above one half, the delay is off by up to 1/4 sample. Dividing each phase's correlation by its own energy would help the narrow cases and is not built. |
| Sequencer and store corner cases | The coefficient store commits about 44 clocks after the slot end and the bank flips 65 clocks after it, so a coefficient read in between shows the new coefficients beside the old table (software commands are refused then). A build's commit is recognized because a slot commit never targets the current half. A trip still high in the first two clocks of a slot that starts right after a stop is seen by that slot. `ENG_SLOT_STATUS.BUSY` reads low for one clock when a rollback wait delays the next slot. Build slots delay every requesting branch by one slot (review finding E4). |
| Scheduler limits | Decide strobes must be at least two clocks apart (an assertion checks it). The formal proof covers a bound of 4 only, and a lowered bound serves overdue branches oldest first. "Within 5%" of a share is read as within 5 percentage points. |
| Capture unit details | A refused start and a read of a buffer that is not consuming are assertion failures and are not tested. `obs_data` is written in clocks where `obs_valid` is low (the capture is then refused). `ENG_CAP_HOLD` is read when a buffer is released, not at the start. The 2048 x 39 macros leave 14 of every 78 bits unused. |
| Whole-design timing not closed after placement | `make synth` times the whole design before placement only (ideal clock, no wire delays or fan-out buffering, slow corner). `make pnr` does not exist yet. |
| Area | The default build with the engine is 10.1 million cells plus 452 macros in synthesis, most of it in the 64 pulse generators, 32 budget gates, 16 carriers and 96 DPD terms, far past what the layout flow can route whole. The engine is about 910,000 cells, most in the accumulator (522,000) and alignment (233,000). The coefficient bank could drop its write replica (7 macros per branch) if `sdf_ram_1r1w` brought out the macros' write mask. |
| Operator separation needs the interconnect | `pprot` separates the host from the operators, and the group assignment separates carriers, but APB4 carries no manager identity, so the SoC interconnect or MPU must keep each operator's software in its own window. |
| No APB time-out | A memory window that never answers would hang the transfer. The units behind the windows always answer. |
| Coverage and most formal proofs absent | `make formal` proves the scheduler's bound only and is not run in CI. Proofs that no pulse generator takes two peaks, that the actuator never reads a mix of two banks and that a capture is never overwritten before it is consumed are concurrent assertions in simulation only. `make coverage` does not exist. |
| Branch phase alignment | NCO phases start at the release of each branch's reset, and software cannot align the phases of two branches. |
| Mid-stream pulse length change | A `pulse_len` write mixes old and new merge windows for up to 38 clocks. Thresholds travel with the samples. |
| Mutant m019 waived | The sample let through in the first clock of clear reaches the output register one clock before the output opens. eqy proved 731 of 732 partitions, and the last one needs a sequential proof of about 100 steps that did not finish in 21 minutes (`dv/mutants/eqy/unproved/m019.eqy`). The five tie-off and cast survivors are proved equivalent, the tie-offs for the one-branch build only. |
| Repeated code | `sdf_align_lane` repeats the split accumulator of `sdf_mac_lane`, `sdf_fp_recip` and `sdf_fp_rsqrt` share their Newton steps, and four modules repeat the two-edge arming of their simulation checks. |
| CI time on two cores | A run pinned to two cores took 7,592 s while other jobs shared those cores, over the 100-minute aim, and this landing adds about 490 s of six-core time. Most of it is the four closed-loop runs, the branch-count sweep and the Verilator builds of the one-, two-, three- and four-branch tops. An unloaded two-core run was not made. |
| Expected failures catch any exception | The expected failures are strict but do not name the exception, so a Python error inside them would also count as the known issue. Simulator and build crashes are counted separately as failures. |
