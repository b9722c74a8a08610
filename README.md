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
| Carrier combiner | AXI4-Stream input at 122.88 Msps, gain, 2x and 3x interpolation, 32-bit NCO with phase sync, power meters, group power limit |
| CFR | Two stages of 4x interpolated peak search and eight pulse generators, shares per operator group, EVM budget gate per carrier |
| DPD and protection | Twelve LUT terms with lags 0 to 3, atomic bank swap with rollback, mean and peak power trip with ramp-down |
| Control | APB4 registers with host and operator windows, `pprot` checks, counters, interrupts, soft reset per branch |
| Adaptation engine | Weighted scheduler with a deadline bound, double-buffered capture, alignment with a held delay and a delay probe, up to 40 basis terms, FP32 Cholesky solver, LUT builder |

The register map is in `sw/sdf_regs.h` and in the *Interface specification*.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rtl/sdf.f` for the whole design and one `.f` list per unit group |
| `dv/` | cocotb tests, test inputs written by the project, reference model, testbench models, NR tools and the CFR study, formal proofs, mutants |
| `doc/` | Specifications, design review, verification plan, implementation, known issues |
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
The budget gate's tests at leak shifts 8 and 10 and beside a faint carrier
add about 100 s of simulation processor time. Shorter scheduler slots, the
idle-engine test's shared record and one settled window at leak shift 11
give back about 55 s, so the rest is not paid for. The figures of 544026c
were measured on another machine than the earlier ones and are not
compared with them.

## Measured results

| Figure | Target | Measured | Make target, commit |
|---|---|---|---|
| Latency, handshake to DAC | fixed, equal on all branches | 202 clocks on every branch | `make test` (`top_latency`), ff05b07 |
| Passband ripple, +-49 MHz | 0.02 dB | 0.0129 dB | `make test` (`test_combiner_spectrum.py`) |
| Image rejection, worst of 70 | 76 dB | 77.7 dB | `make test` (`test_combiner_spectrum.py`) |
| NCO and mixer SFDR | 90 dBc | 95.6 dBc | `make test` (`test_combiner_spectrum.py`) |
| PAPR at 0.01% CCDF, NR frame, one branch | 7.5 dB | 8.35 dB, missed | `make test` (`test_nr_one_branch.py`), 7926ea8 |
| Carrier EVM on the same frame | 2.8% | 1.64% to 1.99% | `make test` (`test_nr_one_branch.py`), 7926ea8 |
| PAPR within the budgets, plan `mixed`, 40 symbols | 7.5 dB | 8.23 dB, missed | `make cfr-study CFR_STUDY_PART=sweep`, 7926ea8 |
| PAPR rise as both thresholds fall from 8.2 to 6.6 dB | at most 0.1 dB | 1.02 dB, missed | `make cfr-study CFR_STUDY_PART=sweep`, 7926ea8 |
| Steady traffic on four adjacent carriers, leak shifts 8, 10, 11, 13 and 14, and beside a faint carrier (rms 20 at 2.5%, rms 50 at 1%) | gate keeps admitting, budget plus 0.3 points | 410 to 533 parts admitted by both stages in the checked 60,000 clocks, 142 and 212 then 157 and 208 beside the faint carrier, some carrier without room in at most 2.8% of the clocks, EVM 0.39% to 1.21% | `make test` (`test_cfr_adjacent.py`), 7926ea8 |
| In-band EVM, plan `adjacent`, budgets 5% and 1% both ways round | budget plus 0.3 points | every carrier within (0.89% to 1.26%) | `make test` (`test_nr_model.py`), 7926ea8 |
| Top level against the model | bit-true | no mismatch | `make test` (`top_bittrue`) |
| Refused APB accesses | `PSLVERR`, nothing changed | all refused | `make test` (`test_top_isolation.py`) |
| Solver and accumulator against the model | bit-true | no mismatch, 1 to 40 terms | `make test` (`test_solver.py`, `test_basis_accum.py`) |
| Solve against lstsq, error over bound | at most 1 | at most 0.125 unit, 0.014 top level | `make test` (`test_solver.py`, `test_loop_sweep.py`) |
| ACLR after ten adaptations, every branch | 20 dB lower | 30.3, 33.9, 25.9 and 26.5 dB lower, branch 1 through a delay probe | `make test` (`test_drive.py`), d753788 |
| ACLR of branch 0 after an extra carrier at full drive | 20 dB below identity | 12.3 dB, missed (actuator range, *Known issues*) | `make test` (`test_drive.py`), d753788 |
| The same in the model loop | 20 dB lower | 21.3 to 24.6 dB lower | `make test` (`test_loop_drive_model.py`) |
| One slot, 24 terms, 8,192 samples | 147,456 clocks | 115,385 clocks | `make test` (`test_loop_slot_time.py`) |
| Scheduling, every branch requesting | bound met, shares within 5% | met | `make test` (`test_sched_*.py`) |
| Allocator, bank, scheduler bound, capture, record and grant proofs | proved | all six proved | `make formal` |
| Phase of one carrier on four branches after `NCO_SYNC` | equal | identical from access clock 199 | `make test` (`test_nco_sync.py`) |
| Fault containment on one branch | others bit-identical | identical | `make test` (`test_contain_*.py`) |
| Mutants killed or proved equivalent | all, at most two waived | 37 killed, 5 equivalent, m029 waived | `make mutants`, 8abe3fe |
| Coverage of `rtl/` | 90% lines and branches, every cover point | 97.7%, 96.2%, 113 of 114 bins (one unreachable) | `make coverage`, 8abe3fe |
| Synthesis, whole design, slow corner | 368.64 MHz | met, worst setup slack +138 ps; 12.09 million cells, 486 macros | `make synth`, e70c4b7 |
| Synthesized netlist, reduced top | bit-true top-level test | `dpd_path` bit-true over 68,254 clocks | `make netlist-sim`, 4826608 |
| CI time, eight cores | about 30 min | 1,291 s, 534 passed, 0 failed, beside a layout job on two cores | `bash .ci/run`, 8abe3fe |
| CI time, two cores | 75 min | 2,633 s, 534 passed, 0 failed, other cores idle; not repeated on 8abe3fe | `taskset -c 0,1 bash .ci/run`, 544026c |
| Processor time of the simulations of `make test` | about 6,000 s | 4,253 s, builds 1,265 s of it | `make test` (`build/sim/times.log`), 544026c |

The NR figures come from 8 symbols of plan `mixed` (*Verification plan*,
section Test signals) with thresholds of 8.2 dB, pulse length 8, leak shift
14 and a stage 0 share of 0.8.

### Synthesis

`make synth` of the whole design on e70c4b7 gives 12.09 million cells and
486 macros and meets 368.64 MHz at the slow corner, with +138 ps in the
second CFR stage. The budget gates are mapped inside their stage
(*Implementation*, section Synthesis).

### Place and route

`make pnr` lays out the 37 jobs of `syn/pnr/jobs.tsv`, units past 40,000
cells in reduced forms or unit by unit, and fails unless every job is
clean. It runs the jobs side by side only while the memory reserved for
them fits in the machine, and each job's flow as a make of its own. After
clock tree synthesis a job's port delays are given with `-reference_pin`
at the register clock pin that its own tree reaches first. `make pnr` does
not pass yet. The two budget gate jobs, which hold the last RTL change, are
clean on c027d9b (worst setup +135 ps, worst hold +22 ps), and the other
clean jobs are listed with their trees in *Implementation*, section Place
and route. `coef_bank` misses hold at the fast corner by
15 ps, `basis_accum` does not fit in 24 GB, several large jobs and the
parents have no routed run (*Known issues*). No ECO was made, so no ECO or
metal-change scripts exist.

## Known issues

The open issues and their reasons are listed in *Known issues*.
