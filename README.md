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
                 |  group limit     EVM budget gate           bank swap                       |
                 +-------------------------------------------------------------------------------+
APB4 -> sdf_ctrl (host window, two operator windows, counters, interrupts)
obs ADC, switch select -> adaptation engine (not built yet)
```

## Features

| Unit | What it does |
|---|---|
| Carrier combiner | Rate-locked AXI4-Stream input at 122.88 Msps, real gain, half-band 2x and polyphase 3x interpolation, 32-bit NCO and mixer, per-carrier power meter, composite and group-0 sums, per-group power limit |
| CFR peak detector | 4x interpolated peak search, threshold, merge within one pulse length, excess and split between operator groups |
| CFR stage | Eight pulse generators per stage with guaranteed shares per operator group, per-carrier pulses from programmable tables, leaky-bucket EVM budget gate that also counts the earlier stage's cancellation, upconversion and subtraction |
| DPD actuator | Twelve branch terms with memory and envelope lags from 0 to 3, 64-entry interpolated LUTs of 18-bit complex entries, two samples per clock, bypass after reset |
| Coefficient bank | Active and shadow banks, atomic swap on a clock boundary with a rollback copy in SRAM, rollback to the previous table or to bypass |
| Power monitor | Windowed mean and peak power, trip with a programmed ramp-down contained to the branch |
| Control | APB4 register file with host and per-operator windows, sticky status, event counters, per-branch interrupts and soft reset |

The register map is in `sw/sdf_regs.h` for software and in the Interface
specification for hardware. The documents in `doc/` are the Interface
specification, one specification per unit (Carrier combiner, CFR peak
detection, CFR cancellation, DPD and PA protection), the Adaptation engine
rules, the Design review and the Verification plan.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rtl/sdf.f` listing the whole design in compile order |
| `dv/` | cocotb tests (`dv/tests`), reference model (`dv/model`), drivers (`dv/tb`), NR signal tools (`dv/nr`), mutant table (`dv/mutants`) |
| `doc/` | Interface specification, unit specifications, design review, verification plan |
| `syn/` | Lint waivers, synthesis and timing scripts, SDC, the one-branch build |
| `scripts/` | Coefficient table generator and mutation tooling |
| `sw/` | C register header |

## Build and test

The test command is `bash .ci/run`. It installs the Python packages it needs
and runs the targets below, then prints one line `N passed, N failed`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four-branch and one-branch builds |
| `make test` | Every cocotb test under `dv/tests` on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make synth` | ASAP7 synthesis and static timing of the one-branch build (outside CI) |

Every target runs from the repository root, prints its progress and stops
with an error when a check fails or cannot run. Scratch files, logs and
netlists go to `build/`, which is not committed. `make test` runs half the
cores as pytest-xdist workers. Set `TEST_ARGS` to pass options to pytest, for
example `TEST_ARGS="-k combiner"`. `make synth SYNTH_TOP=sdf_carrier
SYNTH_KEEP=` synthesizes one module on its own in minutes.

Verilator waivers sit next to their line with the reason. Two rules are waived
for whole files in `syn/lint.vlt` (unused package constants, and the reset
synchronizer's last stage, which is the block's asynchronous reset). One slang
warning, a `unique case` with a `default` branch, is off for the whole build,
with the reason in the Makefile.

`make synth` reads `rtl/sdf.f` with the behavioral RAM models replaced by the
synthesis wrappers in `syn/ram_asap7.f`, which tile every array over 4,096 bits
from the platform's `fakeram7` and `fakeregfile` macros. It maps to the RVT
cells of the slow corner and times with OpenSTA from `syn/constraints.sdc`
before placement: ideal clock, wire delays not modelled, input and output
delays of 20% of the period with separate minimum delays, and the reset input
as a false path because it is an unbuffered net before placement.

The mutant table `dv/mutants/mutants.tsv` holds deliberate test bugs. Each
row is a one-line fault that `scripts/mutants_run.py` plants in a copy of the
tree under `build/mutants/` to check that the named test catches it. The
product RTL never contains them. Rows are drawn per unit with
`scripts/mutants_draw.py` (lines picked with `shuf`, half in control logic,
faults from a fixed operator list) once the unit's own tests pass, and are
only ever added.

## Measured results

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Latency, accepting handshake to DAC | fixed, equal on all branches | 201 clocks in every configuration tried, all branches | `make test`, `dv/tests/top_latency` |
| Half-band and 3x passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| Interpolation image rejection, worst of 70 images | 76 dB | 77.7 dB | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test`, `dv/tests/combiner/test_combiner_spectrum.py` |
| PAPR at 0.01% CCDF, NR-like frame, one branch | 7.5 dB (raw composite 9.55 dB) | 7.95 dB, missed | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Carrier EVM on the same frame | budget 2.5% plus 0.3 points | 2.35, 2.06, 2.18, 2.22% | `make test`, `dv/tests/top_nr/test_nr_one_branch.py` |
| Top-level bit-true comparison with the reference model | every stage, every branch | no mismatch | `make test`, `dv/tests/top_bittrue` |
| Mutants killed | 30 of 30, at most two waived | 24 killed, 6 survived | `make mutants` |
| CI run time on 8 cores | about ten minutes | 1,239 s (61 checks passed, 2 known-issue tests and 6 known survivors listed) | `bash .ci/run` |

