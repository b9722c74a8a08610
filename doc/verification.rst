Verification plan
=================

Silkeborg-DFE is verified in cocotb on Verilator in three layers: a
testbench per unit, top-level tests that compare every stage of every
branch bit for bit with the reference model, and system tests that drive
the top level as the radio unit does, with NR-like carriers on the
AXI4-Stream inputs, settings over APB and measurements on the DAC samples.
SymbiYosys proofs cover the properties that simulation cannot exhaust.

Every simulation is built with assertions on and starts from random
register and memory contents (``--x-initial unique`` with
``+verilator+rand+reset+2``). Seeds are fixed. Expected values come from
the unit documents, the reference model or an independent computation in
``dv/nr``, never from the design.

Reference model
---------------

The reference model in ``dv/model`` is written from the unit documents and
the Interface specification, and it is the only model in the testbench.
Each behaviour is modelled once, so the unit testbenches and the top-level
tests follow one change of a document.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Module
     - Contents
     - Used by
   * - ``combiner``
     - Gain, interpolation, NCO and phase sync, mixer, sums, energy and
       group limit, as a frame form (``combine()``) and a clock form
       (``CombinerModel``).
     - top level, ``dv/tests/combiner``
   * - ``cfr_peak``
     - Interpolation, candidates, merge, excess and group split.
     - top level, ``dv/tests/cfr_peak``, ``dv/tests/cfr``
   * - ``cfr_cancel``
     - Allocator, generators, budget gate with the carried charge,
       upconversion and subtraction.
     - top level, ``dv/tests/cfr``
   * - ``dpd``
     - Actuator, coefficient bank, power monitor and protection.
     - top level, ``dv/tests/dpd``
   * - ``engine``, ``sched``
     - Alignment, accumulator, solver, LUT builder and scheduler.
     - top level, ``dv/tests/engine``
   * - ``branch``
     - The chain from the combiner bus to the DAC and its latencies.
     - top level
   * - ``sincos``, ``fixed``, ``config``, ``signals``
     - Sine and cosine, rounding and saturation, register reset values, and
       NR-like carriers.
     - every user

The clock form of the combiner repeats the frame form's arithmetic on
Python integers for speed. ``test_combiner_model_forms.py`` checks without a
simulator that both forms agree. A unit testbench keeps only a clock-level
adapter that packs the ports, aligns the model to the pipeline and
compares.

Running the tests
-----------------

