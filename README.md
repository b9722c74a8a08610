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
| Solver | Power-of-two scaling, FP32 conversion, regularized Cholesky with substitution, pipelined reciprocal and reciprocal square root, damped update with a step limit relative to the signal energy, linear gain hold, current and previous coefficients per branch |
| LUT builder | Expands the coefficients into twelve 64-entry LUTs in FP32, rounds to 18-bit entries, flags saturation, writes the shadow bank through the engine port |
| Observation scheduler | Smooth weighted round-robin over the requesting branches with an earliest-deadline override, so every branch is served within the bound |
| Capture | Two buffers of 8,192 reference and observation samples in SRAM macros, clip, power, `obs_valid` and protection-gain checks with their own outcomes, APB readback of a held buffer |
| Alignment | Envelope search over 64 lags and integer delay within one lag of it on 16 MAC lanes, refusal of a side peak within five lags, a held delay per branch that software writes or a successful slot sets, eighth-sample fractional delay, complex gain and its FP32 inverse, aligned error stream for the accumulator |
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
packages it needs, runs the lint, elaboration and formal checks beside
`make test`, then `make coverage` and `make mutants`, prints the time of
each target and ends with one line `N passed, N failed`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four-branch and one-branch builds |
| `make test` | Every cocotb test under `dv/tests` on fixed seeds, assertions on, random initial state, with line, branch and cover-point counters in every build (`COVERAGE=0` leaves them out) |
| `make coverage` | Merges the coverage data of the last `make test` with `verilator_coverage` and fails below 90% of the lines or branches of `rtl/`, on a missing data file or on a cover point never hit |
| `make elab` | Yosys `read_slang` of the same builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of `dv/mutants/eqy` and `dv/mutants/sby` |
| `make synth` | ASAP7 synthesis and static timing of the full four-branch build, each unique module once (outside CI) |
| `make formal` | SymbiYosys proofs of the pulse allocator, the coefficient bank, the scheduler's bound, and the capture buffers, outcome records and slot grants under the sequencer, with cover checks |
| `make cfr-study` | One part of the CFR study in the float model (`CFR_STUDY_PART`, outside CI) |
| `make pnr` | OpenROAD layout of every unit at both corners, and a netlist simulation of each from X through reset (outside CI) |

Every target runs from the repository root, prints its progress and stops
with an error when a check fails or cannot run. Scratch files, logs and
netlists go to `build/`, which is not committed. `make test` runs one
pytest-xdist worker per core (`TEST_JOBS`) and starts the long tests first
(`LONG_TESTS` in `dv/common/sim.py`). Set `TEST_ARGS` to pass options to
pytest, for example `TEST_ARGS="-k combiner"`. `make mutants` runs one mutant
per core (`MUTANT_JOBS`), starting with the equivalence proofs because they
take longest, and `.ci/run` hands it the test results as the fault-free
baseline.

A test that fails for a listed known issue is marked as a strict expected
failure that names its exception. For a cocotb test that is
`common.sim.CheckFailed`, raised only when every failed cocotb test ended on
an `AssertionError`, so a Python error, a time-out or a simulator crash
inside it still fails the run.

`.ci/run` must finish within 75 minutes on two cores
(`taskset -c 0,1 bash .ci/run`). Every simulator is therefore compiled at
`-O1`, the top levels compile on half the cores, and each test is sized to
what its claim needs (*Verification plan*, section Running the tests).
`build/sim/times.log` lists the wall and processor seconds of every build and
simulation with the pytest test that started it, which is where you see what
a new test costs.

Each simulation of `make test` writes its own coverage file to
`build/flow/coverage/data`, named before the run so that a run which writes
none is noticed. `make coverage` reads those files, so you must run
`make test` first, and it does not run any test again. It reports the whole
figure and one line per unit (`rtl/<unit>/`) in
`build/flow/coverage/report.txt`, and lists every line and branch never
reached in `missed.txt` beside it. A figure below 90% or a cover point never
hit on complete data is marked `BELOW TARGET` in the report, and `.ci/run`
lists it as a known issue, while missing or unreadable data fails the run. Exclusions are kept in
`dv/coverage/exclusions.txt`, one rule per line with its reason. Cover points
(covergroup bins, read with `--coverage-user`) that no test hits are marked
`BELOW TARGET` unless `dv/coverage/known_misses.txt` lists them with the
reason. A line or branch counts only in the builds that contain it, so an
RTL file that no build compiles fails the target.

A mutant row names the shortest test that kills it. A test written as
`file::function::name` runs the cocotb test `name` alone on the one build of
that pytest function, and `scripts/mutants_shortest.py` finds that test for a
row by running every test of its target on one planted copy.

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
eqy reports as passed counts. Split per bit, the proofs made 130 to 500
partitions each, every one proved in a process of its own. The register-file
proofs (m014, m015, m016 and m018) therefore collect the matched signals of
`sdf_ctrl_regs` into one partition, and the budget gate proof (m029) keeps the
bits of each signal together. The three tie-off proofs whose decode stays
inside the partitions go straight to PDR, because induction leaves those
partitions undecided. The clear gating fault (m019) is proved instead by a
SymbiYosys miter of both copies (`dv/mutants/sby/m019.sby`) with a lemma for
every stage of the x0 path, which eqy cannot take, and counts only if both of
its tasks pass. It took 66 s in its own run
(`scripts/mutants_run.py --only m019`). A copy that never gates x0 during the
flush (`x0_in <= clear ? '0 : x0;`) fails the same miter at step 2.