The PAPR and EVM figures come from 8 OFDM symbols (210,816 samples, about 21
samples beyond the 0.01% point) of the plan `mixed` in `dv/cases/nr_frames.json`
(100, 20, 50 and 100 MHz carriers, two per operator group) with both stage
thresholds at 7.9 dB over the composite RMS, pulse length 8, leak shift 14 and
a stage 0 share of 0.8. The settings search is tabulated in the test plan.

Synthesis at the slow ASAP7 corner, 368.64 MHz, before placement, one module
at a time (`make synth SYNTH_TOP=<module> SYNTH_KEEP=`):

| Module | Cells | Worst setup slack |
|---|---|---|
| `sdf_carrier` | 76,643 | +683 ps |
| `sdf_cfr_peak_detect` | 103,484 | +888 ps |
| `sdf_cfr_cpg` | 38,767 | +1,028 ps |
| `sdf_cfr_budget` | 42,434 | +455 ps |
| `sdf_dpd_actuator` | 276,961 | +792 ps |
| `sdf_coef_bank` | 655,380 | +1,509 ps |
| `sdf_power_protect` | 18,114 | +1,169 ps |
| `sdf_ctrl` | 32,785 | +1,728 ps |

Memory list of the one-branch build, from the memory step of `make synth`:

| Instance | Size | Macros |
|---|---|---|
| `u_coef_bank.g_copy[0..1].u_ram` (rollback copy) | 2 x 64 x 216 bits | 1 `fakeram7_64x256` each |
| `g_cfr[0..1].u_stage.u_delay_peak.u_ram` | 2 x 38 x 680 bits | 11 `fakeregfile_64x64` each |
| `g_cfr[0..1].u_stage.u_delay_phase.u_ram` | 2 x 30 x 680 bits | 11 `fakeregfile_64x64` each |

The synthesis of the whole one-branch build did not finish within the time
available, so no whole-design cell count or slack is given.

## Known issues

| Issue | Reason |
|---|---|
| PAPR target missed: 7.95 dB against 7.5 dB at 0.01% CCDF | Two attempts were made: all-or-nothing admission gave 7.97 dB and admission of the largest power-of-two fraction that fits gave 7.95 dB, with every carrier within its budget. With the gate opened, 7.5 dB needs about 3.6% EVM on the widest carrier with the present pulses, so the budgets, which take precedence, cannot also meet it. Tests `test_nr_one_branch_cfr` and `test_nr_four_branch` stay in and run as expected failures. |
| Credit burst after a power drop | A carrier with no cancellation for a long time stores unused allowance in its leaky bucket and spends it after a power drop of 10 dB. A model run gave 3.4% EVM over 0.5 ms against the 2.8% limit. No test covers it yet. |
| Next-stage split of a partly refused peak | When group 0 is at its limit in stage 1, stage 2 splits the residual again and charges part of it to group 1. |
| Whole-design timing not closed | Only module-level synthesis has been timed, before placement and without wire delays or fan-out buffering. `make synth` of the whole one-branch build takes well over an hour. `make pnr` does not exist yet. |
| Area | The default build is several million cells (about 655,000 per coefficient bank and over 100,000 per peak detector), far past what the layout flow can route whole. |
| CI takes about 21 minutes | The four-branch bit-true tests and the mutant builds dominate. On a 2-core machine the run takes several times longer. |
| Adaptation engine not built | Scheduler, capture, alignment, accumulator, solver and LUT builder do not exist. `obs_sw_sel` and `obs_sw_strobe` stay at zero and `obs_data` and `obs_valid` are ignored. The rules settled for the engine are in Adaptation engine rules. |
| Per-operator register isolation relies on the address map | `pprot` is ignored, so separating host and operator software depends on the system interconnect. |
| No APB time-out | A memory window that never answers would hang the transfer. The units behind the windows always answer. |
| Coverage and formal targets absent | `make coverage` and `make formal` join CI once every unit runs at the top level. The allocator and swap invariants are concurrent assertions in simulation only. |
| Branch phase alignment | NCO phases start at the release of each branch's reset, and software cannot align the phases of two branches. |
| Mid-stream pulse length change | A `pulse_len` write mixes old and new merge windows for up to 38 clocks. Thresholds travel with the samples. |
| Six of 30 mutants survive | m014, m015, m016 and m018 sit in the register file's tie-offs for absent branches, m019 in the peak detector's clear gating and m029 in a cast of the budget gate's allowance product. Each looks equivalent by reading, with the reason in `dv/mutants/known_survivors.tsv`, but none has been proved equivalent with eqy or mcy and no new test kills them. |
