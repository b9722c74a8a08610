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
| Adaptation engine | Weighted scheduler with a deadline bound, double-buffered capture with checks, alignment with a held delay, up to 40 basis terms, FP32 Cholesky solver with step limit and gain hold, LUT builder |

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
| `make test` | Every cocotb test under `dv/tests` with assertions on, random initial state and coverage counters (`TEST_ARGS` passes options to pytest) |
| `make coverage` | Merges the coverage of the last `make test`, fails below 90% of lines or branches or on a cover point never hit |
| `make elab` | Yosys `read_slang`, failing on latches, loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the allocator, coefficient bank, scheduler and sequencer |
| `make mutants` | Planted test bugs of `dv/mutants/mutants.tsv` and their equivalence proofs |
| `make synth` | ASAP7 synthesis and timing before placement, each unique module once (outside CI) |
| `make netlist-sim` | Bit-true top-level test on the synthesized netlist of the reduced one-branch top (outside CI) |
| `make pnr` | OpenROAD layout of every job of `syn/pnr/jobs.tsv` at both corners, with a netlist simulation from X through reset (outside CI) |
| `make cfr-study` | One part of the CFR study in the float model (outside CI) |

A test that fails for a known issue is a strict expected failure. `.ci/run`
must finish within 75 minutes on two cores (`taskset -c 0,1 bash .ci/run`).

## Measured results

| Figure | Target | Measured | Make target, commit |
|---|---|---|---|
| Latency, handshake to DAC (pending rerun) | fixed, equal on all branches | 201 clocks | `make test` (`top_latency`) |
| Passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test` (`test_combiner_spectrum.py`) |
| Image rejection, worst of 70 | 76 dB | 77.7 dB | `make test` (`test_combiner_spectrum.py`) |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test` (`test_combiner_spectrum.py`) |
| PAPR at 0.01% CCDF, NR frame, one branch (pending rerun) | 7.5 dB | 8.85 dB, missed | `make test` (`test_nr_one_branch.py`), b6e3d96 |
| Carrier EVM on the same frame | budget plus 0.3 points | every carrier within | `make test` (`test_nr_one_branch.py`), b6e3d96 |
| Top level against the model | bit-true | no mismatch | `make test` (`top_bittrue`) |
| Refused APB accesses | `PSLVERR`, nothing changed | all refused | `make test` (`test_top_isolation.py`) |
| Solver and accumulator against the model | bit-true | no mismatch, 1 to 40 terms | `make test` (`test_solver.py`, `test_basis_accum.py`) |
| Solve against lstsq, error over bound | at most 1 | at most 0.125 unit, 0.014 top level | `make test` (`test_solver.py`, `test_loop_sweep.py`) |
| ACLR after ten adaptations, every branch | 20 dB lower | passed, figures not recorded | `make test` (`test_drive.py`), cf3f002 |
| The same in the model loop | 20 dB lower | 21.3 to 24.6 dB lower | `make test` (`test_loop_drive_model.py`) |
| One slot, 24 terms, 8,192 samples | 147,456 clocks | 115,385 clocks | `make test` (`test_loop_slot_time.py`) |
| Scheduling, every branch requesting | bound met, shares within 5% | met | `make test` (`test_sched_*.py`) |
| Allocator, bank, scheduler bound, capture, record and grant proofs | proved | all six proved | `make formal` |
| Phase of one carrier on four branches after `NCO_SYNC` | equal | identical from access clock 198 | `make test` (`test_nco_sync.py`) |
| Fault containment on one branch | others bit-identical | identical | `make test` (`test_contain_*.py`) |
| Mutants killed or proved equivalent | all, at most two waived | 37 killed, 6 equivalent, none waived | `make mutants`, 26daf06 |
| Coverage of `rtl/` | 90% lines and branches, every cover point | 97.5%, 96.2%, 113 of 114 bins (one unreachable) | `make coverage`, 26daf06 |
| Synthesis, whole design, slow corner | 368.64 MHz | +509 ps slack, 10.1 million cells, 452 macros | `make synth` |
| CI time, eight cores (pending rerun) | about 30 min | 1,966 s | `bash .ci/run`, 26daf06 |
| CI time, two cores (pending rerun) | 75 min | 5,694 s, missed | `taskset -c 0,1 bash .ci/run`, cf3f002 |
| Processor time of lint, test, elab and mutants | about 6,000 s | 8,691 s for `make test` alone, missed | `make test` (`build/sim/times.log`), 26daf06 |