Run every command from the repository root. Each simulator is built on
first use in ``build/sim/<top>-<digest>``, and test files that share a build
wait for each other. ``make test`` runs one worker per core and starts the
long tests first (``LONG_TESTS`` in ``dv/common/sim.py``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Scope
     - Command
   * - Every test
     - ``make test``
   * - One folder or test
     - ``make test TEST_ARGS=dv/tests/combiner`` or
       ``TEST_ARGS="-k name"``
   * - NR signal library (no simulator)
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_nr/test_nr_library.py``
   * - PAPR and EVM, one branch
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_nr/test_nr_one_branch.py``
   * - Corner cases, resets and APB
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_corner``

Add ``-s`` to see the progress and the measured figures. The NR tests take
their CFR settings from ``SDF_NR_THRESHOLDS`` (two levels in dB over the
composite RMS), ``SDF_NR_LEAK``, ``SDF_NR_SHARE``, ``SDF_NR_PULSE_LEN``,
``SDF_NR_BUDGET`` and ``SDF_NR_SYMBOLS`` when these are set, and
``SDF_NR_DUMP`` keeps the DAC samples.

The top-level builds make only the top module's signals visible to cocotb,
because every visible internal signal keeps Verilator from optimizing. A
test that reads an internal signal passes ``hierarchy=True`` to ``run()``
and gets a build of its own. The unit benches of ``BENCH_SIGNALS`` in
``dv/common/sim.py`` show their own signals, the internal signals listed
there for their tests and the variables of the packages with functions,
whose coverage points Verilator drops when they are hidden. A test that
reads another internal signal of such a bench must add it to that list. Every build compiles its C++ at ``-O1``
(``CXX_OPT``), which costs far less compile time than ``-Os`` for about the
same run time. ``make mutants`` sets ``SDF_CXX_OPT`` to ``-O0`` instead,
because every mutant builds its bench once for a run of a few seconds. The
top levels compile with one job for every two cores of the run. Every build
and simulation adds its wall and processor time to ``build/sim/times.log``.

Coverage
~~~~~~~~

Every build of ``make test`` counts lines, branches and cover points
(``--coverage-line`` and ``--coverage-user``), and every simulation writes
its own data file to ``build/flow/coverage/data``. ``make coverage`` merges
them and fails when the lines or the branches of ``rtl/`` reach less than
90%, when a simulation wrote no data or an RTL file is in no build, or when
a cover point is never hit and not listed in
``dv/coverage/known_misses.txt``. Set ``COVERAGE=0`` to leave the counters
out. Exclusions are listed with their reasons in
``dv/coverage/exclusions.txt``: code inside ```ifndef SYNTHESIS`` and the
``seed_table`` function of ``sdf_rsqrt``, which runs only at elaboration.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netlist-sim`` runs a bit-true top-level test on the synthesized
netlist of ``sdf_top_reduced`` (``syn/sdf_top_reduced.sv``), which is
``sdf_top`` at ``sdf_pnr_pkg::CFG_REDUCED``: one branch, 8 basis terms,
1,024-sample captures and 2 MAC lanes. It is the smallest top that contains
every unit, about 3.3 million cells, and the target runs outside CI.

The target first synthesizes the top with ``syn/synth.py`` into
``build/flow/netlist/synth``, one netlist per kept module. A setup miss is
reported there but does not stop the target (``--netlists-only``).
``syn/netlist/cell_models.py`` then writes a Verilog model of every RVT cell
from the ``function``, ``ff`` and ``latch`` groups of the slow-corner Liberty
files into ``build/flow/netlist/cells.v``, and ``syn/netlist/check_cells.tcl``
proves each model equal to Yosys' own reading of the same cell over eight
clocks from a zero state. The clock-gating cells are described only by a
``statetable`` and get no model, so a netlist that uses one fails to build.
Each kept module below the top is verilated alone as a library
(``--lib-create``) from the cell models, the macro models of
``syn/pnr/sim/fake_macros.v``, its own netlist and the wrappers of its kept
children, and compiled in a second step, children first. The top's netlist is
then built with the wrappers of its children and linked with every library.
This is the block structure of Verilator's ``--hierarchical``, whose own first
pass reads and links the whole netlist and needed more than 10 GB. Every
build and the simulation are limited to ``NETLIST_MEMORY`` GB of address
space (8 by default), and a block is built again only when its netlist, its
children or the options change. With ``--inline``,
``syn/netlist/netlist_sim.py`` first merges the cell models into each module
netlist in Yosys (``syn/netlist/inline_cells.tcl``). The test is ``dpd_path`` of
``dv/tests/top_bittrue/bittrue_tests.py``, which drives only the top's ports
and compares the DAC output with the reference model. Set ``NETLIST_TESTS``
to run other tests of that file.

``--netlist-modules "<module> ..."`` puts the netlists of the named kept
modules, each with every kept module below it, into the RTL of
``sdf_top_reduced`` and runs the same test. A variant of a parameterized
module (``sdf_cfr_stage_0``, ``sdf_cfr_budget_1``) has no RTL module of its
own and can only come in with its parent.

A layout job's routed netlist can also be run beside its RTL on the job's
unit test. ``syn/netlist/lockstep.py <job>`` renames the RTL module and the
netlist module, and a wrapper under ``syn/netlist/lockstep`` takes the
module's name, feeds both copies the same inputs and stops the simulation
with ``$error`` on the first clock after reset on which their outputs differ.
The unit test itself is unchanged. Wrappers exist for ``obs_sched``, which
runs the four scheduler tests at four branches, for ``power_protect``, which
runs ``test_dpd_protect.py``, and for ``dpd_term``, which runs
``test_dpd_actuator.py`` with every one of the 24 term instances replaced.
The term has no reset, so its outputs are compared from the 32nd clock. Pass
``--pnr`` to read the netlists of another tree.

The table lists what was run on the RTL of commit 4826608 with
``SYNTH_JOBS=1``, while two layout jobs and other builds shared the machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Result
   * - Synthesis of ``sdf_top_reduced``
     - 3,306,308 cells and 130 macros, 1,782,881 cell instances in the 23
       unique module netlists, 6,079 s. Setup is missed by 121 ps from the
       stage clear register of ``sdf_branch`` and by up to 285 ps at the
       port budgets, which the netlist test does not depend on.
   * - Cell models
     - 192 cells written and proved equal to their Liberty cells, 10
       clock-gating cells left out
   * - Largest block, ``sdf_align`` (332,959 cells)
     - verilated in 15 minutes at 4.9 GB, compiled in one unit in 12
       minutes at 2.9 GB, before the compile was split into 16 units
   * - Other blocks
     - the CFR stages (about 220,000 cells each) verilated in 5 to 6 minutes
       at 3.4 GB and compiled in 10 minutes at 0.7 GB, every other block
       within 1.7 GB and 8 minutes
   * - ``dpd_path`` on ``sdf_top_reduced`` with the netlists of
       ``sdf_solver``, ``sdf_align``, ``sdf_ctrl``, ``sdf_lut_builder``,
       ``sdf_combiner``, ``sdf_cfr_peak_detect``, ``sdf_basis_accum`` and
       ``sdf_coef_bank``
     - passed, 866,442 unique netlist cells, 68,254 clocks (185 us) in
       242 s, top-level build 51 s
   * - ``dpd_path`` on the whole netlist (``make netlist-sim``)
     - passed, 68,254 clocks (185 us) in 500 s, top-level build 17 s.
       With every block built, the target took 9 minutes at a peak of
       0.3 GB.

The first ``obs_sched`` lockstep run stopped at time 0 on the RTL's own assertion
that a decision grants at most one branch, because the assertion is sampled
before the test drives reset and some random start states violate it. The
scheduler runs therefore start from zero (``+verilator+rand+reset+0``). The
``dpd_term`` build was stopped by hand after 7 minutes of Verilator at
6.1 GB, before the verilation had ended.

The ``obs_sched`` run from zero and the ``power_protect`` run were queued
for the machine's build slot and had not run when these figures were
recorded.

Every routed netlist so far also passes ``syn/pnr/reset_x.py`` (from X in
Icarus, every control output known one clock and 100 clocks after reset):
``obs_sched``, ``dpd_term`` and ``power_protect``.

The netlist test above is a two-state run from a random start, so it does
not show that the synthesized netlist leaves reset without X. Icarus needed
about 1 GB per 100,000 cells here, so the whole reduced top (3.3 million cells)
was not run from X. Each leaf module's netlist of the same synthesis was run
alone with ``syn/pnr/reset_x.py <name> --top <module> --netlist <netlist>``,
its inputs idle at zero. ``sdf_solver``, ``sdf_ctrl``, ``sdf_lut_builder``,
``sdf_cfr_peak_detect``, the four ``sdf_cfr_budget`` variants,
``sdf_cfr_cpg``, ``sdf_dpd_term``, ``sdf_power_protect`` and
``sdf_obs_sched`` pass, and so does ``sdf_capture`` under the job name
``capture``. The modules below keep data bits unknown and pass with the
module's own name as the job name, under which ``syn/pnr/reset_x_data.tsv``
lists those bits. The layout job names do not fit these runs, because the
row of ``coef_bank`` names a port of its wrapper and ``align`` adds the
netlists of its blocks. In every run the qualifying outputs were known
(valid and enable low, bypass high), and no control output stayed unknown.

.. list-table:: Leaf netlists with data bits unknown after reset
   :header-rows: 1
   :widths: 18 32 26 24

   * - Module
     - Unknown bits
     - Qualified by
     - Run
   * - ``sdf_align``
     - ``stream[67:0]``, the sample ``x`` and the error ``e``
     - ``stream.valid``, ``first`` and ``last``
     - passed, 54 s, 3.5 GB
   * - ``sdf_basis_accum``
     - ``ws_req[139:76]`` and ``ws_req[63:0]``, the write data of both
       ports
     - ``ws_req[1].valid`` and ``ws_req[0].valid``
     - passed, 14 s, 0.9 GB
   * - ``sdf_carrier``
     - ``mixed_i[37:0]`` and ``mixed_q[37:0]``, both samples
     - ``enable``
     - passed, 10 s, 0.8 GB
   * - ``sdf_coef_bank``
     - ``lut_rsp[1729:2]``, the entries
     - ``lut_rsp.bypass`` (high)
     - passed, 2 s, 0.1 GB

The mixer output of ``sdf_carrier`` is unknown only because the script
holds ``flush`` low. With ``flush`` high for the first 22 clocks after
reset, as ``sdf_combiner`` drives it, the same netlist left every output
known, the mixer output included. That testbench was written for the one
run and is not kept. The rows of ``capture`` and ``align_peak`` were
checked by running without them: they list exactly the bits of ``rd_rsp``
that stay unknown in ``sdf_capture``, and exactly those of
``power_value``, ``best_re`` and ``best_im`` in a routed ``align_peak``
netlist of commit cef72b1, whose ``sdf_align_peak`` is unchanged since.
The ``coef_bank`` row matches the 432 bits of ``lut_entry`` of the layout
wrapper, but no routed ``coef_bank`` netlist was run. The parents
(``sdf_combiner``, ``sdf_dpd_actuator``, the CFR stages, ``sdf_branch`` and
the top) were not run from X.

Test signals
------------

The carriers are NR-like downlink signals made with py3gpp at 30 kHz
subcarrier spacing, random data on every resource element, a 4,096-point
transform at 122.88 Msps and the normal cyclic prefix. Each carrier has an
RMS of 21 dB below full scale (2,920 LSB). The plans are kept in
``dv/tests/cases/nr_frames.json``.

.. list-table:: Plan ``mixed``
   :header-rows: 1
   :widths: 12 16 16 16 12 12 16

   * - Carrier
     - Bandwidth
     - Resource blocks
     - Modulation
     - Offset
     - Group
     - Pulse main lobe
   * - 0
     - 100 MHz
     - 273
     - 256-QAM
     - -180 MHz
     - 0
     - 8 samples
   * - 1
     - 20 MHz
     - 51
     - QPSK
     - -70 MHz
     - 0
     - beyond 31 samples
   * - 2
     - 50 MHz
     - 133
     - 64-QAM
     - +40 MHz
     - 1
     - 16 samples
   * - 3
     - 100 MHz
     - 273
     - 16-QAM
     - +170 MHz
     - 1
     - 8 samples

The composite has an RMS of about 5,840 LSB at the DAC. Plan ``narrow``
(two 20 MHz and two 50 MHz carriers) is used where only bit exactness
matters. The raw PAPR is taken from an ideal composite, each carrier
interpolated by a 385-tap linear-phase filter and shifted by its quantized
NCO frequency.

Plan ``adjacent`` has the carriers of ``mixed`` at -50, 10.5, 45.5 and 121
MHz, about 2 MHz apart at their edges, so the 20 MHz carrier of group 0 sits
next to the 50 MHz carrier of group 1. The NR tools compute every plan's
spill table from its pulse tables and frequencies as *CFR cancellation*,
section Spill between carriers, gives it, write it with the other CFR
settings and then clear the stale marks.

Each carrier's pulse is a Kaiser-windowed sinc (beta 6) whose main lobe
matches the occupied bandwidth, over offsets -31 to +31 with entry 0 at
16,384. The CFR weights of a group follow the square root of carrier power
over pulse energy and sum to one.

The PAPR at 0.01% CCDF is the level, relative to the mean power of the same
samples, that a fraction of 10\ :sup:`-4` of the DAC samples exceed, read as
an order statistic over the frame. With 8 symbols (210,816 DAC samples)
about 21 samples lie above it, so the figure rests on few samples.

The EVM of each carrier is measured from the DAC samples:

#. Mix down by the carrier's programmed NCO frequency.
#. Filter with a 481-tap Kaiser low-pass and decimate by six.
#. Find the delay by cross-correlation with the carrier's input.
#. Take each symbol's FFT with the window half a cyclic prefix early.
#. Remove the residual fractional delay from the phase slope.
#. Equalize with one complex gain and compare with the constellation.

The EVM is the RMS error over all symbols and subcarriers relative to the
RMS of the constellation. On the ideal composite it reads 0.006% to 0.013%.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 22 38 18

   * - Requirement
     - Test
     - What it checks
     - Status
   * - Every carrier's EVM within its budget plus 0.3 points
     - ``top_nr/test_nr_one_branch.py``, ``test_nr_one_branch_cfr_evm``
     - Plan ``mixed`` over 8 symbols with both stages on, 2.5% budgets,
       settings over APB. The cocotb test ``cfr_papr_evm`` runs the frame
       once and writes its figures, which this test and the next read.
     - passing, 1.68% to 1.99%
   * - PAPR at 0.01% CCDF of 7.5 dB or less
     - ``test_nr_one_branch.py``, ``test_nr_one_branch_cfr_papr``
     - The PAPR of the same frame.
     - strict expected failure, 8.28 dB, see `Results`_
   * - Combiner path without CFR
     - ``test_nr_one_branch.py``, ``raw_composite``
     - Raw PAPR within 0.25 dB of the ideal composite, EVM below 0.3%.
     - passing
   * - EVM within its budget plus 0.3 points over a 0.5 ms slot after a
       power drop
     - ``cfr/test_cfr_slot.py``
     - Drops of 10 and 20 dB on quiet carriers, dense peaks in both stages,
       leak shifts 10, 12 and 14, and every budget at 12.5% at leak shift 10.
       ``slot_after_drop_active_leak14`` drops busy carriers by 10 and 13 dB
       after a pause of 2,048 clocks.
     - passing, except ``slot_after_drop_active_leak14``, a strict expected
       failure (3.07% after the 13 dB drop, limit 2.8%)
   * - Two stages on the same peak keep every carrier within its budget
       plus 0.3 points
     - ``cfr/test_cfr.py``, ``two_stage_overlap``
     - Both stages cancel the same peaks from 1.9 times the rms, dense
       enough that a second stage checked against its own share alone would
       exceed the budget, as a model run in the test shows. The summed
       cancellation stays within the budget plus 0.3 points.
     - passing, 2.25% to 2.34% against 3.86% to 4.27% with per-stage
       checks
   * - Stage 1 decides with stage 0's charge
     - ``cfr/test_cfr_carry.py``
     - Peak pairs from -76 to +15 clocks apart, with carrier 0 alone in
       its group at a nonzero weight.
     - passing
   * - Spill between carriers, stale marks and the saved room
     - ``cfr/test_cfr_spill.py``, ``ctrl/test_regfile.py``
     - Parts of both groups on one peak next to a full neighbour, the stale
       row and column at full scale, and the saved room of a quiet carrier
       alone in its group at a nonzero weight.
     - passing
   * - A quiet neighbour cuts the cancellation of an adjacent carrier but
       never stops it while the eighth fits, at leak shifts 8 to 14 and
       beside a carrier whose allowance lies below 2\ :sup:`lambda`
     - ``cfr/test_cfr_adjacent.py``, ``adjacent_traffic``,
       ``adjacent_traffic_leak8``, ``adjacent_traffic_leak10``,
       ``adjacent_traffic_leak11``, ``adjacent_traffic_leak13``,
       ``adjacent_weak_carrier`` and ``adjacent_weak_carrier_budget1``
     - Four 20 MHz carriers 1 MHz apart at the shipped settings (thresholds
       of 8.2 dB, leak shift 14, stage 0 share 0.8), Hann-windowed pulses
       and the spill table from the formula, through both stages with the
       real peak detectors from reset. ``adjacent_traffic`` and the case at
       leak shift 13 run two windows of 60,000 clocks and check the
       second. The cases at leak shifts 8, 10 and 11 run one window from
       clock 2\ :sup:`lambda + 3`, by which the slow meter has settled. In
       every checked window the gate admits parts, and some of them are
       parts whose whole spill overflows a quiet neighbour's saved room
       while their eighth fits it. Neither stage leaves some carrier
       without room (``B_c(t - 1) >= Z_c(t)``) in 10% of the clocks or
       more at leak shifts 13 and 14, and 3% at 8, 10 and 11, counted in
       the model run that the RTL matches bit for bit. The two
       ``weak_carrier`` cases put carrier 3 at an rms of 20 (2.5% budgets)
       or 50 (every budget 1%) with the thresholds at 18,800, run two
       windows, and check that the second window admits at least half the
       parts of the first and that no stage leaves some carrier without
       room in 3% of its clocks. Every carrier's EVM in its band stays
       within its budget plus 0.3 points, bit-true.
       ``adjacent_late_thresholds`` writes the thresholds after 40,000
       clocks and runs outside CI with
       ``SDF_TESTCASE=adjacent_late_thresholds``.
     - passing on 7926ea8. Both stages admit 452 and 410 parts in the two
       windows at leak shift 14 and 467 and 443 at 13, and 533, 521 and
       513 parts in the window at 8, 10 and 11. Of the parts too large for
       a quiet neighbour, the checked window admits 43 of 43 at 14, 80 of
       83 at 13, 182 of 214 at 8, 228 of 278 at 10 and 181 of 228 at 11.
       Some carrier is without room in 0.0% and 2.8% of the clocks of
       stages 0 and 1 at 14, 0.0% and 0.9% at 13 and 0.0% at 8, 10 and 11.
       With the faint carrier the stages admit 142 and 212 parts (rms 20)
       and 157 and 208 (rms 50, 1%), and some carrier is without room in at
       most 0.2% of the second window. The EVM in the band is 1.13% to
       1.21% at 14, 0.80% to 0.81% at 13, 0.39% to 0.44% at 8 to 11, and
       at most 0.49% with the faint carrier, whose neighbour carrier 2
       receives almost nothing (0.004%) because the eighths of its parts
       do not fit the faint carrier's room.
   * - Peaks of one LSB take no generator
     - ``cfr/test_cfr_faint.py``
     - One-LSB peaks between real peaks, and peaks whose only pulse is in
       the other group.
     - passing
   * - The design against the model on NR frames
     - ``top_nr/test_nr_model.py``, ``mixed_lowest`` and ``mixed_best``
     - Plan ``mixed`` over 3 symbols at thresholds of 6.6 dB and at the
       tuned 8.2 dB, bit for bit with the counters, and every carrier's EVM
       within its budget plus 0.3 points.
     - passing
   * - Every carrier within its budget against all cancellation in its
       band, with uneven budgets
     - ``top_nr/test_nr_model.py``, ``adjacent``
     - Plan ``adjacent`` over 3 symbols, budgets of 5% in one group and 1% in
       the other, both ways round, thresholds of 7.0 dB, bit-true. The EVM is
       the error in the carrier's own band against the composite before
       CFR, because the demodulating measurement lets neighbours 2 MHz away
       through its filter.
     - passing both ways round
   * - Identical behaviour on all branches
     - ``top_nr/test_nr_four_branch.py``, ``test_nr_four_branch_identical``,
       ``_evm`` and ``_papr``
     - One simulation of plan ``mixed`` over 1 symbol on four branches. The
       first test checks that the branches give bit-identical DAC samples,
       the second every carrier's EVM on branch 0 and the third its PAPR.
     - identical and EVM passing (0.022% to 0.054%), PAPR a strict expected
       failure (9.27 dB over one symbol, meters still filling)
   * - More qualifying peaks than generators
     - ``top_corner/test_peak_overload.py``
     - Drops counted per group and stage, EVM within budget, nothing
       charged to a silent group.
     - passing
   * - Retune and disable on one branch
     - ``top_corner/test_retune.py``
     - The other branches stay bit-identical, and a disabled carrier drops
       ``tready`` without underflow.
     - passing
   * - A group trip wins over a clear in the same clock
     - ``combiner/test_combiner_group_limit.py``, ``trip_over_clear``
     - One loud carrier in group 1 with 16-sample windows, and a clear of
       group 1 in each clock from ``t_e + 3`` to ``t_e + 7``. The group
       stays tripped for a clear up to ``t_e + 5`` and is released one
       clock after a later one, against the model.
     - fails on the RTL of 6353598, which releases the group after a clear
       at ``t_e + 5``
   * - Coefficient bank from random initial state
     - ``dpd/test_dpd_reset.py``, ``random_start_last_entry`` and
       ``random_start_after_swap``
     - Seed 3, with ``rst_n`` low from time 0 and no falling edge, so the
       first clock edge comes before reset acts. The point RAM write
       controls start on a term 0 write whose replica address names entry
       63, or entry 10, of bank 0. Then bypass traffic at index 63 with no
       LUT write, or a swap, a shadow write of entry 11 of bank 0, a second
       swap and traffic at index 10.
     - passing, and both fail with the bank of 7b3513e on the mixed-bank
       assertion
   * - Resets
     - ``top_corner/test_resets.py``
     - ``rst_n`` in traffic and during an APB write, soft reset of each
       branch alone, reset 0 to 50 clocks into a bank swap.
     - passing
   * - Phase relation across the branches
     - ``top_corner/test_nco_sync.py``
     - After ``NCO_SYNC`` the four branches send identical DAC words from
       access clock 199. A branch in soft reset ignores a sync, and a sync
       on one branch leaves the others unchanged.
     - passing
   * - AXI4-Stream underflow
     - ``top_corner/test_underflow.py``
     - Counters, sticky flags, interrupt, and a gap equal to a zero sample.
     - passing
   * - APB
     - ``top_corner/test_apb.py``, ``test_top_isolation.py``
     - Wait states, strobes, access types, reset values, ``PSLVERR`` on
       unmapped and cross-group addresses with nothing changed.
     - passing
   * - Random initial state
     - ``top_corner/test_random_init.py``
     - The same frame under seeds 1, 2 and 3 gives the same DAC samples.
     - passing
   * - Bit-true top level and latency
     - ``top_bittrue``, ``top_latency``
     - Every stage of every branch against the model, and the latency in
       every configuration.
     - passing

The statuses are those of the eight-core CI run in the README, apart from
the rows of ``test_nr_one_branch.py``, ``test_nr_model.py`` and
``test_nr_four_branch.py``, which give runs of those files alone. Every
expected failure is listed in *Known issues*. The unit
testbenches are described in the unit documents.

Results
-------

.. list-table:: NR frame, one branch, plan ``mixed``
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Raw PAPR at 0.01% CCDF, ideal composite, 8 symbols
     - 9.55 dB
   * - EVM without CFR, 2 symbols
     - 0.022% to 0.053%
   * - CFR settings
     - thresholds 7.9 dB over the composite RMS, pulse length 8, leak shift
       14, stage 0 share 0.8, guarantees 4 and 4, budgets 2.5%
   * - PAPR with CFR, 8 symbols
     - 8.85 dB against 7.5 dB (``make test``, ``test_nr_one_branch.py``)
   * - EVM with CFR, 8 symbols
     - 2.31%, 2.01%, 2.06% and 2.08% against 2.8%, measured before the
       bound on the saved budget

The PAPR target is missed and the EVM target is met. With the gate open the
two stages reach 7.1 dB at about 4.5% EVM, so the pulses cancel the peaks
they are given. With the budgets in force, lower thresholds make the PAPR
worse, because the gate admits pulses in the order their peaks arrive and
spends the budget on the many small excursions before the largest peaks.

The tables above were measured before the spend meter's saved room and the
spill between carriers. With them and the allowance from the slow meter, the bit-true
sweep of `CFR study`_ (``make cfr-study CFR_STUDY_PART=sweep`` on 7926ea8,
40 symbols, 1,053,239 samples, every budget 2.5%, leak shift 14, stage 0
share 0.8) gave the following.

.. list-table:: Bit-true sweep on plan ``mixed``, 40 symbols
   :header-rows: 1
   :widths: 20 20 60

   * - Thresholds (dB)
     - PAPR (dB)
     - EVM of carriers 0 to 3 (%)
   * - 8.2
     - 8.23
     - 1.87, 1.70, 1.70, 1.70
   * - 8.0
     - 8.44
     - 2.12, 1.91, 1.94, 1.94
   * - 7.8
     - 8.60
     - 2.24, 2.01, 2.12, 2.13
   * - 7.6
     - 8.83
     - 2.28, 2.03, 2.19, 2.21
   * - 7.4
     - 9.00
     - 2.31, 2.02, 2.24, 2.29
   * - 7.2
     - 9.09
     - 2.33, 1.99, 2.26, 2.32
   * - 7.0
     - 9.22
     - 2.35, 1.97, 2.27, 2.34
   * - 6.8
     - 9.24
     - 2.35, 1.94, 2.26, 2.35
   * - 6.6
     - 9.25
     - 2.35, 1.92, 2.25, 2.35

Every EVM is within its budget plus 0.3 points at every threshold, so the
PAPR within the budgets is 8.23 dB at thresholds of 8.2 dB. The PAPR
still rises as the thresholds fall, by 1.02 dB from 8.2 to 6.6 dB, so
the sweep fails its rule of at most 0.1 dB. The raised-level admission that
would remove the rise is not specified.

On the one-branch top, ``cfr_papr_evm`` of ``test_nr_one_branch.py`` at the
tuned thresholds of 8.2 dB (8 symbols, 210,816 samples) gave on 7926ea8 a
PAPR of 8.35 dB with EVMs of 1.99, 1.80, 1.64 and 1.65%, budget refusals of
50 per carrier in stage 0 and 59 to 63 in stage 1. ``test_nr_model.py``
matches the model in every clock at 6.6 and 8.2 dB over 3 symbols.

.. list-table:: Plan ``adjacent`` on the one-branch top, 3 symbols, thresholds 7.0 dB, 7926ea8
   :header-rows: 1
   :widths: 26 46 28

   * - Budgets of groups 0 and 1
     - EVM in each band, carriers 0 to 3 (%)
     - Limits (%)
   * - 5% and 1%
     - 1.26, 1.07, 0.95, 0.89
     - 5.3, 5.3, 1.3, 1.3
   * - 1% and 5%
     - 0.94, 0.89, 1.09, 1.12
     - 1.3, 1.3, 5.3, 5.3

Every carrier stays within its budget plus 0.3 points both ways round, and
the carriers at 5% use less than a third of their budget. Over 8
symbols the bit-true model gave 1.49, 1.17, 0.98 and 0.92% and 0.97, 0.91,
1.08 and 1.12% on aa72986 (``dv/nr/cfr_study.py adjacent --symbols 8``).

CFR study
---------

Because the stages miss the PAPR target, changes to them were compared in
the Python model. None is built. Outside CI,
``make cfr-study CFR_STUDY_PART=<part>`` runs one part of
``dv/nr/cfr_study.py`` and stores its runs in ``build/cfr_study``, and part
``summary`` reduces them.

Method
~~~~~~

Every run takes 40 symbols of one plan (1,053,312 samples, about 105 beyond
the 0.01% point), with the stage input from the bit-true combiner model.
Both thresholds are equal and given in dB above the composite RMS. Three
figures are taken:

* EVM at 7.5 dB. The worst EVM with the gate open at 7.0, 7.4 and 7.8 dB,
  interpolated in PAPR at 7.5 dB.
* PAPR within the budgets. The lowest PAPR at 6.6 to 8.2 dB whose worst EVM
  is at most 2.8%, with 2.5% budgets and a stage 0 share of 0.8.
* Between carriers. The cancellation power outside every occupied band,
  with the gate open at 7.4 dB.

The candidates are float models with the reference detection and merge and
unquantized pulses. The float model of the present design gave the bit-true
model's figures on ``mixed`` to the printed digit (part ``bittrue``).
Plan ``single100`` is one 100 MHz carrier at 0 Hz. The candidate
(``proposed``) has 128-sample pulses at the quarter-sample peak position,
raised-level admission above 3/4 of the allowance, a fast meter with a
bucket clamp, and a split against the raw composite. Clip-and-filter clips
the composite, masks the noise to the occupied bands and subtracts it eight
times.

.. list-table:: Candidates (float, 40 symbols)
   :header-rows: 1
   :widths: 30 14 16 12 16 12

   * - Design
     - ``mixed`` EVM at 7.5 dB (%)
     - ``mixed`` PAPR within budgets (dB, at threshold)
     - ``mixed`` PAPR at thresholds of 6.6 dB (dB)
     - ``single100`` PAPR within budgets (dB, at threshold)
     - Between carriers (dBc)
   * - Present (``present``)
     - 3.69
     - 8.03 at 8.0
     - 9.28
     - 7.82 at 7.8
     - -39.2
   * - Candidate (``proposed``)
     - 3.91
     - 8.19 at 6.6
     - 8.19
     - 8.02 at 6.6
     - -43.4
   * - Clip-and-filter, 8 times (``clip8``)
     - 3.24
     - 7.69
     - \-
     - 7.79
     - \-

No candidate reaches 7.5 dB within the budgets on plan ``mixed``. The cost
is the cancellation itself. With the gate open the pulses leave 3.4% to
4.2% of error in their own carrier's band and at most 0.002% in any other,
and every pulse candidate needs 3.5% to 4.5% EVM for 7.5 dB. The target and
the 2.5% budgets therefore cannot both be met on this plan by cancellation
inside the carriers. The figures leave out the charge carried between the
stages.

Bit-true sweep
~~~~~~~~~~~~~~

Part ``sweep`` runs the bit-true model of both stages (``branch.run_cfr``)
on plan ``mixed`` over 40 symbols, with both thresholds at 6.6 to 8.2 dB in
steps of 0.2 dB, every budget at 2.5%, leak shift 14, a stage 0 share of 0.8
and the plan's spill table. It prints the PAPR and the EVMs at every
threshold and fails when a carrier's EVM is above its budget plus 0.3 points
or when the PAPR at a threshold lies more than 0.1 dB above the lowest PAPR
of any higher threshold. The PAPR within the budgets is the lowest PAPR
whose EVMs pass. Part ``adjacent`` runs plan ``adjacent`` over the same
settings at thresholds of 7.0 dB, with budgets of 5% in one group and 1% in
the other, both ways round, and fails when a carrier's EVM in its own band
is above its budget plus 0.3 points. Run them with ``make cfr-study
CFR_STUDY_PART=sweep`` and ``CFR_STUDY_PART=adjacent``. To compare with the
top-level runs, run ``PYTHONPATH=dv python3 dv/nr/cfr_study.py sweep
--symbols 8``, and give other thresholds with ``--levels``.

Tests of the closed loop
------------------------

These tests run the whole top level with the adaptation engine. The PAs,
the RF switch and the observation receiver are the models of
``dv/tb/loop.py`` (a PA with memory, AM/AM and AM/PM, a switch that passes
the previous branch or noise until it settles, and a receiver with delay,
gain, phase, noise and 16-bit saturation). The scheduling and containment
tests in ``dv/tests/top_sched`` use the selected branch's DAC output,
delayed, compressed and scaled. Every test below passed in the CI run of
the README, apart from the two expected failures of ``test_drive.py``, whose
figures come from a run of that file alone.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - What the test shows
     - Test
   * - Convergence near full drive
     - One simulation adapts every branch ten times from identity, with
       every capture peaking at node 56 or more. Branch 2 carries two 20 MHz
       carriers at -100 and +100 MHz. Branch 1 has a PA with a first memory
       tap of -0.08+0.03j and a path to the switch 0.2 sample longer, which
       puts its loop delay 0.575 sample past a whole sample, and it must
       learn its held delay from a slot of its own. A 20 MHz carrier is then
       enabled at +30 MHz on branch 0 and adapted to four times.
       ``test_drive`` checks that branches 0, 2 and 3 are accepted 10 times
       and lower their ACLR by at least 20 dB, and that branch 0 is accepted
       4 times after the extra carrier. ``test_drive_lower_lag_branch``
       checks the same and a held delay learned by a delay probe on branch
       1, and ``test_drive_extra_carrier``, a strict expected failure, that
       branch 0 ends 20 dB below the identity ACLR of the louder signal.
       Branches 0 to 3 lowered their ACLR by 30.3, 33.9, 25.9 and 26.5 dB,
       branch 1 in 10 of 11 slots with a held delay of 142.5 samples, and
       branch 0 was accepted in 4 of 6 slots with the extra carrier and
       reached 12.3 dB below identity, in 1,261,568 clocks, because the actuator
       clamps the peaks of the louder signal (*Known issues*).
     - ``top_loop/test_drive.py``
   * - Solve against lstsq
     - A held capture read back over APB gives coefficients bit-true against
       the model and within the accuracy bound, at 8 to 40 terms, 1,024 to
       8,192 samples and one to four branches.
     - ``top_loop/test_loop_sweep.py``
   * - Slot time
     - One slot at 24 terms and 8,192 samples ends within 147,456 clocks.
     - ``test_loop_slot_time.py``
   * - Idle engine
     - With adaptation off the switch never strobes and the outputs are
       those of the open loop.
     - ``test_loop_idle.py``
   * - Scheduling
     - Grants match the model, every wait is within the bound and shares
       over 64 slots are within 5 points of the stated shares.
     - ``test_sched_*.py``
   * - Refusals, trips and resets
     - Refused captures, trips in capture and solve, and resets in a slot
       and in a swap leave the coefficients, bank and store consistent.
     - ``test_engine_refusals.py``, ``test_engine_trips.py``,
       ``test_engine_resets.py``
   * - Ownership
     - Shadow writes and software swaps are refused while the engine owns a
       branch, and a mid-slot disable cancels the swap.
     - ``test_engine_ownership.py``
   * - Swaps and soft resets in every slot state
     - Swaps of other branches and soft resets of the slot's branch leave
       every record, coefficient and other branch's output as without them.
     - ``test_engine_swap_states.py``,
       ``test_engine_soft_reset_states.py``
   * - Consecutive slots, divergence
     - Each swap installs the table its slot built, a clipped capture after
       a swap rolls back, and a silent one leaves the comparison pending.
     - ``test_engine_slots.py``, ``test_engine_rollback.py``
   * - Fault containment
     - A clipped capture, a diverging solve and a PA trip leave every other
       branch's DAC output bit-identical.
     - ``test_contain_*.py``
   * - Gain hold, status and late slots
     - The gain returns after a scaling, status and coefficients change with
       the flip, and a late build slot shows ``BUSY``.
     - ``test_loop_gain_drift.py``, ``test_engine_status.py``,
       ``test_late_slot.py``
   * - Louder signal
     - A table adapted to a quiet carrier adapts to the same carrier at a
       gain of 1.9.
     - ``top_loop/test_louder.py``
   * - Held delay
     - Write, readback, learning, use and soft reset of ``ENG_BR_LAG``.
     - ``top_loop/test_loop_held_lag.py``
   * - Peaks whose coefficients round to zero
     - A stream of empty peaks with a real peak every fifth lobe takes no
       generator, and every real peak leaves as without the empty ones. Both
       runs start with 120 samples of real peaks, so the spend meter has
       risen before the first empty peak.
     - ``top_bittrue/test_cfr_empty_peaks.py``, ``test_cfr_near_empty_peaks.py``

Tests of the engine units
-------------------------

The tests in ``dv/tests/engine`` drive each unit through its ports with
testbench models of the capture unit and the coefficient bank. Fixed-point
results are exact and FP32 results use the same operations in the same
order, so all compare bit for bit unless a tolerance is named.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Unit
     - What the tests show
     - Test
   * - Alignment
     - Delays on a grid of eighths and between them, gains and phases, and
       capture lengths of 1,024 to 8,192, bit-true and within the
       tolerances. Edge, weak and bad-settings refusals, narrow and
       fringe-spaced plans found or refused as ambiguous, and the held
       delay. One case misses by 0.0009 sample and is an expected failure.
     - ``test_align_*.py``
   * - Capture unit
     - Every buffer transition, refusal, cancel, hold and free.
     - ``test_capture.py``
   * - Scheduler
     - Every grant against the model in the four-branch and one-branch
       builds.
     - ``test_obs_sched.py``
   * - Job sequencer
     - Slot order, swap and commit clocks, timeout, every refusal, rollback,
       trial, builds, late slots, the held delay outputs (``slot_copy``,
       ``slot_ok`` and ``slot_end``), and 20,000 clocks of random events, with
       the units played by the testbench. A second test passes a swap and a
       soft reset through every state.
     - ``ctrl/test_job_seq.py``, ``ctrl/test_job_seq_states.py``
   * - Engine registers
     - Reset values, access types, ``pprot``, commands, windows and the
       held delay, with the start and end of a delay probe, writes from
       clock ``W`` and in the record clock, writes without a strobe and
       ``PROBED``.
     - ``ctrl/test_engine_regs.py``, ``ctrl/test_engine_lag.py``
   * - Held delay and byte strobes
     - Writes to ``ENG_LAG`` and ``ENG_BR_LAG`` with ``pstrb`` at zero
       change nothing and leave the next successful slot free to set the
       held delay. Strobes on reserved bytes alone leave ``ENG_BR_LAG`` as it
       is and, on ``ENG_LAG``, clear every ``VALID``. The RTL of 6353598
       fails it, because there a write with ``pstrb`` at zero clears
       ``VALID`` and blocks the learning.
     - ``ctrl/test_engine_lag.py``, ``zero_strobe_writes``
   * - Accumulator
     - 1 to 40 terms, random and full-scale 8,192-sample captures, every
       sum bit-true with no overflow, and the clock allowance.
     - ``test_basis_accum*.py``
   * - Solver
     - Solves at 8, 24 and 40 terms against the model and
       ``numpy.linalg.lstsq``, refusals, step limit, the probe step
       against the branch's last step, gain hold, store operations and
       node words.
     - ``test_solver.py``, ``test_fp_add.py``
   * - LUT builder
     - Entries bit-true in write order, the clamp, held nodes and an engine
       port error.
     - ``test_lut_builder_smoke.py``
   * - Model loop
     - Convergence near full drive and the step limit over drive and delay
       faults, in the reference model only. The delay probe on loop delays
       of ``D + 0.53`` to ``D + 0.625`` with a first memory tap of
       -0.08 + 0.03j at six drives, on the ten loop models with sound
       captures, and on the same models with every capture compressed.
     - ``test_loop_drive_model.py``, ``test_loop_step_limit_model.py``,
       ``test_loop_probe_model.py``

Three checks are partial. The seed tables of the reciprocal and reciprocal
square root are exercised only inside solves. The scaled and rotated gain
hold is run at the top level only. Each unit is cancelled in one state
only, not in every clock.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every file of ``FORMAL_PROOFS`` in the
Makefile and fails on anything short of a pass. Each proof reads the RTL as
built, with ``SYNTHESIS`` defined, in a harness under ``dv/formal`` that
derives the property from the unit's ports and checks it in every clock.
Every input is free unless an assumption is named, and reset may fall in
any clock. The RAMs are replaced by stand-ins with free read data. Some
proofs cut registers that the property does not depend on, so the proof
covers every value that register can take. Each property is also written
as concurrent SVA in the RTL and checked in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Property
     - Units and sizes
     - Assumptions
   * - No pulse generator is assigned two peaks, and a group's guaranteed
       share is never taken
     - ``sdf_cfr_alloc``, eight generators
     - None
   * - The actuator never reads a mix of two banks
     - ``sdf_coef_bank`` with ``sdf_coef_swap``
     - No swap or rollback while the bank is busy
   * - Every requesting branch is served within its bound
     - ``sdf_obs_sched``, four branches, bounds 0 to 15
     - Decides at least two clocks apart, a bound never lowered, at most
       ``B`` branches requesting. The credits are cut.
   * - A capture is never overwritten before it is consumed
     - ``sdf_job_seq`` and ``sdf_capture``, two branches
     - Decides answered in three clocks, host frees of held buffers only.
       Lengths and counters are cut.
   * - Every granted slot ends in exactly one outcome record
     - as above
     - As above, with any slot length of three clocks or more
   * - No grant meets an earlier grant still waiting
     - as above
     - Slots of 256 clocks or more, a bank busy for at most 65 clocks, and
       commits and rollbacks answered within 100 clocks

.. list-table:: Proof results
   :header-rows: 1
   :widths: 44 36 20

   * - Proof
     - Result
     - Processor time
   * - ``dv/formal/sched/sdf_obs_sched.sby``
     - proved by k-induction at depth 4
     - 2 s
   * - ``dv/formal/alloc/sdf_cfr_alloc.sby``
     - proved by abc pdr for every depth
     - 12 s
   * - ``dv/formal/bank/sdf_coef_bank.sby``
     - proved by abc pdr for every depth
     - 6 s
   * - ``dv/formal/engine/sdf_engine_capture.sby``
     - proved by abc pdr for every depth
     - 3 s
   * - ``dv/formal/engine/sdf_engine_record.sby``
     - proved by k-induction at depth 12
     - 2 s
   * - ``dv/formal/engine/sdf_engine_grant.sby``
     - proved by k-induction at depth 8
     - 2 s
   * - The five ``*_cover.sby`` files beside the allocator, bank and engine
       proofs
     - every cover reached within 9 to 67 steps
     - 1 to 5 s each

The figures come from single ``sby`` runs of each file on a loaded shared
machine. Each proof was also shown to fail on a fault planted by hand in a
copy of the RTL under ``build/``. The scheduler has no cover file, and no
cover reaches a stop that runs past a slot boundary.

Cover points
------------

The cover points are covergroup bins in ``dv/cover``, bound into the RTL by
``dv/cover/sdf_cover.sv`` and compiled into every simulation build. Each
bin is counted on its own and named in the coverage report and in
``dv/coverage/known_misses.txt`` by covergroup, sample argument and bin,
for example ``capture_steps.buffer_step.step[13]``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests expected to hit it
   * - A slot or build recorded with each of the 16 outcome codes
       (``seq_outcomes``)
     - ``top_sched`` refusal, trip, ownership and rollback tests,
       ``test_drive.py``, and ``ctrl/test_job_seq.py`` for the rest
   * - ``rst_n`` in each of the 14 sequencer states (``seq_resets``)
     - ``test_engine_resets.py``. No test resets in every state.
   * - Soft reset of the slot's branch, and a bank swap on any branch, in
       each sequencer state (``seq_soft_resets``, ``seq_swaps``)
     - ``ctrl/test_job_seq_states.py``. ``ST_IDLE`` of the soft resets is a
       listed miss, because an idle sequencer has no slot branch.
   * - Each of the ten buffer steps on both buffers (``capture_steps``)
     - ``engine/test_capture.py``
   * - A peak of each group with no free generator, and one dropped to
       keep the other group's share (``alloc_no_generator``,
       ``alloc_share_kept``)
     - ``top_corner/test_peak_overload.py``
   * - Every swap kind at its flip and at a reset (``swap_flips``,
       ``swap_resets``)
     - ``top_corner/test_resets.py``, ``dpd/test_dpd_reset.py``
   * - Each trip cause of the PA protection and the group limit of each
       group (``trip_causes``)
     - ``dpd/test_dpd_protect.py``,
       ``test_bittrue_four_branches_limits.py``
   * - Each refusal of the register file, the branch blocks and the engine
       block (``refusal_reasons``)
     - ``top_corner/test_apb.py``, ``test_top_isolation.py``,
       ``ctrl/test_engine_regs.py``, ``test_engine_ownership.py``

The ``OUTCOME_GAIN_CHANGED`` code is not reachable at the top level and is
hit only in the sequencer's unit test.