## Measured results

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Latency, accepting handshake to DAC | fixed, equal on all branches | 201 clocks in every configuration tried, all branches | `make test`, `dv/tests/top_latency` |
| Half-band and 3x passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| Interpolation image rejection, worst of 70 images | 76 dB | 77.7 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| PAPR at 0.01% CCDF, NR-like frame, one branch | 7.5 dB (raw composite 9.55 dB) | 8.85 dB, missed, in the eight-core CI run on commit b6e3d96, with the bound on the saved budget (8.15 dB before that bound, 7.95 dB before the budget gate's fast meter and hold). On four branches the two-symbol frame gave 9.04 dB | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Carrier EVM on the same frame | budget 2.5% plus 0.3 points | 2.31, 2.01, 2.06, 2.08%, measured before the bound on the saved budget (the test reports EVM only where a carrier fails it, and none did) | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Top-level bit-true comparison with the reference model | every stage, every branch | no mismatch | `make test`, `dv/tests/top_bittrue` |
| Refused APB accesses (wrong `pprot`, other group's window, aliases) | `PSLVERR`, nothing changed | every access of the map walk refused, map read back unchanged | `make test`, `dv/tests/top_corner/test_top_isolation.py` |
| Solver against the reference model | bit-true | every output word equal at 8, 24 and 40 terms | `make test`, `dv/tests/engine/test_solver.py` |
| Solve against `numpy.linalg.lstsq`, relative error over the specification's bound | at most 1 | at most 0.125 on the RTL (8 to 40 terms), at most 0.123 in the model at 8, 24 and 40 terms and 1,024, 2,048 and 8,192 samples | `make test`, `dv/tests/engine/test_solver.py` |
| Accumulator against the reference model | bit-true, no overflow at full scale | every sum equal, 1 to 40 terms, full-scale 8,192-sample capture | `make test`, `dv/tests/engine/test_basis_accum.py` |
| ACLR after ten adaptations from identity, 2,048-sample captures, Welch PSD through the PA model, every capture peaking at node 56 or more | at least 20 dB lower, every branch | passed on every branch in the two-core and eight-core CI runs on commit cf3f002, figures per branch not recorded | `make test`, `dv/tests/top_loop/test_drive.py` |
| ACLR after ten adaptations from identity at a capture peak node of 56, reference model loop (DPD input RMS 11,000, PA saturation scaled by 1.6, 0.8 to 1.1 dB of compression at node 56) | at least 20 dB lower, every branch | 24.6, 23.4, 22.3 and 21.3 dB lower on branches 0 to 3, no entry clamped | `make test`, `dv/tests/top_loop/test_loop_drive_model.py` |
| Solve at the top level against `numpy.linalg.lstsq` on the held capture | within the stated bound | ratio of error to bound 0.003 to 0.014 over the sweeps of one to three branches, 0.005 at four branches. The 40-term point at 1,024 samples gave 0.007 (kappa 6.9e4) | `make test`, `dv/tests/top_loop/test_loop_sweep.py` |
| One adaptation slot at 24 terms and 8,192-sample captures | 147,456 clocks (400 us) | 115,385 clocks, measured with the relative step limit and before the accumulator's paired write-out, which saves 23 clocks | `make test`, `dv/tests/top_loop/test_loop_slot_time.py` |
| Scheduling with every branch requesting | every branch within 4 slots, shares within 5% over 64 slots | every wait within the bound and every share within 5 points of the specified share, for equal weights, 2,1,1 at bound 4, 4,2,1,1 at bound 8, 15,1,1,1 and 15,15,1,1 at bound 4 | `make test`, `dv/tests/top_sched/test_sched_*.py` |
| Scheduler bound, formal | every requesting branch within the bound | proved by abc pdr (four branches, every bound from 0 to 15 that is never lowered, at most as many requesting branches as the bound, any weights and requests) | `make formal`, `dv/formal/sched` |
| Captures never overwritten before they are consumed, formal | always | proved by abc pdr (sequencer and capture unit, two branches, any unit answers, capture results, host frees and resets) | `make formal`, `dv/formal/engine` |
| One outcome record for every slot, formal | always | proved by k-induction (sequencer and capture unit, two branches, any slot length of three clocks or more) | `make formal`, `dv/formal/engine` |
| No slot grant meets an earlier grant still waiting, formal | always | proved by k-induction at depth 8 (sequencer and capture unit, two branches, slots of 256 clocks or more, a bank busy for at most 65 clocks and a commit or rollback answered within 100 clocks) | `make formal`, `dv/formal/engine/sdf_engine_grant.sby` |
| No generator assigned two peaks, no group's guaranteed share taken, formal | always | proved by abc pdr (eight generators, any requests, shares and clears) | `make formal`, `dv/formal/alloc` |
| Actuator reads of one clock from one bank, formal | always | proved by abc pdr (any swaps, rollbacks, port accesses and resets, RAM contents free) | `make formal`, `dv/formal/bank` |
| Phase of one carrier on four branches after a soft reset of one and `NCO_SYNC` (CFR off, DPD in bypass) | equal to the NCO's resolution | DAC words of all four branches identical from access clock 198 of the sync write | `make test`, `dv/tests/top_corner/test_nco_sync.py` |
| Fault containment (clipped capture, diverging solve, PA trip on one branch) | other branches bit-identical | every other branch's DAC output identical sample by sample | `make test`, `dv/tests/top_sched/test_contain_*.py` |
| Mutants killed or proved equivalent | all, at most two waived | 37 killed, 6 proved equivalent (m019 by a SymbiYosys miter), none waived, of 43 rows (m022, m036 and m041 left the table because their lines are gone), in the eight-core CI run on commit 26daf06 | `make mutants` in `bash .ci/run` |
| Line and branch coverage of `rtl/`, cover points | at least 90% of lines and of branches, every cover point hit | lines 97.5%, branches 96.2%, 113 of 114 cover bins hit and the other listed as unreachable (a soft reset counted in `ST_IDLE`), in the eight-core CI run on commit 26daf06. By unit (lines, branches): cfr 93.4%, 91.1%; combiner 98.5%, 98.0%; common 100%, 100%; ctrl 99.1%, 97.8%; dpd 99.3%, 97.1%; engine 97.4%, 96.0%; top 100%, 100% | `make test`, then `make coverage`, in `bash .ci/run` |
| CI run time, eight cores | about 30 min on eight cores | 1,966 s (32.8 min) on commit 26daf06, 466 checks passed, 0 failed, 4 expected failures listed as known issues (lint 70 s, test 1,773 s, elab 187 s, formal 686 s, coverage 4 s, mutants 183 s), from a clean clone with an empty `HOME`, with the layout jobs stopped. The longest chain is the four-branch top's build followed by `test_drive.py` | `bash .ci/run` |
| CI run time, pinned to two cores | at most 75 min | 5,694 s (94.9 min) on commit cf3f002, 416 checks passed, 0 failed (lint 67 s, test 5,128 s, elab 401 s, formal 598 s, coverage 5 s, mutants 557 s; lint, elab and formal run beside the tests), from a clean clone with an empty `HOME`, with the layout queue stopped. Not run again on commit 26daf06, whose `make test` needs 108 more processor seconds | `taskset -c 0,1 bash .ci/run` |
| Processor time of the CI targets | lint, test, elab and mutants within about 6,000 s | `make test` 8,691 s in the eight-core run on commit 26daf06 (builds 2,087 s, simulations 6,604 s), against 8,583 s on commit cf3f002. The largest items are `test_drive.py` (1,013 s), the four-branch top's build (505 s) and the three-branch and two-branch sweep slots built without C++ optimization | `make test` (`build/sim/times.log`) |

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
a slot whose builder ends at once, took 115,385 clocks
(`dv/tests/top_loop/test_loop_slot_time.py`). That run was made with the
relative step limit but before the accumulator's paired write-out, which
shortens the accumulation by 23 clocks.

| Step | Clocks | Source |
|---|---|---|
| Settle (5 us) | 1,843 | programmed |
| Capture, 8,192 samples | 4,096 | two samples per clock |
| Alignment | 12,649 | `dv/tests/engine/test_align_smoke.py` |
| Accumulation, 11 passes | 89,558 | `dv/tests/engine/test_basis_accum.py` |
| Solve, 24 terms | 5,375 | `dv/tests/engine/test_solver.py` |
| LUT build and shadow write | 3,125 | `dv/tests/engine/test_lut_builder_smoke.py` |
| Total | 116,646 | against 147,456 |

A 40-term solve takes 16,695 clocks and its accumulation 29 passes, so a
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
outputs as tied instead of counting them as unconstrained endpoints. The
solver workspace has since been split into two banks of 512 words, which the
wrapper places in four `fakeram7_256x256` instead of two `fakeram7_2048x39`.

The modules changed since that run were synthesized alone (`make synth
SYNTH_TOP=<module> SYNTH_KEEP=`, or with their kept children):

| Module | Cells | Macros | Setup slack | With port budgets |
|---|---|---|---|---|
| `sdf_cfr_stage`, stage 0, with the carried charge counted half a pulse early and the faint parts | 212,122 | 22 | +517 ps | +327 ps |
| `sdf_cfr_stage`, stage 1, the same | 208,761 | 30 | +491 ps | +300 ps |
| `sdf_cfr_peak_detect` | 110,530 | none | +967 ps | +967 ps |
| `sdf_cfr_budget` | 47,551 | none | +835 ps | +341 ps |
| `sdf_align`, with the gain datapath, the side-peak check and the held delay | 332,527 | none | +613 ps | not run |
| `sdf_align_gain` | 49,796 | none | +725 ps | +725 ps |
| `sdf_lut_builder`, with the clamp and the held nodes | 53,626 | none | +1,151 ps | |
| `sdf_fp_newton_update` | 5,543 | none | +1,450 ps | |
| `sdf_fp_newton_finish` | 168 | none | +1,754 ps | |
| `sdf_basis_accum`, with the paired write-out | 522,408 | none | +832 ps | +832 ps |
| `sdf_solver_store`, with the node words | 7,630 | 2 `fakeram7_2048x39` | +1,683 ps | |
| `sdf_solver`, with the node words and the workspace in two banks | 122,005 | 2 `fakeram7_2048x39`, 4 `fakeram7_256x256` | +1,085 ps | |
| `sdf_solver`, with the node words and the step limit relative to Ex, one-bank workspace | 120,790 | 4 `fakeram7_2048x39` | +1,039 ps | |
| `sdf_carrier` (with the phase sync) | 76,487 | none | +761 ps | +761 ps |
| `sdf_combiner`, `sdf_carrier` kept | 60,863 (and 4 x 77,216 in that run) | none | +744 ps (carrier +1,013 ps) | +744 ps |
| `sdf_ctrl` (with `NCO_SYNC`, the held coefficient state and the late-slot status) | 48,972 | none | +1,313 ps | +1,313 ps |
| `sdf_align`, with `sdf_align_datapath` kept (242,627 cells, +624 ps, +350 ps with port budgets) | 338,681 | none | +603 ps | +603 ps |
| `sdf_solver_seq`, with `sdf_solver_cholesky` kept (12,093 cells, +1,624 ps, +716 ps with port budgets) | 66,797 | none | +1,219 ps | +1,219 ps |
| `sdf_job_seq`, with `sdf_job_seq_cmd` (448 cells) and `sdf_job_seq_branch` (128 cells) kept | 9,720 | none | +1,377 ps | +1,377 ps |

The budget gate's fast meter and the raw composite add about 27,800 cells
and 2 macros per branch. The two stages, the peak detector and the budget
gate were synthesized together by `make synth SYNTH_TOP=sdf_cfr_stage_pair
SYNTH_KEEP="sdf_cfr_stage sdf_cfr_cpg sdf_cfr_budget sdf_cfr_peak_detect"`
(1,656,639 cells in 3,885 s), whose worst path runs from a carrier setting
into stage 1 at +277 ps with port budgets on both ends. `sdf_basis_accum`, with its 6-bit peak register,
took 4,834 s alone, and 3,318 s with the paired write-out.

The `sdf_align` count of the whole design was taken while the quality
check of `sdf_align_gain` folded to a constant in synthesis, which refused
every alignment and removed the whole gain and inverse gain datapath
(49,796 cells on its own), so it is short by about that much. The
`sdf_align` row of the table above is a later run alone, with that
datapath, the side-peak check and the held delay (2,270 s on two jobs). `syn/synth.py` now stops
when any cell other than a multiplexer has an undefined (X) input after
elaboration.

The split rows of `sdf_align`, `sdf_solver_seq` and `sdf_job_seq` keep their
new children, for example `make synth SYNTH_TOP=sdf_align
SYNTH_KEEP="sdf_align sdf_align_datapath"` (828 s on two jobs, against 374 s
for the solver sequencer and 85 s for the job sequencer). The split
`sdf_align` has 6,154 cells more than the flat run above it.

The clamp of the LUT builder (a reciprocal, three multipliers and a deeper
entry queue) adds about 32,200 cells. The held nodes add about 950 cells to
the builder and, as 720 flip-flops for the fit and held nodes of both halves
of four branches with their read multiplexer, about 6,300 cells to the
coefficient store. `sdf_check_arm` holds simulation checks only and has no
netlist.

## Place and route

The whole design is about 10 million cells, far past what the OpenROAD flow
routes in one run, so `make pnr` lays it out in jobs of about 30,000 cells or
fewer. Each job is one unit, one repeated sub-module or the remainder of a
unit, listed in `syn/pnr/jobs.tsv`, and every job runs the stock flow of
`$FLOW_HOME` from the same `syn/pnr/config.mk` and `syn/pnr/constraints.sdc`.
The clock is 368.64 MHz, and every port has input or output delays of 20% of
the period with separate minimum delays (50 ps on inputs, -20 ps on outputs),
as in `make synth`. Each job is timed at the slow (WC) and fast (BC) corners
with a propagated clock. Unlike `make synth`, the reset input is timed like
any other input, because each unit receives it from the synchronizer's last
flip-flop, so the constraints hold no timing exception.

Units whose sizes come from `sdf_pkg::cfg_t` are laid out at reduced sizes
through a thin wrapper in `syn/pnr`, which uses `sdf_pnr_pkg::CFG_REDUCED`
(one branch, 8 basis terms, 1,024-sample captures, 2 MAC lanes). Where the
sizes are fixed by package constants, the repeated sub-modules are laid out
alone, and the unit's remainder job places their abstracts as hard blocks. A
block job routes on M2 to M5 and brings its power out on M5, and the parent's
grid connects to it from M6. The flow's `generate_abstract` step writes each
block's LEF and one timing model per corner. The DPD term block is placed at
30% utilization to give its multipliers more room on four routing layers,
because at 45% its detailed routing had not converged after two hours. Every macro and block keeps a halo of 4 um, twice the platform's row
halo, so that rows of standard cells, and the clock buffers placed in them,
remain between neighbouring macros.

| Command | What it does |
|---|---|
| `make pnr-job JOB=<name>` | Lays out one job after its blocks, simulates its routed netlist from X through reset and checks its reports |
| `make pnr` | Runs every job, `PNR_PARALLEL` (2) at a time on `PNR_CORES` cores each, then checks every report |
| `make pnr-check` | Runs `syn/pnr/check_reports.py` on every job |

`syn/pnr/check_reports.py` prints the table below and fails on a missing
report or section, an unrouted net, a router DRC violation, a negative setup
or hold slack at either corner, or a failed reset check or one older than
the routed netlist. You can name jobs to
check only those.
Each job keeps its results in `build/flow/pnr/<job>`, and a job that is run
again continues from its last finished step. On a shared machine, pin and
limit the run, for example `taskset -c 6,7 make pnr PNR_PARALLEL=1
PNR_CORES=2`.

`syn/pnr/reset_x.py` simulates each routed netlist (`6_final.v`) in Icarus
Verilog with the platform's RVT cell models, `empty.v` and the macro models
of `syn/pnr/sim/fake_macros.v`. Every register starts at X and every input is
held at zero. Reset is held for 200 clocks and released, and the job fails if
any output bit is X or Z one clock or 100 clocks after the release. Read data
from a RAM whose contents are not reset is not checked, and each such field is
listed with its reason in `syn/pnr/reset_x_data.tsv` (the coefficient banks'
LUT entries and the capture words).

The table holds the results from `make pnr-check`, on the RTL of commit 5fa2320 for `obs_sched` and `cfr_alloc`, of commit 97f8147 for `comb_group_limit` and of commit 8d041c7 for `comb_nco`, `cfr_nms`, `comb_phase`, `comb_halfband` and `align_peak` (the RTL of all but `sdf_align_peak`, which the held delay changed, is unchanged since). Slacks are the worst path
of each job in picoseconds. Times are the sum of the flow's steps on two
cores of a shared machine whose load stayed near four times its core count,
so an unloaded machine needs less. The jobs marked as not yet run were still
queued, with their cell counts from the flow's synthesis where it had run.

| Job | Unit and sizes | Module | Cells | Macros | Area (um2) | WC setup / hold (ps) | BC setup / hold (ps) | DRC | Unrouted | Time |
|---|---|---|---|---|---|---|---|---|---|---|
| `obs_sched` | Observation scheduler, four branches | `sdf_obs_sched` | 2,027 | 0 | 250 | +1647 / +12 | +2051 / +26 | 0 | 0 | 32 min |
| `dpd_term` | DPD actuator, one of 24 term instances | `sdf_dpd_term` | stopped in detailed routing, 1,304 violations after the first pass (10,921 in synthesis) | | | | | | | |
| `comb_halfband` | Carrier combiner, half-band FIR | `sdf_pnr_comb_fir` | 7,585 | 0 | 1,044 | +994 / +13 | +1642 / +19 | 0 | 0 | 29 min |
| `comb_phase` | Carrier combiner, first of three 3x phase FIRs | `sdf_pnr_comb_fir` | 5,856 | 0 | 786 | +1249 / +9 | +1758 / +26 | 0 | 0 | 29 min |
| `comb_nco` | Carrier combiner, NCO | `sdf_comb_nco` | 1,205 | 0 | 149 | +1881 / +0 | +2045 / +24 | 0 | 0 | 7 min |
| `power_protect` | Power monitor and PA protection | `sdf_power_protect` | not yet run (18,732 in synthesis) | | | | | | | |
| `ctrl` | Control, one branch | `sdf_pnr_ctrl` | not yet run (17,320 in synthesis) | | | | | | | |
| `lut_builder` | LUT builder, 8 terms | `sdf_pnr_lut_builder` | not yet run (19,246 in synthesis) | | | | | | | |
| `coef_bank` | Coefficient banks, one branch | `sdf_coef_bank` | failed in clock tree synthesis (DPL-0036), 7,378 in synthesis | | | | | | | |
| `capture` | Capture, 1,024 samples, one branch | `sdf_pnr_capture` | not yet run (19,782 in synthesis) | | | | | | | |
| `comb_group_limit` | Carrier combiner, group power limit | `sdf_comb_group_limit` | 18,783 | 0 | 2,276 | +312 / +21 | +1321 / +21 | 0 | 0 | 65 min |
| `cfr_alloc` | CFR pulse allocator | `sdf_cfr_alloc` | 764 | 0 | 92 | +1328 / +10 | +1790 / +29 | 0 | 0 | 7 min |
| `cfr_interp` | CFR peak detector, 4x interpolator | `sdf_cfr_interp` | not yet run (28,034 in synthesis) | | | | | | | |
| `cfr_peak_local` | CFR peak detector, local maxima | `sdf_cfr_peak_local` | not yet run (35,456 in synthesis) | | | | | | | |
| `cfr_nms` | CFR peak detector, merge window | `sdf_cfr_nms` | 6,335 | 0 | 1,113 | +1556 / +16 | +1902 / +21 | 0 | 0 | 42 min |
| `cfr_excess` | CFR peak detector, excess and group split | `sdf_cfr_excess` | not yet run (41,559 in synthesis) | | | | | | | |
| `cfr_cpg` | Cancellation pulse generator, one of 8 per stage | `sdf_cfr_cpg` | not yet run | | | | | | | |
| `cfr_budget` | CFR EVM budget gate, one of 4 per stage | `sdf_cfr_budget` | not yet run | | | | | | | |
| `cfr_upconvert` | Cancellation pulse generators, upconversion | `sdf_cfr_upconvert` | not yet run | | | | | | | |
| `align_lane` | Alignment, one of 16 MAC lanes | `sdf_align_lane` | not yet run | | | | | | | |
| `align_gain` | Alignment, complex gain and inverse | `sdf_align_gain` | not yet run (49,796 in synthesis) | | | | | | | |
| `align_interp` | Alignment, fractional delay | `sdf_align_interp` | not yet run | | | | | | | |
| `align_peak` | Alignment, peak search | `sdf_align_peak` | failed in the hold repair of clock tree synthesis (RSZ-0060, 3,858 hold buffers, worst -117 ps), 17,087 in synthesis | | | | | | | |
| `align_error` | Alignment, error stream | `sdf_align_error` | not yet run | | | | | | | |
| `mac_lane` | Accumulator, one of 32 MAC lanes, 24 terms | `sdf_mac_lane` | not yet run | | | | | | | |
| `basis_accum` | Basis and correlation accumulator, 8 terms, 2 MAC lanes | `sdf_pnr_basis_accum` | not yet run | | | | | | | |
| `solver` | Solver, 8 terms, one branch | `sdf_pnr_solver` | not yet run | | | | | | | |
| `dpd_actuator` | DPD actuator around 24 term blocks | `sdf_dpd_actuator` | not yet run | | | | | | | |
| `cfr_peak_detect` | CFR peak detector around its four stage blocks | `sdf_cfr_peak_detect` | not yet run | | | | | | | |
| `align` | Alignment around its lane, gain, interpolator, peak and error blocks | `sdf_align` | not yet run | | | | | | | |

The set leaves out the logic whose sizes are fixed by package constants and
that is not split into blocks:

- the carrier's gain, half-band line, mixer and power meter around its FIR
  sections and NCO (`sdf_carrier` is 76,193 cells, and its FIR sections take
  their taps on an unpacked port, so they are not placed as blocks),
- the combiner's own sums and meters beside the group limit,
- the CFR stage's own logic beside the allocator, budget gate, pulse generator
  and upconverter jobs (main-path delays, sine and cosine, subtraction),
- the glue of `sdf_branch`, `sdf_engine` and `sdf_top`, and the pulse tables.

The accumulator is laid out at 2 of its 32 MAC lanes, and the solver at 8
terms and one branch. Every job is timed against the port budgets only, so
paths between units are not timed after placement.

No netlist simulation of a top that contains every unit has been run. Only
four fields of `sdf_pkg::cfg_t` can shrink (`num_branches`, `max_basis`,
`max_capture` and `mac_lanes`), because every other field sizes package types
and is checked against its package constant. The smallest such top is
therefore `sdf_top` at `sdf_pnr_pkg::CFG_REDUCED`, and it was not
synthesized. By the module counts of `make synth` one branch is about 2.28
million cells, most of it in the two CFR stages (16 pulse generators, 8 budget
gates and 2 peak detectors), the four carriers and the 24 DPD terms, whose
sizes are fixed. The engine at reduced size adds at least 290,000 cells (the
alignment at 232,670 and the capture, control and LUT builder jobs at about
19,000 each in synthesis) before the accumulator and the solver, so the top is
at least 2.57 million cells.

Icarus needs memory in proportion to the cells. The table gives two synthesized
job netlists run through `syn/pnr/reset_x.py` (300 clocks) on a loaded machine.

| Netlist | Cells | `iverilog` memory | `iverilog` time | `vvp` memory | `vvp` time |
|---|---|---|---|---|---|
| `coef_bank` | 7,314 | 115 MB | 3.2 s | 36 MB | 2.7 s |
| `comb_group_limit` | 18,901 | 227 MB | 6.3 s | 84 MB | 6.1 s |

About 9.7 kB per cell in `iverilog` and 4.2 kB in `vvp` put the smallest top
near 25 GB and 11 GB, past the 23 GB of the machine, so the reset check runs
on each job's netlist instead. Verilator reads the ASAP7 cell models with
their specify blocks ignored and simulates in two states, so it could run a
top-level test such as `dv/tests/smoke` on the netlist but cannot show that
reset clears every X. It was not tried on a top-level netlist.

## Known issues

| Issue | Reason |
|---|---|
| PAPR target missed: 8.85 dB against 7.5 dB at 0.01% CCDF | The one-branch NR test gave 8.85 dB in the eight-core CI run on commit b6e3d96, after the bound of 256 clocks on the saved budget. Two attempts on the present stages gave 7.97 and 7.95 dB with every carrier within its budget, and lower thresholds raise the PAPR. The budget gate's fast meter and hold, which fix the credit burst after a power drop, raise it to 8.15 dB on the same frame and settings (thresholds 7.9 dB, leak shift 14), with EVMs of 2.31, 2.01, 2.06 and 2.08%. A float study of reworked stages (test plan, section CFR study, `dv/nr/cfr_study.py`) found no candidate that reaches 7.5 dB within the budgets on the mixed plan: the present design at its best threshold gives 8.03 dB, a candidate with 128-sample pulses at the quarter-sample peak and raised-level admission 8.19 dB (with a PAPR that no longer rises at lower thresholds), and clip-and-filter with eight iterations 7.69 dB. Each carrier's own in-band cancellation error is the cost: every candidate needs 3.2 to 4.5% EVM for 7.5 dB. The candidate's review found one high and four medium open problems (P1 to P5 in the review table), so it is not built. Tests `test_nr_one_branch_cfr` and `test_nr_four_branch` stay in as expected failures. The other NR figures in this line were measured before the bound of 256 clocks on the saved budget, which the float study predicted would raise the PAPR within the budgets at leak shift 14 by 0.52 dB, and the RTL rose by 0.70 dB (8.15 to 8.85 dB). The gate also counts an admitted part in full in its in-flight energy while the part's samples already enter the bucket, and a carried charge for the last 34 clocks of its window, which lowers the room of both stages (review finding K8, left to the rework of the gate). |
| Budget gate after a power drop | The fast meter, the bucket hold of at most an eighth of the allowance and 256 clocks of budget, and the charge that stage 0 sends on beside each peak keep every carrier within its budget plus 0.3 points over each 0.5 ms slot for drops up to 20 dB at every leak shift from 8 to 16 except 11 (17 dB), in the worst case of *CFR cancellation*, section Limits after a power drop. That case assumes each admitted pulse costs its predicted energy. Overlapping pulses of neighbouring peaks and the cross term of two stages' pulses on one peak are measured only when they reach the bucket, and the stage tests measure a dense stream of peaks at leak shifts 10 and 14 only. The hardware does not limit the leak shift. In the float study the bound of 256 clocks raises the PAPR within the budgets by 0.52 dB at leak shift 14 (8.60 against 8.08 dB), and the NR tests were not run again after it. A stage 1 peak more than 16 clocks before stage 0's peak is decided without stage 0's charge. The worst case covers it with pulses that add in power but leaves out the partial overlap of a stage 1 peak 17 to 32 clocks earlier (review finding K6). The limit of budget plus 0.3 points after a 20 dB drop holds only for budgets up to 4.1% at leak shift 10 and 3.0% at 12, and at every budget at 14 (K7). |
| LUT node limit | A slot's LUTs follow the polynomial up to 12 nodes above the fit node (the node above the capture's peak node) and hold that node's entry above it. An entry above the fit node that passes the entry range is clamped in its own phase and counted in `ENG_BR_OUTCOME.CLAMPED`. One at or below the fit node refuses the slot only below the held node of its LUT, the node from which the table in service is clamped or held up to node 63, so a louder signal can be adapted to while its observation stays below `ENG_CLIP` (review findings M1 and L2). A table that has passed its first comparison and then meets a louder signal is not put on trial again, so a clipped capture of that signal rolls nothing back. The 12-node margin rests on the peak statistics of a noise-like signal and on the model loop. The coefficients carry the excess of the polynomial above the held node, and the following slots pull it back only as fast as the error of the clamped entries shows it, which was not measured. A held node is trusted as written, so a node word with a held node of 0 turns the clamp check off for that LUT. |
| Step limit rounding | `ENG_STEP_LIMIT` compares the damped step's energy through the diagonal of R, relative to Ex, with each term scaled by a power of two. A step therefore reads between a quarter of and once its diagonal energy, and the same correction can read up to 4 times larger at one drive than at another. In the drive sweep of `test_loop_step_limit_model.py` (peak nodes 30 to 60) it read 0.27 to 0.94 of it, and the reset value of 1/16 passed every sound step (at most 0.021) and refused every compressed observation (at least 0.094). Weighting each term by its scaled diagonal was not built (review finding D2). |
| Quarter-sample delay refused | A capture whose delay the alignment leaves 1/4 sample off, as it may when the true delay's fraction lies just above one half and the lower integer is chosen, gives a step of 0.19 to 0.22 and ends diverging at the reset `ENG_STEP_LIMIT`. With a fixed loop delay this repeats on every slot, so the branch does not adapt, and nothing counts the slots refused in a row. The limit in coefficient units refused such steps too (review finding D3). |
| Step limit on narrow carriers | The figures behind the reset value of `ENG_STEP_LIMIT` were measured on one 98.28 MHz carrier. With nearly collinear memory lags, as a narrow carrier gives, a sound step is made of large terms that cancel and can exceed the limit. Narrow carrier plans were not measured (review finding D4). |
| Louder signal on a deeply compressing PA | In `test_louder.py` the louder signal (captures at node 57 or more, PA saturation 0.72 of full scale) was adapted to three times in five slots, with one `OUTCOME_ERROR_GREW` rollback and one slot ending diverging, but the ACLR moved only from -31.5 to -32.6 dBc with the DAC peaking at node 90, because the PA's output never exceeds 0.72 of full scale and cannot follow the signal's peaks. In the model loop at the same louder gain and the reset `ENG_STEP_LIMIT`, the nominal loop PA accepted eight slots of eight from identity (steps of 0.0005 to 0.011) and moved the ACLR from -34.6 to -38.6 dBc. The PA at 0.72 of full scale accepted the first five and then ended three slots as diverging with LUT entries clamped at or below the fit node, with steps of 0.011 to 0.017, and reached -32.8 dBc from -31.8 dBc. Why the loop does not settle there was not investigated. |
| `OUTCOME_GAIN_CHANGED` not reachable at the top level | The protection gain leaves unity only after a trip, and the sequencer ends a slot on the trip first. |
| Accuracy bound at very high condition numbers | With no regularization an oversampled carrier's memory terms give condition numbers of 10^6 and more, where the bound of *Adaptation engine*, section Accuracy, says little. The top-level comparison also allows for the gain hold, because the coefficient window holds the coefficients after it. The reset basis fits an odd-order PA poorly, and `ENG_PIVOT` refuses the memory terms of a 38 MHz carrier without regularization. |
| Accumulator clock allowance at 1 to 5 terms | The specification allows `passes * (Nu + 40)` clocks. One pass of 1 to 5 terms takes `Nu + d + P + 37` clocks, with `d` the clocks from the request to the first sample and `P` the 3 to 14 clocks of its write-out, so it is over the allowance by `d + P - 3` at every `d` (16 to 27 clocks at the latest first sample). Every sum needs the last sample, and the basis generator, the lanes and the conversion take 37 clocks after it. These counts lie below the required sweep of 8 to 40, and from 6 to 40 terms the accumulation is within the allowance (`test_basis_accum_timing_sweep`). Test `test_basis_accum_timing_one_pass` stays in as an expected failure. |
| Alignment on narrow or widely spaced carriers | The eighth-sample search holds only for a reference whose RMS bandwidth about its centroid is at least 28 MHz (*Adaptation engine*, section Accuracy). On one carrier of 80 MHz it missed 36 of 384 delays by more than 1/8 sample, and one 20 MHz carrier is found up to 1.07 samples off or refused as ambiguous (`scripts/gen_align_taps.py --sweep`, `test_align_plans_rtl.py`). On a 100 MHz carrier at 170 MHz a delay of 12.875 is found 1/8 + 0.0009 sample off (`test_fractional_delay[offset-12-0.875]` in `test_align_tolerance.py`, expected failure). When the lower lag is found for a fraction just above one half, the delay is off by up to 1/4 sample. Dividing each phase's correlation by its own energy would help the narrow cases and is not built. Without a held delay (`ENG_BR_LAG`), carriers whose fringes lie within 4.5 samples of the correlation peak are refused as ambiguous at most delays, two 20 MHz carriers at -100 and +100 MHz at all but 2 of 3,456 delays of the sweep on nine seeds and at -200 and +200 MHz at every delay (review findings H1, H4 and H6). Such a branch adapts once software writes its held delay, because learning the delay from several refused slots whose candidates agree is not built. An ambiguous refusal is outcome 3 and rolls back a table on trial (H2), which on such a plan happens when software clears the held delay. A held delay set by a slot on one narrow carrier can be up to 1 1/4 samples off. A written held delay is not checked against the capture, and one a fringe off gives results a fringe off, which only `ENVELOPE` of `ENG_BR_DELAY` shows. |
| Sequencer and store corner cases | A build's commit is recognized because a slot commit never targets the current half. Build slots delay every requesting branch by one slot (review finding E4). A slot stops in clock `E + 1` at the latest and the scheduler answers in `E + 4`, so at the top level only a build slot can start late. An adaptation slot that starts late is tested only in the sequencer unit test, with a scheduler that answers in the boundary clock. |
| Scheduler limits | Decide strobes must be at least two clocks apart (an assertion checks it). The formal proof takes the scheduler alone, with its credits cut to free values, and covers the bounds that are never lowered with at most as many requesting branches as the bound, the case in which *Observation scheduler* promises the bound. It takes about 280 s of processor time, and on a machine with a load average of about 30 it did not finish within the 1,200 s limit of `make formal`. The sequencer's decide spacing that it assumes is a concurrent assertion in simulation only. A lowered bound serves overdue branches oldest first. "Within 5%" of a share is read as within 5 percentage points. |
| Capture unit details | A refused start and a read of a buffer that is not consuming are assertion failures and are not tested. `obs_data` is written in clocks where `obs_valid` is low (the capture is then refused). `ENG_CAP_HOLD` is read when a buffer is released, not at the start. The 2048 x 39 macros leave 14 of every 78 bits unused. |
| Whole-design timing not closed after placement | `make synth` times the whole design before placement only (ideal clock, no wire delays or fan-out buffering, slow corner). `make pnr` lays out units and sub-modules one at a time against port budgets and leaves out the parts listed under Place and route, so paths between units are not timed after placement. No top-level netlist simulation has been run, because the smallest top with every unit is at least 2.57 million cells, whose Icarus build needs about 25 GB (Place and route). |
| Area | The default build with the engine is 10.1 million cells plus 452 macros in synthesis, most of it in the 64 pulse generators, 32 budget gates, 16 carriers and 96 DPD terms, far past what the layout flow can route whole. The engine is about 1,010,000 cells, most in the accumulator (522,000) and alignment (333,000 with its envelope search, side-peak check and held delay, `make synth SYNTH_TOP=sdf_align SYNTH_KEEP=`). The coefficient bank could drop its write replica (7 macros per branch) if `sdf_ram_1r1w` brought out the macros' write mask. |
| Operator separation needs the interconnect | `pprot` separates the host from the operators, and the group assignment separates carriers, but APB4 carries no manager identity, so the SoC interconnect or MPU must keep each operator's software in its own window. |
| No APB time-out | A memory window that never answers would hang the transfer. The units behind the windows always answer. |
| Phase sync needs every branch | `NCO_SYNC` has no notion of absolute time, so after a soft reset or retune of one branch the phase relation is restored only by a sync of every branch, which steps the carrier's phase on the branches that kept it (review finding T4). A sync late in a flush (`s >= f - 9`) is not tested. |
| Mid-stream pulse length change | A `pulse_len` write mixes old and new merge windows for up to 38 clocks. Thresholds travel with the samples. |
| Reciprocal square root of the peak detector not checked exhaustively | No test of the repository checks the bounds that *CFR peak detection* gives for its reciprocal square root over every input. One exhaustive run of the model outside the repository gave results between 0.9697 and 1.0303 of the true value, within the stated 0.96 to 1.04. |
| Repeated code | `sdf_align_envelope` repeats the amplitude pipeline of `sdf_basis_gen` (square, root and clamp). The split accumulator, the Newton steps of the reciprocal and reciprocal square root, and the arming of the simulation checks are shared modules (`sdf_split_acc`, `sdf_fp_newton_update`, `sdf_fp_newton_finish`, `sdf_check_arm`). The layout wrapper `syn/pnr/sdf_pnr_ctrl.sv` repeats the wiring of the control testbench top `dv/tests/ctrl/sdf_ctrl_one_branch_tb.sv`. The top-level test of one-LSB CFR peaks repeats about 20 lines of the empty-peak test's stimulus and readout (`near_empty_peaks.py` and `cfr_near_empty_tests.py` against `empty_peaks.py` and `cfr_fix_tests.py`). |
| CI time on two cores | Pinned to two cores, `.ci/run` took 5,694 s (94.9 min) on commit cf3f002, over the 75-minute target after two rounds of cuts, and within the 120-minute limit of a run. It was not run again on commit 26daf06, whose `make test` needs 8,691 processor seconds against 8,583, so it is expected near 96 minutes. The coverage counters slow a simulation by about a third, simulations compiled at `-O1` run about 7% slower than at `-Os`, `test_drive.py` is one simulation of about 1,000 to 1,200 s, and the two- and three-branch sweep slots are built without C++ optimization. These are where the next cuts lie. |
| Layout jobs not finished | `make pnr` has run 7 of its 30 jobs clean (`obs_sched`, `comb_nco`, `cfr_alloc`, `comb_group_limit`, `cfr_nms`, `comb_phase` and `comb_halfband`). Two jobs stop in the hold repair of clock tree synthesis (RSZ-0060, buffer limit reached) for one cause: the minimum input delay of 50 ps is counted from an ideal clock, while the job's propagated clock reaches its registers and macros later, so every path from an input port to a register or macro pin misses hold by about the clock's insertion delay. `coef_bank` (64 macros on a 271 um die) found 1,370 hold violations, the worst -764 ps at the point RAMs' read addresses, which come combinationally from `lut_req`, and `align_peak` (17,087 cells) was left at -117 ps after 3,858 hold buffers on the registers that take its inputs directly. In a placed whole design the launching register's clock has the same kind of insertion delay, so the port budget, not the RTL, is what fails. With the input delays of `coef_bank` counted from a register's clock pin (`set_input_delay -reference_pin`) its worst hold slack was -269 ps after clock tree synthesis. A port budget that includes the launching clock's insertion delay, or a register on each such input, is needed and neither is built. `align_error` was stopped in detailed routing to free memory for a CI run and must be run again, `align_interp` was in the hold repair of clock tree synthesis with -148 ps left on its product registers, `dpd_term` at 30% utilization has not been laid out, and the remaining jobs were queued when this table was written. At 7 to 65 minutes a job on two cores of a loaded machine for the jobs run so far, and more for the larger ones, the set would take about 15 hours in two lanes, against the eight hours that the layout plan allows. |