The NR figures come from 8 symbols of plan `mixed` (*Verification plan*,
section Test signals) with thresholds of 7.9 dB, pulse length 8, leak shift
14 and a stage 0 share of 0.8. The whole-design synthesis predates later
changes to the alignment, LUT builder and budget gate, and the changed
modules synthesized alone all show positive slack.

## Place and route

`make pnr` lays out the design in jobs of at most about 30,000 cells listed
in `syn/pnr/jobs.tsv`, with units sized by `sdf_pkg::cfg_t` at reduced sizes.
Every job is timed at both corners against port delays of 20% of the period,
and its routed netlist is simulated from X through reset. `make pnr-job
JOB=<name>` runs one job.

Every row is pending and gives the state in main until today's runs replace
it. Slacks are in ps, and "clean" means no DRC violation or unrouted net.

| Job | Module | Cells | WC setup / hold | BC setup / hold | State | Time | Commit |
|---|---|---|---|---|---|---|---|
| `obs_sched` | `sdf_obs_sched` | 2,027 | +1647 / +12 | +2051 / +26 | clean | 32 min | 5fa2320 |
| `cfr_alloc` | `sdf_cfr_alloc` | 764 | +1328 / +10 | +1790 / +29 | clean | 7 min | 5fa2320 |
| `comb_group_limit` | `sdf_comb_group_limit` | 18,783 | +312 / +21 | +1321 / +21 | clean | 65 min | 97f8147 |
| `comb_nco` | `sdf_comb_nco` | 1,205 | +1881 / +0 | +2045 / +24 | clean | 7 min | 8d041c7 |
| `comb_halfband` | `sdf_pnr_comb_fir` | 7,585 | +994 / +13 | +1642 / +19 | clean | 29 min | 8d041c7 |
| `comb_phase` | `sdf_pnr_comb_fir` | 5,856 | +1249 / +9 | +1758 / +26 | clean | 29 min | 8d041c7 |
| `cfr_nms` | `sdf_cfr_nms` | 6,335 | +1556 / +16 | +1902 / +21 | clean | 42 min | 8d041c7 |
| `align_peak` | `sdf_align_peak` | 17,087 | | | failed in hold repair, -117 ps | | 8d041c7 |
| `coef_bank` | `sdf_coef_bank` | 7,378 | | | failed in clock tree synthesis | | |
| `dpd_term` | `sdf_dpd_term` | 10,921 | | | stopped in detailed routing | | |
| `align_error` | `sdf_align_error` | | | | stopped, to be run again | | |
| `align_interp` | `sdf_align_interp` | | | | hold repair, -148 ps left | | |
| `power_protect`, `ctrl`, `lut_builder`, `capture`, `cfr_interp`, `cfr_peak_local`, `cfr_excess`, `align_gain` | | 17,320 to 49,796 | | | not yet run | | |
| `cfr_cpg`, `cfr_budget`, `cfr_upconvert`, `align_lane`, `mac_lane`, `basis_accum`, `solver`, `dpd_actuator`, `cfr_peak_detect`, `align` | | | | | not yet run | | |

Cell counts of jobs not laid out are from synthesis.

## Known issues

| Issue | Reason |
|---|---|
| PAPR target missed (8.85 dB against 7.5 dB) | Each carrier's in-band cancellation error is the cost. The float study needs 3.2 to 4.5% EVM for 7.5 dB on plan `mixed`, and the gate counts in-flight parts twice (review K8). |
| Budget gate after a power drop | Budget plus 0.3 points is shown by test at leak shifts 10 and 14 only, holds after 20 dB only up to 4.1% (leak 10) and 3.0% (leak 12), and the 256-clock bound costs 0.52 dB PAPR. |
| LUT node limit | A table past its trial is not put on trial again for a louder signal, so its clipped capture rolls nothing back. The 12-node margin rests on model runs, and a held node of 0 disables the clamp check. |
| Step limit rounding | Power-of-two scaling lets one correction read up to 4 times larger at one drive than another. Weighting each term by its scaled diagonal is not built (review D2). |
| Quarter-sample delay refused | Outside the conditions of the alignment tolerances a delay can still be left 1/4 sample off, and its step of 0.19 to 0.22 is refused on every slot, with nothing counting the refusals (review D3). |
| Step limit on narrow carriers | The reset limit was measured on one 98.28 MHz carrier. Narrow carriers with collinear lags were not measured (review D4). |
| Louder signal on a deeply compressing PA | `test_louder.py` improved the ACLR only from -31.5 to -32.6 dBc, because the PA saturating at 0.72 of full scale cannot follow the peaks. Why the loop does not settle there was not investigated. |
| `OUTCOME_GAIN_CHANGED` not reachable at the top level | The protection gain leaves unity only after a trip, which ends the slot first. |
| Accuracy bound at high condition numbers | Without regularization an oversampled carrier gives condition numbers of 10^6 and more, where the bound of *Adaptation engine*, section Accuracy, says little. |
| Accumulator time at 1 to 5 terms | One pass exceeds the allowance by `d + P - 3` clocks. This lies below the required 8 to 40 terms, and `test_basis_accum_timing_one_pass` is an expected failure. |
| Alignment on narrow or widely spaced carriers | Below 28 MHz RMS bandwidth the eighth-sample search can miss, and fringe-spaced pairs are refused as ambiguous until software writes a held delay. `test_fractional_delay[offset-12-0.875]` is an expected failure. |
| Sequencer corner cases | An adaptation slot that starts late is tested only in the sequencer unit test, because at the top level only a build slot can start late. |
| Scheduler limits | Decides must be two clocks apart, checked in simulation only. The proof covers bounds that are never lowered, and at a load average of about 30 it did not finish within the 1,200 s limit of `make formal`. |
| Capture unit details | A refused start and a read of a buffer not consuming are assertion failures and are not tested. The 2048 x 39 macros leave 14 of 78 bits unused. |
| Whole-design timing not closed after placement | Synthesis times the design before placement only, and layout times units alone against port budgets. The reduced top's netlist build stopped at Verilator's 10 GB cap (*Verification plan*, section Netlist simulation). |
| Area | 10.1 million cells and 452 macros, mostly CFR pulse generators, budget gates, carriers and DPD terms. The coefficient bank could drop 7 macros per branch if `sdf_ram_1r1w` brought out the write mask. |
| Operator separation needs the interconnect | APB4 carries no manager identity, so the SoC interconnect or MPU must keep each operator's software in its own window. |
| No APB time-out | A window that never answered would hang the transfer. The units behind the windows always answer. |
| Phase sync needs every branch | After a soft reset of one branch only a sync of every branch restores the phase relation, stepping the others (review T4). A sync late in a flush is not tested. |
| Mid-stream pulse length change | A `pulse_len` write mixes old and new merge windows for up to 38 clocks. |
| Reciprocal square root not checked exhaustively | No test checks the bounds of *CFR peak detection* over every input. A run outside the repository stayed within them. |
| Repeated code | `sdf_align_envelope` repeats the amplitude pipeline of `sdf_basis_gen`, `syn/pnr/sdf_pnr_ctrl.sv` repeats a testbench top's wiring, and two CFR top-level tests share about 20 lines. |
| CI time on two cores (pending rerun) | 5,694 s on cf3f002, over 75 minutes. Coverage counters, `-O1` builds, `test_drive.py` and the unoptimized sweep builds are where the next cuts lie. |
| Layout jobs not finished | 7 of 30 jobs are clean. `coef_bank` and `align_peak` failed hold repair with port delays counted from an ideal clock. `port_latency.tcl` now launches them from the clock tree, not yet rerun. |
