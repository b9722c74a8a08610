Verification plan
=================

Silkeborg-DFE is verified in three layers, all in cocotb on Verilator. Each
unit has its own testbench, and both the units and the top level are compared
bit for bit with the reference model in ``dv/model``. The system tests described
here drive the top level as the radio unit does: NR-like OFDM carriers on the
AXI4-Stream inputs, registers and pulse tables over APB, and measurements on
the DAC samples. They check the signal targets (PAPR and EVM), the corner
cases of the requirements, resets and the APB port.

Every simulation is built with assertions on and starts from random register
and memory contents (``--x-initial unique`` with ``+verilator+rand+reset+2``).
Seeds are fixed. Expected values come from the unit documents, the model or
an independent computation in ``dv/nr``, never from the design.

Reference model
---------------

The reference model in ``dv/model`` is written from the unit documents and
the Interface specification, and it is the only model in the testbench. Each
behaviour is modelled once, so a change of a document is made in one place
and both the unit testbenches and the top-level tests follow it.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Module
     - Contents
     - Used by
   * - ``combiner``
     - Gain, interpolation, NCO with its phase sync, mixer, sums, energy and
       the group limit.
       ``combine()`` runs a whole frame, and ``CombinerModel`` runs the same
       arithmetic clock by clock with flush, meters and trip clear.
     - top level, ``dv/tests/combiner``
   * - ``cfr_peak``
     - Interpolation, candidates, merge, excess and group split, with the
       threshold taken per clock.
     - top level, ``dv/tests/cfr_peak``, ``dv/tests/cfr``
   * - ``cfr_cancel``
     - Allocator with the removal of empty peaks, generators, budget gate
       with the charge carried from earlier stages, upconversion and
       subtraction.
       ``run_stage()`` runs one stage clock by clock with soft reset and
       pulse-table writes, and ``CfrCancelModel`` runs it on the combiner bus.
     - top level, ``dv/tests/cfr``
   * - ``dpd``
     - Actuator, coefficient bank, power monitor and protection.
       ``ActuatorModel``, ``BankModel`` and ``ProtectModel`` work clock by
       clock, and ``CoefBank`` and ``protect()`` run the last two for the
       top level.
     - top level, ``dv/tests/dpd``
   * - ``branch``
     - The chain from the combiner bus to the DAC and its latencies.
     - top level
   * - ``sincos``, ``fixed``, ``config``, ``signals``
     - Sine and cosine, rounding and saturation, register reset values, and
       NR-like carriers.
     - every user of the model

The one exception is the gating and group limit of the combiner. They exist
in a frame form (``combine()``) for the top level and in a clock form
(``CombinerModel``) for the unit testbench, which needs flush and trip clear
in any clock. The clock form repeats the interpolator, gain and mixer
arithmetic of the frame form on Python integers, because a numpy call per
carrier and clock made it the slowest part of the combiner tests.
``dv/tests/combiner/test_combiner_model_forms.py`` checks without a simulator
that these steps equal the frame-form functions and that both forms give the
same bus and the same group trips.

A unit testbench keeps only a clock-level adapter in its own folder. The
adapter packs and unpacks the harness ports, aligns the model to the clock
and the pipeline offset of the harness, applies the flush after a reset or
clear, and compares. It computes no expected value itself. The CFR stage
testbench also keeps its stimulus generator (``dv/tests/cfr/signals.py``),
which builds the stage input bus and the peak records that it injects.

Running the tests
-----------------

Run every command from the repository root. Each simulator is built on first
use in ``build/sim/<top>-<digest>``, where the digest covers the sources,
parameters and options. Every test of the default four-branch build (bit-true,
latency, corner, NR, smoke and register header) shares the ``sdf_top`` build,
and the four-branch bit-true tests run as four simulations from separate
files. Test files that share a build wait for each other, so parallel pytest
workers never compile one build twice. ``make test`` runs one worker per core
and starts the long tests first (``LONG_TESTS`` in ``dv/common/sim.py``).

The top-level builds (``sdf_top`` and ``sdf_tb_top``) make only the signals of
the top module visible to cocotb, because every visible internal signal keeps
Verilator from optimizing. With the whole hierarchy visible, the simulation of
``test_bittrue_four_branches_dpd.py`` took 294 processor seconds instead of
128. A test that reads an internal signal of these builds must pass
``hierarchy=True`` to ``run()``, which gives it a build of its own.

With the coverage counters the four-branch top compiles to about 88 MB of
C++ and the one-branch top to about 35 MB, and the compile of a top level
costs more processor time than most simulations on it. Every build therefore
compiles the generated C++ at ``-O1`` instead of Verilator's ``-Os``
(``CXX_OPT`` in ``dv/common/sim.py``). With counters the four-branch top
compiled in 421 processor seconds at ``-O1`` in four units against 1,716 s at
``-Os`` in two, and the one-branch top in 176 s against more than 330 s. The
8-term sweep slot on the one-branch top ran in 36 s at ``-O1`` against 38 s
at ``-Os``. The two- and
three-branch builds and the 40-term build each run one sweep point, so they
pass ``quick_build=True`` and compile the model without C++ optimization,
which costs about 3.5 times the simulation time of ``-O1``. The Verilator
runtime is the same in every build and takes about 30 processor seconds to
compile, so when ``ccache`` is on the path every build after the first takes
it from ``build/ccache``. ``.ci/run`` installs ``ccache``.

Verilator joins the C++ files of a model into ``--output-groups`` units, one
per build job by default, and a worker that needs a build waits while another
compiles it. The top levels (``sdf_top``, ``sdf_tb_top`` and
``sdf_loop_tb_top``) are therefore compiled with one build job for every two
cores of the run, but no fewer than ``SDF_SIM_JOBS``, and in as many units.
Every other build uses ``SDF_SIM_JOBS`` jobs (2 in ``make test``). Every
build and every simulation adds a line to ``build/sim/times.log`` with its
wall time, its processor time and the pytest test that started it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Scope
     - Command
   * - Every test
     - ``make test``
   * - NR signal library (no simulator)
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_nr/test_nr_library.py``
   * - PAPR and EVM, one branch
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_nr/test_nr_one_branch.py``
   * - Identical behaviour of four branches
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_nr/test_nr_four_branch.py``
   * - Corner cases, resets and APB
     - ``PYTHONPATH=dv python3 -m pytest -q dv/tests/top_corner``

Add ``-s`` to see the progress and the measured figures. The NR tests take
their CFR settings from the environment when these variables are set, which
is how the settings below were searched: ``SDF_NR_THRESHOLDS`` (two levels
in dB over the composite RMS), ``SDF_NR_LEAK``, ``SDF_NR_SHARE``,
``SDF_NR_PULSE_LEN``, ``SDF_NR_BUDGET`` and ``SDF_NR_SYMBOLS``. Set
``SDF_NR_DUMP`` to a folder to keep the DAC samples of a run.

A one-branch build runs at about 3,500 clocks per second with the carrier
sources and the DAC monitor in Python, and a four-branch build at about 700.

Coverage
~~~~~~~~

Every build of ``make test`` is compiled with ``--coverage-line`` and
``--coverage-user``, and every simulation writes its own data file to
``build/flow/coverage/data``. ``make coverage`` merges these files with
``verilator_coverage`` and reads the merged data, so the coverage figures
come from the same simulations as the test results. Set ``COVERAGE=0`` to
run the tests without the counters. The target fails when:

* the lines or the branches of ``rtl/`` reach less than 90%,
* a simulation wrote no data file, or an RTL file appears in no build,
* a cover point of the test plan is never hit and is not listed in
  ``dv/coverage/known_misses.txt``.

A line counts as reached when a block or branch that contains it ran. The
branches are the two arms of every ``if`` and ``?:`` and every ``case``
item. Points of every build add up, so a line counts as reached if any test
on any build reached it. Exclusions are listed in
``dv/coverage/exclusions.txt``, each with its reason:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - Code inside ```ifndef SYNTHESIS``
     - Simulation-only checks, which are not part of the design
   * - ``seed_table`` of ``sdf_rsqrt`` (``common``)
     - A constant function that fills a ``localparam`` table at
       elaboration. Verilator counts its lines and branches, but a
       simulation never runs them.

The report lists the whole figure and each unit of ``rtl/`` (``common``,
``combiner``, ``cfr``, ``dpd``, ``ctrl``, ``engine`` and ``top``), with the
missed lines and branches in ``build/flow/coverage/missed.txt``.

The counters cost build time more than run time. Measured on single unit
tests with ``build/sim/times.log``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build and test
     - Without counters
     - With counters
   * - ``sdf_dpd_path_tb`` build
     - 41 processor seconds
     - 57 processor seconds
   * - ``test_dpd_actuator.py`` run
     - 13 processor seconds
     - 13 processor seconds
   * - ``test_combiner_group_limit.py`` run
     - 5 processor seconds
     - 6 processor seconds

The generated C++ of ``sdf_top`` grows from 77 MB to 88 MB with the
counters. The slowdown of the top-level builds and runs was not measured.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netlist-sim`` runs a bit-true top-level test on the synthesized
netlist of ``sdf_top_reduced`` (``syn/sdf_top_reduced.sv``), which is
``sdf_top`` at ``sdf_pnr_pkg::CFG_REDUCED``: one branch, 8 basis terms,
1,024-sample captures and 2 MAC lanes. It is the smallest top that contains
every unit, about 3.0 million cells, and the target runs outside CI.

The target first synthesizes the top with ``syn/synth.py`` into
``build/flow/netlist/synth``, one netlist per kept module.
``syn/netlist/cell_models.py`` then writes a Verilog model of every RVT cell
from the ``function``, ``ff`` and ``latch`` groups of the slow-corner Liberty
files into ``build/flow/netlist/cells.v``, and ``syn/netlist/check_cells.tcl``
proves each model equal to Yosys' own reading of the same cell over eight
clocks from a zero state. The clock-gating cells are described only by a
``statetable`` and get no model, so a netlist that uses one fails to build.
Verilator builds every kept module once as a hierarchical block, with the
macro models of ``syn/pnr/sim/fake_macros.v``. With ``--inline``,
``syn/netlist/netlist_sim.py`` first merges the cell models into each module
netlist in Yosys (``syn/netlist/inline_cells.tcl``). The test is ``dpd_path`` of
``dv/tests/top_bittrue/bittrue_tests.py``, which drives only the top's ports
and compares the DAC output with the reference model. Set ``NETLIST_TESTS``
to run other tests of that file.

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

The table lists what was run on the RTL of commit 11ad49a, with every
Verilator build capped at 10 GB of virtual memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Result
   * - Synthesis of ``sdf_top_reduced``
     - 2,982,370 cells and 130 macros, 1,463,799 cell instances in the 20
       unique module netlists (180 MB of Verilog), worst setup slack +455 ps
   * - Cell models
     - 192 cells written and proved equal to their Liberty cells, 10
       clock-gating cells left out
   * - Verilator build of the netlist, cells as modules
     - stopped on ``std::bad_alloc`` at the cap after 72 s, peak 10.4 GB
   * - Verilator build of the netlist, models merged in Yosys
     - stopped on ``std::bad_alloc`` at the cap after 40 s, peak 10.4 GB
       (518 MB of merged Verilog)
   * - ``dpd_path`` on the netlist
     - not run, because the build failed

Both builds failed in Verilator's first pass, which reads and links the
whole design before it hands each hierarchical block to a run of its own, so
building each module once does not bound the peak. A top-level netlist test
therefore needs more than 10 GB for Verilator or a smaller netlist, and until
then the layout jobs are checked one by one with ``syn/netlist/lockstep.py``.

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

Test signals
------------

The carriers are NR-like downlink signals made with py3gpp at 30 kHz
subcarrier spacing. Every resource element of the grid carries random data
from a fixed seed, and each symbol is OFDM-modulated with a 4,096-point
transform, which puts it directly at the 122.88 Msps carrier input rate with
the normal cyclic prefix (352 samples for the first symbol of a half
subframe, 288 otherwise). Each carrier is scaled to an RMS of 21 dB below
full scale (2,920 LSB) and rounded to 16-bit I and Q. The carrier plans are
kept in ``dv/tests/cases/nr_frames.json``.

.. list-table:: Plan ``mixed``
   :header-rows: 1
   :widths: 12 16 16 16 12 12

   * - Carrier
     - Bandwidth
     - Resource blocks
     - Modulation
     - Offset
     - Group
   * - 0
     - 100 MHz
     - 273
     - 256-QAM
     - -180 MHz
     - 0
   * - 1
     - 20 MHz
     - 51
     - QPSK
     - -70 MHz
     - 0
   * - 2
     - 50 MHz
     - 133
     - 64-QAM
     - +40 MHz
     - 1
   * - 3
     - 100 MHz
     - 273
     - 16-QAM
     - +170 MHz
     - 1

The composite of the plan has an RMS of about 5,840 LSB at the DAC. Plan
``narrow`` has two 20 MHz and two 50 MHz carriers and is used where only bit
exactness matters. The ideal composite, which the library builds by
interpolating each carrier by six with a 385-tap linear-phase filter and
shifting it by its quantized NCO frequency, is the reference for the raw
PAPR.

PAPR
~~~~

The PAPR at 0.01% CCDF is the power level, relative to the mean power of
the same samples, that a fraction of 10\ :sup:`-4` of the samples exceed.
It is read as an order statistic of the sorted sample powers over the frame,
from the first to the last DAC sample that the frame produces. With ``N``
samples, about ``N / 10,000`` samples lie above the level, so the figure rests
on few samples. The library also reports the range of levels between the
order statistics that a binomial count above the level reaches with 95%
probability. That range treats the samples as independent. The DAC samples
are oversampled about 1.6 times relative to the occupied span of the plan,
so neighbouring samples are correlated and the true spread is wider.

The one-branch PAPR run uses 8 symbols, 35,136 samples per carrier at 122.88
Msps and 210,816 DAC samples, so about 21 samples lie above the measured
level. It takes about 35 seconds of simulation.

EVM
~~~

The EVM of each carrier is measured from the DAC samples, independent of
the design:

#. Mix the output down by the carrier's NCO frequency, computed from the
   programmed 32-bit word.
#. Filter with a 481-tap Kaiser low-pass that passes the occupied band and
   stops 25 MHz beyond its edge (or at the first alias), and decimate by six.
#. Find the delay by cross-correlation with the carrier's own input samples,
   interpolated to 737.28 Msps.
#. Take each symbol's 4,096-point FFT with the window placed half a cyclic
   prefix early, and undo the phase ramp of that placement.
#. Remove the residual fractional delay from the phase slope across
   subcarriers, refined over spacings of 1, 32 and 256 subcarriers.
#. Equalize with one complex gain per carrier and compare every subcarrier
   with its transmitted constellation point.

The EVM is the RMS error over all symbols and subcarriers, relative to the
RMS of the constellation. On the ideal composite the library measures 0.006%
to 0.013%, set by the 16-bit rounding of the inputs. With white noise added
at a known level it measures the EVM that the noise's in-band share predicts
within 10%.

Pulse tables and weights
~~~~~~~~~~~~~~~~~~~~~~~~

Each carrier's pulse is a Kaiser-windowed sinc (beta 6) whose main lobe
matches the carrier's occupied bandwidth, over offsets -31 to +31, with
entry 0 at unity (16,384 in Q2.14). Its energy is programmed in Q6.10 from
the rounded table. The CFR weights of a group's carriers follow the square
root of carrier power over pulse energy and sum to one, so every carrier of a
group receives the same ratio of cancellation noise to its own power.

The main lobe runs from the centre to the first zero of the pulse. The
20 MHz pulse has no zero within the table, so it is the window that limits
its length.

.. list-table:: Pulses of plan ``mixed``
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Carrier
     - Main lobe
     - Pulse energy
     - Weight
     - Group
   * - 0
     - 8 samples
     - 6.73
     - 0.631
     - 0
   * - 1
     - beyond 31 samples
     - 19.70
     - 0.369
     - 0
   * - 2
     - 16 samples
     - 12.15
     - 0.427
     - 1
   * - 3
     - 8 samples
     - 6.73
     - 0.573
     - 1

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 20 22 40 18

   * - Feature or requirement
     - Test
     - What it checks
     - Status
   * - NR signal library
     - ``top_nr/test_nr_library.py``
     - Raw composite PAPR between 8.5 and 11 dB, EVM below 0.05% on every
       carrier, delay and fractional delay recovered (1000.4 samples),
       EVM with known noise, pulse tables and weights.
     - passing
   * - Combiner path without CFR
     - ``top_nr/test_nr_one_branch.py``, ``raw_composite``
     - Raw PAPR of the DAC output within 0.25 dB of the ideal composite on
       the same frame, and every carrier's EVM below 0.3%.
     - passing
   * - PAPR at 0.01% CCDF of 7.5 dB or less, and every carrier's EVM within
       its budget plus 0.3 points
     - ``top_nr/test_nr_one_branch.py``, ``cfr_papr_evm``
     - Both targets together on plan ``mixed``, all four carriers at the
       default 2.5% budget, both groups, settings over APB. Reports
       thresholds, budgets, drop and refusal counters and figures.
     - failing, see `Results`_
   * - Every carrier's EVM within its budget plus 0.3 points over a 0.5 ms
       slot after a power drop
     - ``cfr/test_cfr_slot.py``, ``slot_after_drop_leak10``,
       ``slot_after_drop_leak14`` and ``slot_after_drop_earlier_leak12``
     - Drops of 10 and 20 dB on carriers that were quiet, dense peaks in
       both stages with stage 0 at half the budget, one slot from the drop
       on the stage testbench. The third test runs at leak shift 12 with
       every stage 1 peak in the clock before stage 0's. It also passes on
       the stage from before the earlier count of the carried charge
       (2.47% on the carrier that drops 20 dB), so the next row is the
       test that shows that fix.
     - passing
   * - Stage 1 decides with stage 0's charge on the same peak
     - ``cfr/test_cfr_carry.py``, ``charge_alignments``
     - Pairs of peaks with stage 1 at -76, -17, -16, -1, 0 and +15 clocks
       from stage 0, sized so that the part fits stage 1 whole only
       without the charge. About 80 s with the model.
     - passing, and failing at -16 and -1 on the stage from before the fix
   * - Peaks of one LSB take no generator
     - ``cfr/test_cfr_faint.py``, ``faint_peaks`` and ``faint_owner_peaks``
     - One-LSB peaks between real peaks of one group, and peaks whose only
       pulse is in the other group. No real peak is dropped, and the real
       peaks are cancelled as without the others. About 20 s each.
     - passing, and failing on the stage from before the fix
   * - Identical behaviour on all branches
     - ``top_nr/test_nr_four_branch.py``
     - The same frame and settings on four branches give bit-identical DAC
       samples. NCO frequencies are written exactly 1,024 clocks apart on a
       grid where that spacing leaves no phase offset. Also checks the two
       targets on branch 0 over 2 symbols.
     - failing on the PAPR target (8.44 dB over only 52,992 samples),
       branches bit-identical over 56,998 samples, EVM 2.06% to 2.25%
   * - More qualifying peaks than generators
     - ``top_corner/test_peak_overload.py``
     - Thresholds 3 dB over RMS and pulse length 2: drops counted per group
       and stage, drop flags and interrupt, EVM of every carrier within its
       budget plus 0.3 points. With group 1 silent, only group 0 drops and
       group 1's carriers are never charged.
     - passing
   * - Carrier retuned and disabled on one branch
     - ``top_corner/test_retune.py``
     - CFR on, four branches. Branch 2 retunes carrier 1 and disables
       carrier 3 in mid-frame. Branches 0, 1 and 3 are bit-identical to a
       run without the change, branch 2 departs only after the retune, the
       disabled carrier drops ``tready`` and counts no underflow.
     - passing
   * - ``rst_n`` alone in mid-traffic
     - ``top_corner/test_resets.py``, ``reset_in_traffic``
     - Reset asserted between clock edges during an APB write. No port is
       active from 100 ps after assertion until the release has propagated.
       A register read in the first clock after that takes four wait
       states, registers read their reset values, and an enabled carrier is
       accepted on the cadence counted from that clock.
     - passing
   * - Soft reset of each branch alone in mid-traffic
     - ``top_corner/test_resets.py``, ``soft_reset_each_branch``
     - For every branch: the other branches bit-identical to a run without
       soft reset, ``dac_valid`` falling and rising in access clock 6 of the
       two writes, ``tready`` low from access clock 5 through soft reset and
       the combiner's flush, ``dac_data`` zero from access clock 6, the
       first carrier transfer on the first cadence clock after the flush, a register read
       in the clock after the clearing write, and zeros only after the
       release when the input is zero.
     - passing
   * - Reset in the middle of a bank swap
     - ``top_corner/test_resets.py``, ``reset_during_swap``
     - A swap while busy and a swap with a rollback answer ``PSLVERR``.
       ``rst_n`` 0 to 50 clocks after a swap command leaves ``BR_STATUS`` as
       after reset and the shadow bank unchanged. Then a full swap installs
       the shadow bank, and a rollback to the bypass state gives an output
       bit-identical to an untouched branch.
     - passing
   * - Phase relation of one carrier across the branches
     - ``top_corner/test_nco_sync.py``
     - A tone on carrier 0 of every branch, CFR off and DPD in bypass.
       After ``NCO_SYNC`` the four branches send identical DAC words from
       access clock 198 of the write and differ in the clock before. A soft
       reset of one branch restarts its phase, and a sync in the first clock
       after the clearing write aligns it again. A branch in soft reset
       ignores a sync that the others take. A sync of the tone on one branch
       beside an NR carrier leaves the other branches and the earlier
       samples bit-identical, and changes only the tone.
     - passing
   * - AXI4-Stream underflow
     - ``top_corner/test_underflow.py``
     - Gaps on two carriers: counters per carrier, sticky flags, pending and
       ``IRQ_STATUS``, ``irq`` falling in access clock 5 of the clearing
       write, strobes on write-one-to-clear and counters, no flag on
       disabled carriers, and a gap giving exactly the output of a zero
       sample.
     - passing
   * - APB wait states and access types
     - ``top_corner/test_apb.py``, ``wait_states``,
       ``strobes_and_access_types``
     - Exactly four wait states on registers and at least four on memory
       windows, zero ``prdata`` on writes, byte strobes, strobe zero,
       read-only and write-only registers, reserved bits, reset values of
       branch, DPD lag and carrier registers, build registers.
     - passing
   * - ``PSLVERR`` on unmapped addresses
     - ``top_corner/test_apb.py``, ``unmapped_addresses``
     - 25 unmapped addresses in every window, absent branches, LUT terms 12
       to 15, writes to the active-bank view and partial strobes on memory
       windows. Each answers ``PSLVERR`` with zero data and changes no
       watched register or carrier setting.
     - passing
   * - ``PSLVERR`` on cross-group carrier accesses
     - ``top_corner/test_apb.py``, ``cross_group``
     - Registers and pulse tables of every carrier through the other
       group's window: ``PSLVERR``, nothing changed, then a reassignment
       moves the carrier to the other window.
     - passing
   * - Random initial state
     - ``top_corner/test_random_init.py``
     - The same frame with CFR on from reset under seeds 1, 2 and 3 gives
       the same DAC samples, with every assertion on.
     - failing: under seed 2 the synchronized reset comes out of random
       state already low, so no register sees a reset event before the first
       falling edge of ``clk``, where the ``sdf_top`` assertion finds
       ``dac_valid`` high and stops the run. Seeds 1 and 3 run clean and give
       identical outputs.

The unit testbenches (``dv/tests/combiner``, ``cfr_peak``, ``cfr``, ``dpd``
and ``ctrl``) are listed in the Verification sections of the unit documents.
The top-level bit-true and latency tests (``dv/tests/top_bittrue`` and
``top_latency``) and the smoke test are not part of this table.

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Cover point
     - Test
     - Evidence
   * - Budget refusals in both stages for every carrier
     - ``test_nr_one_branch``, ``test_peak_overload``
     - counters logged
   * - Peak drops of both groups in stage 0
     - ``test_peak_overload``
     - asserted
   * - Peak drops of one group only, none charged to the silent group
     - ``test_peak_overload``
     - asserted
   * - Retune and disable with CFR on
     - ``test_retune``
     - asserted
   * - Underflow on two carriers of a branch, none on disabled carriers
     - ``test_underflow``
     - asserted
   * - ``rst_n`` during an APB access phase and during traffic
     - ``test_resets``
     - asserted
   * - Soft reset of each of the four branches
     - ``test_resets``
     - asserted
   * - ``rst_n`` 0, 5, 30 and 50 clocks after a swap request
     - ``test_resets``
     - asserted
   * - Swap out of bypass and rollback to the bypass state
     - ``test_resets``
     - asserted
   * - ``PSLVERR`` for unmapped addresses, cross-group accesses, memory
       strobes, LUT terms 12 to 15, the active-bank view, a swap while busy
       and a swap with a rollback
     - ``test_apb``, ``test_resets``
     - asserted
   * - Register access in the first clock after ``rst_n`` and after a soft
       reset
     - ``test_resets``
     - asserted
   * - ``NCO_SYNC`` during a soft reset, in the first clock after one, and
       in traffic
     - ``test_nco_sync``
     - asserted

Results
-------

Measured with the commands above on plan ``mixed``.

.. list-table:: NR frames, one branch
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Raw PAPR at 0.01% CCDF, ideal composite, 8 symbols
     - 9.55 dB (range 9.41 to 9.69 dB)
   * - Raw PAPR, DAC output without CFR, 2 symbols (52,992 samples)
     - 9.62 dB, ideal composite of the same symbols 9.61 dB
   * - EVM without CFR, 2 symbols
     - 0.052%, 0.022%, 0.050% and 0.053% (carriers 0 to 3)
   * - CFR settings
     - thresholds 7.9 and 7.9 dB over the composite RMS of 5,841 LSB (14,503
       LSB), pulse length 8, leak shift 14, stage 0 share 0.8, guarantees 4
       and 4, budgets 2.5% on every carrier
   * - PAPR with CFR, 8 symbols
     - 8.85 dB, target 7.5 dB (``make test``, commit b6e3d96)
   * - EVM with CFR, 8 symbols
     - 2.31%, 2.01%, 2.06% and 2.08% (worst symbol 2.51%), limit 2.8%
   * - Budget refusals, stage 0 and stage 1
     - 62, 71, 36, 34 and 119, 150, 38, 48, no peak drops

The PAPR target is missed, and the EVM target is met. Other settings reached
these figures (stage 0 share one half unless given):

.. list-table:: Settings search
   :header-rows: 1
   :widths: 20 10 12 10 16 32

   * - Thresholds (dB)
     - Leak shift
     - Budget
     - Symbols
     - PAPR (dB)
     - EVM of carriers 0 to 3 (%)
   * - 7.0, 6.6
     - 10
     - 2.5%
     - 4
     - 9.62
     - 2.33, 1.99, 2.29, 2.35
   * - 8.5, 7.6
     - 14
     - 2.5%
     - 4
     - 8.49
     - 2.51, 2.20, 2.31, 2.37
   * - 7.8, 7.8
     - 14
     - 2.5%
     - 4
     - 8.79
     - 2.31, 2.02, 2.31, 2.33
   * - 8.0, 8.0
     - 14
     - 2.5%
     - 8
     - 8.03
     - 2.14, 1.89, 2.07, 2.09
   * - 8.0, 8.0, share 0.8
     - 14
     - 2.5%
     - 8
     - 8.03
     - 2.21, 1.96, 2.06, 2.10
   * - 7.8, 7.6, pulse length 14
     - 14
     - 2.5%
     - 8
     - 9.28
     - 2.34, 2.04, 2.29, 2.35
   * - 7.0, 7.0
     - 13
     - 90% (gate open)
     - 4
     - 7.12
     - 4.92, 4.64, 4.38, 4.38

With the gate open the two stages reach 7.1 dB at about 4.5% EVM, so the
pulses cancel the peaks they are given. With the budgets in force, lower
thresholds make the PAPR worse, not better. The gate admits pulses in the
order their peaks arrive, so the budget is spent on the many small
excursions, and the largest peaks, whose pulses need most of a carrier's
allowance at once, are refused. Those are the peaks that set the CCDF at
10\ :sup:`-4`. A diagnostic run with carrier 0 alone at 0 Hz and stage 0
alone at 6 dB (budget 8%, share one half, leak shift 10) cancelled none of
the six peaks more than 1.4 times the threshold, and all six with the gate
open.

CFR study
---------

The present stages miss the PAPR target on plan ``mixed`` (see `Results`_),
so changes to them were compared in the Python model. None of the candidates
is built, and the RTL is the one described in *CFR cancellation* and *CFR
peak detection*. Outside CI, ``PYTHONPATH=dv python3 dv/nr/cfr_study.py
<part>`` runs one part of the study, prints each run and stores it in
``build/cfr_study``, and part ``summary`` reduces the stored runs.

Method
~~~~~~

Every run takes 40 symbols of one plan (1,053,312 samples at 737.28 Msps),
so about 105 samples lie beyond the 0.01% point. The bit-true combiner model
builds the stage input, with the carriers programmed as in the NR tests.

.. list-table:: Plans of the study
   :header-rows: 1
   :widths: 16 84

   * - Plan
     - Carriers
   * - ``mixed``
     - 100, 20, 50 and 100 MHz at -180, -70, 40 and 170 MHz, as in
       ``dv/tests/cases/nr_frames.json``
   * - ``single100``
     - One 100 MHz 256QAM carrier at 0 Hz in group 0
   * - ``adjacent``
     - 100, 20, 50 and 100 MHz at -50, 10.5, 45.5 and 121 MHz (about 2 MHz
       apart at their edges) in groups 0, 0, 1 and 1
   * - ``uneven``
     - ``mixed`` with carrier 1 at -6 dB and carrier 2 at -3 dB
   * - ``drop``
     - ``mixed`` with carrier 1 10 dB lower from symbol 20 on, with both
       stages off before symbol 20

Both stage thresholds are set equal and are given in dB above the RMS
amplitude of the composite, which is computed from the carriers' own input
samples as the NR tests program ``BR_CFR_THRESHOLD``. PAPR and EVM are
measured as in the NR tests, and three figures are taken from the runs:

* EVM at 7.5 dB. The worst EVM with the gate open at 7.0, 7.4 and 7.8 dB,
  interpolated linearly in PAPR at 7.5 dB.
* PAPR within the budgets. The lowest PAPR at 6.6, 7.4, 7.8, 8.0 or 8.2 dB
  whose worst EVM is at most 2.8%, with every budget 2.5% and a stage 0
  share of 0.8.
* Between carriers. The cancellation power outside every occupied band,
  relative to the composite, with the gate open at 7.4 dB.

The candidates are modelled in floating point with the reference model's
detection and merge and unquantized Kaiser-windowed sinc pulses (beta 6).
Every figure below is float. The only bit-true runs are part ``bittrue``,
where the float model of the present design gave the bit-true model's
figures on plan ``mixed`` to the printed digit (8.06 dB and a worst EVM of
2.37% at 7.9 dB within the budgets, 7.12 dB and 4.82% at 7.0 dB with the
gate open).

Candidates
~~~~~~~~~~

Each row comes from parts ``designs``, ``extra`` and ``clip``.
Clip-and-filter clips the composite, keeps the clipping noise inside the
occupied bands with an ideal FFT mask and subtracts it, four or eight times.
Its PAPR within the budgets is taken at the clip level whose worst EVM is at
most 2.8%.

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

No candidate reaches 7.5 dB within the budgets on plan ``mixed``. The
present design reaches 8.03 dB with thresholds of 8.0 dB, where its budget
just suffices. At lower thresholds its gate spends the budget on the many
small peaks and refuses the largest ones, which set the CCDF at 10\ :sup:`-4`,
so the PAPR rises to 9.28 dB at 6.6 dB. Clip-and-filter with eight
iterations reaches 7.69 dB and still needs 3.24% EVM for 7.5 dB (four
iterations reach 7.98 dB and need 3.72%).

The cost is the cancellation itself. With the gate open at 7.4 dB the
present design's pulses leave 3.4% to 4.2% of error in their own carrier's
band and at most 0.002% in any other. Every pulse candidate needs 3.5% to
4.5% EVM for 7.5 dB on ``mixed``, so the target and the 2.5% budgets cannot
both be met on this plan by cancellation inside the carriers.

Quarter-sample placement (``frac``) is the only change that lowers the EVM
at 7.5 dB (3.54%), and it cuts the peaks that stage 1 finds at 7.4 dB from
4,223 to 1,501. The raised level alone (``level``) holds the PAPR at 8.45 dB
at a threshold of 6.6 dB but reaches only 8.23 dB within the budgets.
Sixteenths in place of powers of two (``fine``), a leak shift of 17 alone
(``leak17``) and a stage 1 merge length of 3 (``merge3``) moved the
``mixed`` PAPR within the budgets by at most 0.01 dB. A span of 256 samples
with 16 generators (``span256``) needs 4.45% EVM for 7.5 dB and reaches 8.13
dB within the budgets, but cuts the cancellation between the carriers, where
no budget charges it, to -46.2 dBc. A 20 MHz pulse keeps 76.4% of its energy
inside its band at 64 samples and 92.0% at 128 (part ``pulses``).

.. list-table:: Scenarios (float, 40 symbols, thresholds 7.4 dB unless given)
   :header-rows: 1
   :widths: 24 40 36

   * - Scenario (part)
     - Runs
     - Result
   * - Adjacent carriers (``extra``)
     - Plan ``adjacent``, carrier 1's error in carriers 0 and 2, gate open,
       spans 64 and 128
     - 1.94% and 1.97% at span 64, 2.14% and 2.20% at span 128
   * - Power drop (``drop``)
     - Carrier 1's EVM over the 14 symbols after the drop
     - 2.62% present, 4.31% with leak shift 17 alone, 1.76% candidate
   * - Refused group (``split``)
     - Group 0 budget 1%, group 1 budget 5%, EVM of carriers 2 and 3
     - 4.21% and 4.28% with the present split at 8.17 dB, 3.41% and 3.45%
       with the carried split at 8.35 dB
   * - Weights (``weights``)
     - Plan ``uneven`` at 8.2 dB, spread of the four EVMs
     - 0.15 points assumed, 0.09 from the meters, both at 8.38 dB

Candidate for the next build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate (``proposed``) keeps the two stages, allocator, merge and
guaranteed shares of the present design and changes the following:

* Span and placement. Pulses are 128 samples long, placed at the peak's
  quarter-sample position.
* Admission. Above 3/4 of the allowance the cancellation level is raised in
  eight steps up to 2 dB above the threshold, in sixteenths of a pulse.
* Bucket and fast meter. The allowance follows the lower of the slow meter
  (leak shift 17) and a fast meter (shift 13), and the bucket is clamped to
  at least 3/4 of the allowance.
* Carried split. The group 0 share of the raw composite is applied to the
  excess plus the cancellation already made, less group 0's own.
* Weights. These follow the meters and budgets. The rows above use assumed
  weights, which leave the PAPR unchanged (``weights`` scenario).

Its float figures lose 0.16 dB on ``mixed`` and 0.20 dB on ``single100``
against the present design at its best threshold. In return the PAPR stays
within 0.1 dB from 6.6 to 7.8 dB, 4 dB less cancellation falls between the
carriers on ``mixed``, carrier 1 stays within its budget after the power
drop, and group 1 no longer cancels what group 0 was refused.

Of this candidate, the fast meter, a bucket hold and a split against the
raw composite were built in a reviewed form (see *CFR cancellation*, section
EVM budget gate), and the span, placement, admission and weights were not.
A review of the candidate as first written found the problems below. Its
specification must solve them before its RTL is written. Their figures come
from the review's analysis and were not run in the study.

* Saved credit after a power step (high). The clamp holds the bucket at 3/4
  of the slow meter's allowance, which follows the old power for hundreds of
  clocks after a 10 dB drop, so the unspent quarter can be spent at once
  (about 4.2% EVM at a 2.5% budget). The ``drop`` run does not reach this
  case. The unspent allowance must be tied to the fast meter, for example
  capped at the fast meter's allowance less the bucket.
* Threshold monotonicity (medium). With a quarter of the allowance left, a
  0.25 dB lower threshold can leave a peak at 1.3 times the threshold 0.11
  dB above the old one, and small peaks between the thresholds raise the
  step. The step must be chosen from the peak against the remaining
  allowance, and the admitted part rounded up to the reachable level.
* Carried split (medium). The owner is still taken from the stage 0 split,
  so a group 1 generator can be held by a pulse with all parts zero, a group
  with room can cancel more than the excess, and a zero coefficient still
  requests its carried part.
* Merge window (medium). A merge length of at most 16 cannot cover the main
  lobe of a 128-sample pulse (about 77 samples at 20 MHz), so two peaks 17
  to 38 samples apart can each be over-cancelled by up to 1.7 times.
* Consistency (medium and low). The allocator decision was given at both 11
  and 13 clocks after the peak. The budget refusal, the charge bound (short
  by 1 LSB\ :sup:`2` at gamma (1, 12), eps 127, r 12), the slot 0 pulse at
  k = 1, the 64 table read ports, the reset value of ``PULSE_SPAN`` and the
  flush length after a clear or reset must each be stated once and agree. A
  group 0 guaranteed share of 8 or more starves group 1.
* Open definitions. When the weights are read, whether a zero coefficient
  strobes a refusal, whether the meters leak during a clear, and the pulse
  table window at a span other than the default.

Tests of the closed loop
------------------------

These tests run on the whole top level with the adaptation engine
connected. The power amplifiers, the RF switch and the observation receiver
are the testbench models of ``dv/tb/loop.py`` (a PA with memory, AM/AM and
AM/PM, a switch that passes the previous branch or noise until it settles,
and a receiver with integer and fractional delay, gain, phase, noise and
16-bit saturation). The scheduling, corner-case and containment tests in
``dv/tests/top_sched`` use a simpler observation source, the selected
branch's DAC output delayed by a clock, compressed and scaled. The
scheduler's expected grants come from ``dv/model/sched.py``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Case
     - What the test shows
     - Status
   * - Convergence
     - From identity coefficients, written over the coefficient window and
       built with ``ENG_BR_CMD.BUILD``, ten accepted adaptations lower the
       adjacent-channel leakage, measured by Welch PSD through the PA model,
       by at least 20 dB, on every branch of the four-branch build, with
       2,048-sample captures.
     - built, ``top_loop/test_drive.py``, which adapts every branch at
       full drive (see `Tests of peaks, windows, phase and drive`_). The
       same claim at a lower drive, one branch per simulation, is no longer
       run, because it repeated this one on the same build.
   * - Solve against lstsq at the top level
     - The capture of an accepted slot is held and read back over APB, the
       reference builds ``Phi`` and ``e`` bit-true from it, and the
       coefficients read back are bit-true against the model and within the
       accuracy bound of *Adaptation engine* against lstsq.
     - built, ``test_loop_sweep.py``, one slot per size and branch count
   * - Sweeps
     - 8 and 24 terms at 2,048 samples, 24 terms at 1,024 and 8,192
       samples, 40 terms at 1,024 samples in a build with
       ``CFG.max_basis`` 40, and builds with one to four branches, each
       with an accepted adaptation checked against lstsq.
     - built, ``test_loop_sweep.py``. The two-, three- and four-branch
       builds run the 24-term point at 1,024 samples, the smallest slot of
       the sweep, because each build needs one complete slot only. The
       four-branch point runs on the shared ``sdf_top`` build and checks the
       last branch. The 40-term point runs one slot at 1,024 samples, the
       shorter capture of the sweep, which still holds 25 samples per term
       and halves the length of every accumulation pass.
   * - Slot time
     - One slot at 24 terms and 8,192-sample captures ends within 147,456
       clocks, measured from the write that starts the grid to the outcome
       record of a slot whose builder ends at once.
     - built, ``test_loop_slot_time.py``, 115,385 clocks
   * - Idle engine
     - With adaptation off the switch never strobes, no branch is owned and
       the DAC outputs are those of the open loop.
     - built, ``test_loop_idle.py`` (one and four branches)
   * - Scheduling bound and shares
     - With every branch requesting, the branch at every switch strobe
       matches the model over 65 slots, every wait is within the bound, and
       the shares over 64 slots are within 5 points of the stated shares,
       for equal weights, 2,1,1 at bound 4, 4,2,1,1 at bound 8, and 15,1,1,1
       and 15,15,1,1 at bound 4. A branch whose slots are all refused keeps
       its turn.
     - built, ``test_sched_equal.py``, ``test_sched_weighted.py``,
       ``test_sched_heavy.py``
   * - Capture refusals
     - Silent and low-power captures, observation saturation and a drop of
       ``obs_valid`` give their outcomes and change no coefficient.
     - built, ``test_engine_refusals.py``
   * - Trips and resets in a slot
     - A trip in the capture and in the solve is refused with no coefficient
       change. A hard reset and a soft reset in a slot and in a bank swap
       leave the bank and the store consistent, with an APB access in the
       first clock after each reset.
     - built, ``test_engine_trips.py``, ``test_engine_resets.py``
   * - Ownership
     - A branch whose table was loaded entry by entry is refused. While the
       engine owns a branch, shadow writes and software swaps complete with
       ``PSLVERR``. Adaptation disabled in mid-slot cancels the swap, and a
       software load and swap afterwards succeed.
     - built, ``test_engine_ownership.py``
   * - Swaps of other branches in a slot
     - Branch 0 adapts alone in two consecutive slots with a settle of 128
       clocks, and the second slot is cancelled in its capture. From the
       settle of the first slot to the capture of the second, branches 2
       and 3 swap every 40 clocks on average (330 swaps), and each swap is
       followed by a ``BR_STATUS`` read placed in the swap's last busy
       clock or in the clock of its flip. ``SWAP_BUSY`` is high with the
       old bank until access clock 4 plus 65 clocks of the ``BR_CMD``
       write, and the bank has flipped one clock later, for every swap.
       A swap of branch 0 in each period while the engine owns it
       completes with ``PSLVERR`` (165 writes). The outcomes, readback
       registers, coefficients, event flags, bank status, 96 LUT words of
       the active bank and the switch strobes of branch 0, and the DAC
       output of branches 0 and 1, are the same as in a run without the
       swaps. The swaps start in ``ST_WAIT_BANK`` to ``ST_READY`` except
       ``ST_SOLVE_WAIT`` (bins ``state[1]`` to ``state[5]`` and
       ``state[7]`` to ``state[9]`` of ``seq_swaps``).
     - built, ``test_engine_swap_states.py``, 42 s of simulation
   * - Soft resets of the slot's branch
     - Branch 0 adapts alone. A soft reset 600 clocks before the end of a
       full slot, after the solve, a soft reset in the alignment of a
       3,072-clock slot, held into the start of a 256-clock slot, and a
       short slot after them. The first three slots end with
       ``OUTCOME_TRIPPED`` as records 1, 2 and 3, the first with
       ``ENG_BR_NERR`` set and the others with the readback of a slot that
       did not align. None of them swaps, the coefficients, ``ENG_BR_STATUS``
       and the active bank are unchanged, the slot that starts in soft
       reset never turns the switch, and the short slot after them ends
       with ``OUTCOME_TIMEOUT`` as in any 2,048-clock slot. The DAC output
       of branches 1 to 3 is the same as in a run without the soft resets.
       The resets fall in ``ST_WAIT_BANK``, ``ST_ALIGN`` and ``ST_READY``
       (bins ``state[1]``, ``state[4]`` and ``state[9]`` of
       ``seq_soft_resets``).
     - built, ``test_engine_soft_reset_states.py``, 45 s of simulation
   * - Consecutive slots and retune
     - One branch alone gets consecutive slots, and the active table after
       each swap is the one its slot built. A carrier is retuned and
       disabled on one branch while the others adapt.
     - built, ``test_engine_slots.py``
   * - Divergence that blocks its own detection
     - A clipped capture after a swap rolls the branch back, and a silent
       one leaves the comparison pending.
     - built, ``test_engine_rollback.py``. The alignment-refusal and trip
       cases run only in the sequencer's unit test, where
       ``rollback_on_divergence`` (``test_job_seq.py``) also shows that an
       ambiguous alignment rolls back a pending table.
   * - Fault containment
     - A clipped capture, a diverging solve and a PA trip on one branch
       leave every other branch's DAC output bit-identical to a run without
       the fault, sample by sample over the whole run.
     - built, ``test_contain_capture.py``, ``test_contain_trip.py``
   * - Linear gain hold at the top level
     - Coefficients scaled by 1.1 and rotated, then adaptations restore the
       programmed gain.
     - built, ``test_loop_gain_drift.py`` (branch 0, three adaptations,
       then two after the scaling, with the DAC output's gain checked
       against the model)
   * - Coefficients and table change together
     - Between the store's commit and the bank's flip after a slot-end
       swap, ``ENG_BR_STATUS`` shows the old ``CUR``, and a coefficient read
       waits for the flip and returns the new value, which the bank status
       read after it matches.
     - built, ``test_engine_status.py``

Tests of peaks, windows, phase and drive
----------------------------------------

These top-level tests sit beside the other tests of their feature: the CFR
tests in ``dv/tests/top_bittrue``, the window and late-slot tests in
``dv/tests/top_sched``, the drive and louder tests in ``dv/tests/top_loop``
and the phase sync tests in ``dv/tests/top_sync``. Each checks one rule of
the unit documents on the whole block, with the expected values from the
reference model or from an independent computation. The one-branch build
runs the CFR tests, and the four-branch build runs the others. You can run
one of them with ``PYTHONPATH=dv python3 -m pytest -p common.sim`` and its
path, for example ``dv/tests/top_sync/test_phase_sync.py``.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Claim
     - Status
   * - ``test_cfr_empty_peaks.py``
     - A stream of peaks whose coefficients all round to zero (an excess of
       (1, 0) at a CFR weight of 0x2000 on four group-0 carriers, group 0
       guaranteed two generators) with a real peak every fifth lobe. Both
       stages take no generator and drop no peak, every real peak leaves at
       the level of a run without the empty peaks, and both runs match the
       model bit for bit with every counter.
     - passing (one-branch build)
   * - ``test_cfr_near_empty_peaks.py``
     - The same stream with each quiet lobe trimmed so that every part of
       its coefficient is one LSB (at most 1 in both components, not zero).
       Taking a part of one LSB as one that carries no pulse, both stages
       must take no generator for such a peak and drop no peak, stage 0 grants exactly the real peaks that it
       grants without the one-LSB peaks, every real peak leaves within 4
       LSBs of that run, and both runs match the model bit for bit with
       every counter. It shares the one-branch build and runs in about
       10 s.
     - expected failure: stage 0 grants 26 of the 51 real peaks and drops
       125 peaks of group 0 (README, known issues)
   * - ``test_bittrue_*`` (existing)
     - The stage 1 budget gate decides with stage 0's charge on the same
       peak, and the hold level follows ``h = max(3, lambda - 9)``. The
       model carries the charge, so the existing bit-true tests compare it.
     - passing for ``test_bittrue_one_branch.py`` (12 cases) and
       ``test_bittrue_four_branches_cfr.py``. The other four-branch bit-true
       files were not run with the carried charge.
   * - ``test_status_windows.py``
     - Around a slot-end swap, coefficient window reads, ``ENG_BR_STATUS``
       and ``BR_STATUS`` read back to back never show the new coefficients
       or coefficient state beside the old active bank, or the reverse.
     - passing
   * - ``test_late_slot.py``, ``busy_through_late_start``
     - A trip in clock ``E - 1`` of a short slot, while its solve runs and
       its table is still on trial, stops it with ``OUTCOME_TRIPPED`` in
       ``X = E + 1``. A build requested on branch 1 during the slot takes
       the boundary ``E + 1`` and starts late. In clock ``X + 1``,
       ``ENG_SLOT_STATUS`` shows ``BUSY`` and branch 1, and the build
       records ``OUTCOME_OK``. A first slot with ``ENG_ERR_RATIO`` 0 gives
       the clock of the solver's error check, the short slot ends three
       clocks before it, and a spike on the carrier input over
       ``BR_PROT_PEAK_LIMIT`` places the trip. ``E`` of the first slot is
       taken from its ``SWAP_DONE`` event in the flip clock ``E + 66``.
     - passing
   * - ``test_late_slot.py``, ``slot_after_stop_not_charged``
     - The same stop without the build, with ``TRIP_CLEAR`` so that
       ``TRIPPED`` is high in ``X`` and ``X + 1``, the first two clocks of
       the next slot, and low from ``X + 2``. That slot is granted in
       ``E + 4``, so it does not start late, and it records
       ``OUTCOME_OK``. An adaptation slot that starts late needs a grant
       before the stop, which only the sequencer unit test
       ``late_slot_after_rollback`` sets up.
     - passing
   * - ``test_phase_sync.py``
     - After a soft reset of branch 2 and an ``NCO_SYNC`` of carrier 0 on
       every branch, all four branches carry a constant-input tone with the
       loaded phase, bit for bit against the model, from access clock 198
       on. The same holds for a sync that starts in the clock after the
       write that releases branch 2. A sync of one carrier on two branches
       in mid-stream matches the model with the phase step at the combiner
       output in access clock 16, and the other carriers and branches match
       the model without it.
     - passing, all three cases
   * - ``test_drive.py``
     - Every branch adapts ten times from identity in one run at a drive
       where every 2,048-sample capture peaks at node 56 or more, with the
       saturation of the loop PA models raised 1.6 times so that they
       compress by about 1 dB there, and the ACLR, by Welch PSD through the
       PA model, falls by at least 20 dB.
       Branch 2 carries two 20 MHz carriers at -100 and +100 MHz. Then a
       20 MHz carrier is enabled at +30 MHz on branch 0, whose table is in
       service, and four later adaptations bring its ACLR 20 dB below the
       identity ACLR of the louder signal, computed from the model's
       composite.
     - passing at the reset ``ENG_STEP_LIMIT``. Every branch was accepted
       in 10 of 10 slots with the ACLR falling by 25.9 to 30.3 dB, and
       branch 0 in 4 of 4 with the extra carrier, in 1,212,416 clocks. It
       also keeps the convergence claim of the test plan for every branch.
   * - ``test_louder.py``
     - On the one-branch build, a table adapted four times to one wide
       carrier whose captures peak at node 30, with the saturation of the
       loop PA model lowered to 0.8 times and ``ENG_STEP_LIMIT`` at its
       reset value, meets the same carrier at a gain of 1.9, where every 2,048-sample
       capture peaks at node 56 or more. Within 8 slots at least 3
       adaptations are accepted, the fit node read from the node words of
       the coefficient window lies above 56, and the ACLR falls below that
       of the quiet table at the louder drive.
     - passing at the reset ``ENG_STEP_LIMIT``. The quiet carrier adapted
       in 4 of 4 slots with fit node 31, and the louder signal in 3 of 5
       slots with fit node 58, the ACLR moving from -31.5 to -32.6 dBc in
       278,571 clocks. The small gain is listed in the known issues.
   * - ``test_sync_model.py``
     - The frame and clock forms of the combiner model agree on a sync in
       traffic, in the first clock after ``clear`` and during ``clear``.
     - passing (no simulator)

Tests of the engine units
-------------------------

These tests are written from *Adaptation engine* and drive each unit
through its ports (``dv/tests/engine``), with the capture unit and the coefficient bank replaced
by testbench models. The reference model computes every fixed-point result
exactly and every FP32 result with the same operations in the same order,
so all results compare bit for bit unless a tolerance is named.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Case
     - What the test must show
     - Status
   * - Alignment on a linear channel
     - Random fractional delays, gains and phases at 30 dB SNR on NR-like
       signals, with capture lengths 1,024, 2,048 and 8,192. Every
       register of the result is bit-true, and the delay and gain are
       within the alignment tolerances.
     - partly: the delays form a grid (eighths, 0.3, 0.502 and 0.55 at
       several integer delays) rather than random draws. The channel is
       the PA model of a loop branch and the receiver model, and its true
       delay and gain come from a float64 least-squares fit of the
       noise-free chain. ``test_align_tolerance.py`` checks the tolerances
       and their conditions on the model in 151 tests of three carrier
       plans (one 100 MHz carrier at 0 or 170 MHz, and four carriers). One
       case misses by 0.0009 sample and is an expected failure.
       ``test_align_tolerance_rtl.py`` runs 59 cases on the unit, bit-true
       against the model and within the tolerances.
       ``test_align_smoke.py`` checks its 8,192-sample case against the
       tolerances, and its 2,048-sample cases, whose window is below 2,048,
       against a delay error of 3/16 sample
   * - Alignment refusals
     - A peak on the first and on the last lag gives the edge outcome,
       uncorrelated noise gives the weak outcome, and a lag range or basis
       count that does not fit gives the bad-settings outcome.
     - built, ``test_align_smoke.py``. ``test_align_tolerance_rtl.py``
       also checks peaks on and beyond each edge and a quality just above
       and below the capture's correlation, on the model and the unit
   * - Alignment on narrow carriers
     - One 20 MHz carrier alone and the four-carrier plan, at 13 delays
       across lags 0 to 63. Every result is bit-true, the four-carrier plan
       is within the alignment tolerances, and the single carrier is within
       the wider delay limit of narrow plans or refused as ambiguous.
     - built, ``test_align_plans_rtl.py`` on the unit against the true
       delay of the channel, ``test_spaced_and_narrow``
       (``test_align_tolerance.py``) on the model at 7 delays.
       ``scripts/gen_align_taps.py --sweep`` covers 13 plans on flat
       noise carriers
   * - Alignment on fringes close to the peak
     - Pairs of 20 MHz carriers at -100 and +100, -138.24 and +138.24, and
       -200 and +200 MHz, at 13 delays across lags 0 to 63. Every result is
       bit-true, and every delay is within the alignment tolerances or
       refused with ``OUTCOME_ALIGN_WEAK`` and ``ambiguous`` set. Before
       the side-peak check, 11 of the 13 delays of the -200 and +200 MHz
       pair were accepted 1.8 to 1.9 samples off, and a delay of 12.08 on
       the -138.24 and +138.24 MHz pair was accepted 2.67 samples off.
     - built, ``test_align_ambiguous_rtl.py`` on the unit (the 12.08 case
       alone in ``pair138_fringe``). ``test_far_pair_found_or_refused``
       and ``test_spaced_and_narrow`` (``test_align_tolerance.py``) run the
       -200 and +200 and the -100 and +100 MHz pairs on the model
   * - Alignment with a held delay
     - The three pairs above, one 20 MHz carrier and the four-carrier plan,
       at three delays (9.6 and 56.3, which the -200 and +200 MHz pair was
       accepted at one fringe off before the side-peak check, and 12.08,
       which the -138.24 and +138.24 MHz pair was), each without
       and with a held delay of the true delay rounded to eighths, on a
       branch whose neighbours hold a valid delay far off. Every result is
       bit-true and within the tolerances or refused as ambiguous, every
       alignment is within its clock bound, and with the held delay the
       -100 and +100 MHz pair and the four-carrier plan are never refused.
       Held delays whose nearest lag is on or beyond an edge end with the
       edge outcome. Held delays up to 1/4 sample from the true delay on
       either side are found within 1/8 sample from one of the two lags
       around them, result and stream bit-true: ``8 D + 3`` eighths with
       ``D + 0.6`` and ``D + 0.625``, and ``8 D + 4`` with ``D + 0.30``.
     - built, ``test_align_held_rtl.py`` on the unit (under a minute
       per plan, and ``held_lag_edges`` with ``held_lag_below_half`` in
       one simulation). ``test_held_below_half`` (``test_align_tolerance.py``) runs
       the three plans on the model with ``8 D + 3`` at fractions 0.53 to
       0.623 and with ``8 D + 4`` at 0.25 to 0.375.
       ``scripts/gen_align_taps.py --sweep --held`` covers every plan at
       384 delays outside CI, and ``--held-offset 1.5`` and ``-1.5`` move
       the held delay 1/8 to 1/4 sample off
   * - Capture unit
     - Fill and read back through the alignment port and the host port,
       every refusal at and just past its limit with its precedence, cancel
       around ``done``, hold and free, and a capture beside a read of the
       other buffer. A full buffer 0 retired with ``cfg.hold`` set in the
       clock of the retire and cleared in the next is held and reads back
       over the host port. A consuming buffer 1 is freed by a retire
       without hold (the host read is then refused) and held by one with
       hold, and a cancel with no capture running moves no buffer.
     - built, ``test_capture.py``
   * - Observation scheduler
     - Every grant of random decisions against the scheduler model, in the
       four-branch and one-branch builds, and the bound proved by
       SymbiYosys (``make formal``, abc pdr, four branches, bound 4, any
       weights and requests).
     - built, ``test_obs_sched.py`` and ``dv/formal/sched``
   * - Job sequencer
     - Slot order, the swap and commit clock, timeout, every refusal and
       its action, rollback on divergence, disable and trip in a slot,
       consecutive slots, builds between slots, no free buffer, a capture
       whose ``done`` meets a cancel, a build during a pending comparison,
       settings held for the slot, a trip during a trial, a trip or soft
       reset in clock ``E - 1`` of a solve (``OUTCOME_TRIPPED`` and the
       rollback in ``E + 1``), and a build slot and an adaptation slot that
       start late behind a rollback (``BUSY`` and ``BRANCH`` in every
       clock, no trip charged from the rolled-back table), with the units
       played by the testbench. ``random_events`` runs 20,000 clocks of
       256-clock slots with random unit times and refusals, trips and soft
       resets (seven slots in ten with one aimed at clock ``E - 3``,
       ``E - 2`` or ``E - 1``),
       enables, builds and scheduler latencies of 0 to 2 clocks. It checks
       ``BUSY`` from every grant to the slot's ownership, and the grid's
       assertions check that no grant meets a waiting one.
     - built, ``test_job_seq.py``
   * - Job sequencer in every state
     - Four slots that pass through every state: an adaptation of branch 0,
       one of branch 1 with fast units whose solve waits for the commit
       before it, a build of branch 0 whose load waits for the commit of
       slot 2, and a slot of branch 1 whose solve ends with
       ``OUTCOME_ERROR_GREW``. The run is repeated 33 times with branches 2
       and 3 busy for 65 of every 66 clocks, shifted by one clock each
       time, so a swap of another branch starts in every clock of the
       slots. Every event of the sequencer (commands, strobes, ownership,
       status and records) is in the same clock as in the run without the
       swaps, and no command goes to branches 2 and 3. A second test soft
       resets the slot's branch for two clocks inside each of its states,
       in the same four slots without the rollback. Each adaptation slot
       ends with ``OUTCOME_TRIPPED``, the running unit cancelled and no
       swap or rollback, the build
       slot swaps with ``OUTCOME_OK``, and the next slot of the branch
       swaps. The two tests hit every bin of ``seq_swaps`` and of
       ``seq_soft_resets`` except ``ST_IDLE`` of the soft resets.
     - built, ``test_job_seq_states.py``, on the build of
       ``test_job_seq.py``, 17 s of simulation
   * - Engine registers
     - Reset values, access types, unmapped neighbours, ``pprot`` rules,
       the build and free commands and the coefficient and capture windows.
     - built, ``test_engine_regs.py``
   * - Held delay register
     - Reset value, writes with unused bits and a single byte strobe, the
       copy in ``eng_cfg``, learning from a successful slot record and not
       from a failed one, a slot that took a held delay or a slot after a
       write, a write that meets a slot record in access clock 3, a write
       to ``ENG_LAG`` that clears every ``VALID``, and soft reset, which
       keeps the delay. On the top level, a write and readback, the delay
       set by the first accepted slot, the second slot taking it
       (``HELD``), soft reset and ``ENG_LAG`` on one branch.
     - built, ``test_engine_lag.py`` on the register file (seconds) and
       ``top_loop/test_loop_held_lag.py`` on the four-branch top (about
       150 s), which shares the build of ``test_drive.py``
   * - Accumulator sums
     - Basis counts 8, 24 and 40 with random tables and lags, random and
       full-scale captures (every part at -32768) of 8,192 samples. Every
       sum, exponent and workspace word is bit-true, and no accumulator
       overflows. Every word is written once, in the order of ``q``.
     - built, ``test_basis_accum.py`` (1 to 40 terms, full-scale 8,192-sample
       capture)
   * - Reciprocal and reciprocal square root
     - Every seed table entry, both ends of every interval and random
       inputs. Results are bit-true and within 2 ulp of float64.
     - exercised only inside the solves of ``test_solver.py``, no sweep of
       every seed entry
   * - Solve against lstsq
     - Basis counts 8, 24 and 40 and capture lengths 1,024, 2,048 and
       8,192, a one-carrier branch with nearly collinear memory terms, and
       ``ENG_LAMBDA`` above zero against lstsq on the augmented system.
       Every FP32 word is bit-true against the model, and the relative
       error against ``numpy.linalg.lstsq`` is within the stated bound,
       with the ratio of error to bound reported.
     - built, ``test_solver.py`` (on the RTL at 8, 24 and 40 terms with 1,024
       and 2,048 samples, in the model at every listed size)
   * - FP32 adder
     - Sums and differences of every pair of infinite, NaN, zero, largest
       and subnormal operands, and of 2,000 random finite pairs at close
       and distant exponents, bit-equal to the engine's arithmetic model.
     - built, ``test_fp_add.py``
   * - Solver refusals
     - A silent term, a duplicated basis entry, a pivot just below and
       just above ``ENG_PIVOT``, a step just above ``ENG_STEP_LIMIT`` and
       a normalized error just above ``ENG_ERR_RATIO`` give their outcomes
       and change no coefficient.
     - built, ``test_solver.py`` (``refusals``, ``edge_solves``,
       ``step_limit``)
   * - Linear gain hold
     - Coefficients scaled by 1.1 and rotated by 0.3 rad are brought back
       to the programmed gain in one solve, bit-true.
     - partly: the gain hold is bit-true in every solve of ``test_solver.py``
       and checked against float64 in ``test_solver_smoke.py``, the scaled
       and rotated case is not run
   * - LUT build
     - Random coefficients with every power, bit-true entries in the
       write order, a saturating entry that gives the diverging outcome
       and no swap, and an engine port that answers with an error.
     - built, ``test_lut_builder_smoke.py`` against a numpy float32
       evaluation and a model of the engine port
   * - LUT clamp above the fit node
     - Fit nodes below, at and above the first node that passes the entry
       range, with the clamped count, the phase of clamped entries, the
       held entries above the node limit, a NaN and an infinity, and the
       count recorded in ``ENG_BR_OUTCOME.CLAMPED``.
     - built, ``test_lut_builder_smoke.py`` (``saturation``),
       ``test_job_seq.py`` (``clamped_count_recorded``) and the model tests
       of ``test_loop_saturation_model.py``
   * - Held nodes
     - A table clamped from node 52 of one LUT meets a fit node of 56 and
       builds, while a clamp one node below the held node of its LUT, a
       held node of 64 in that LUT alone, or coefficients from software
       refuse the build. The held node of every LUT follows the run of
       clamped entries that ends at node 63, and a LUT that clamps at nodes
       0 to 11 only and then fits gives ``L + 1``, so its clamps still
       refuse when that table is in service.
     - built, ``test_lut_builder_smoke.py`` (``held_node``), bit-true
       against the float32 evaluation
   * - Model loop near full drive
     - Ten adaptations from identity at a capture peak node of 56 or more
       with the PA compressing lower the ACLR by 20 dB on every branch, and
       a table adapted at the closed-loop drive adapts to the louder signal.
     - built in the reference model only, ``test_loop_drive_model.py``
   * - Step limit and drive level
     - The first steps from identity on the ten loops of the step table
       (*Job sequencing and adaptation rules*, section Step limit and drive
       level) and on 16 drives from node 30 to 60 pass the reset limit,
       also with a delay off by 1/8 sample, and steps with a delay off by
       1/4, 1/2 or one sample or a compressed observation end at the step
       limit. Every ``step`` lies between a quarter of and once the
       float64 diagonal energy. At the reset limit the quiet carrier of
       ``test_louder.py`` is accepted in four slots from identity that
       lower the ACLR by 10 dB or more.
     - built in the reference model only, ``test_loop_step_limit_model.py``
   * - Step limit in the solver
     - First captures of the quiet and louder carriers, sound and faulty,
       give the model's outcome and workspace words at the reset settings.
       A limit equal to the step passes it, and a limit one ulp below it
       or a NaN limit refuses it.
     - built, ``test_solver.py`` (``step_limit``)
   * - Coefficient store and window
     - Commit, rollback with and without a previous half, host writes
       while the engine owns the branch and during a build, terms beyond
       ``CFG.max_basis``, and a software build from identity.
     - built, ``test_solver.py`` (``store_operations``), without a software
       build at the top level
   * - Node words
     - Reset values of both halves, writes of the four node words with a
       held node above 64 and ignored bits, refused writes to the previous
       half and while the engine owns the branch, the reset by a
       coefficient write, the nodes of a slot commit and of a rollback, and
       the held nodes of a software build's commit, against the model and
       on the ``fit_node`` and ``held_node`` ports.
     - built, ``test_solver.py`` (``node_words``)
   * - Clock counts
     - Every unit meets its clock bound at 24 terms and 8,192 samples, and
       the slot time at 40 terms fits 280,000 clocks.
     - measured at 24 and 40 terms in ``test_solver.py`` and
       ``test_basis_accum.py``. The accumulator bound is measured at the
       latest first sample for 6 to 17 and 40 terms over 512 samples
       (``timing_sweep``) and fails for 1 to 5 terms as a known issue
       (``timing_one_pass``)
   * - Cancel in every state
     - ``cancel`` in each clock of a short run of every unit returns it to
       idle with no ``done``, no workspace or bank write after it, and a
       clean next run.
     - partly: one cancel per unit in ``test_solver.py``,
       ``test_basis_accum.py`` and ``test_lut_builder_smoke.py``

Formal proofs
-------------

``make formal`` runs SymbiYosys on every file of ``FORMAL_PROOFS`` in the
Makefile and fails on anything short of a pass, a time-out or an undecided
proof included. Each proof reads the RTL as it is built, with ``SYNTHESIS``
defined so that the simulation checks stay out, and places the units in a
harness of its own under ``dv/formal``. The harness works out the property
from the ports of the units (for example its own hold count per pulse
generator, taken from the grants) and checks it with immediate assertions in
every clock. A few assertions also tie the harness state to a register of the
unit, which makes the property inductive. These lemmas are proved with the
rest. Every input is free unless the table names an assumption, and every
proof starts in reset and lets ``rst_n`` fall again in any later clock. The
RAMs are replaced by the stand-ins in ``dv/formal/common``, whose read words
are free, because every property here concerns addresses and control.

Some proofs cut registers whose values the property does not depend on, with
the Yosys ``cutpoint`` command in the proof script. A cut register takes a
free value in every clock, so the proof covers every value that the register
can take and holds for the design as built. Where the property needs a little
of the cut register's behaviour, the harness assumes exactly that much, and
the table names it.

Each proof is written once more as concurrent SVA in the RTL, so that the
same property is checked in every simulation of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 18

   * - Property
     - Units and sizes
     - What the harness checks
     - Assumptions
   * - No pulse generator is assigned two peaks, and a group's guaranteed
       share is never taken by the other group
     - ``sdf_cfr_alloc`` as built: eight generators, two groups, a span of
       32 clocks (``dv/formal/alloc``)
     - A grant goes only to a generator that was free in the deciding clock
       by the harness count (busy from clock ``A`` to ``A + 30 + s``). A
       peak is granted exactly when the free generators outnumber the other
       group's unused share, with the shares clamped group 0 first, and is
       otherwise dropped to its own group. Clear ends every hold.
     - none
   * - The actuator never reads a mix of two banks
     - ``sdf_coef_bank`` with ``sdf_coef_swap``: 12 terms, 64 entries, two
       samples per clock (``dv/formal/bank``)
     - Every point-RAM read of a clock addresses the bank that was active
       when its index was registered, one clock earlier, and the response
       reports the bank and bypass state of that clock. No point-RAM or
       replica write lands in the active bank or in the bank that a
       point RAM reads in the same clock. The rollback
       copy is read from the active bank in entry order, and a table
       rollback state always has a whole copy behind it.
     - no swap or rollback while the bank is busy, which the register file
       refuses
   * - Every requesting branch is served within its bound
     - ``sdf_obs_sched``, four branches, every bound from 0 to 15
       (``dv/formal/sched``)
     - A requesting branch is granted by its ``B``-th requesting decision,
       where ``B`` is the bound of that decision (1 for 0). Every decide is
       answered three clocks later, with a grant exactly when a branch
       requests, and only to one that does.
     - decides at least two clocks apart, which ``sdf_job_seq`` asserts in
       simulation. The bound is never lowered and at most ``B`` branches
       request at a decision, the conditions of *Observation scheduler*,
       section Deadlines and the bound. The credits are cut, because the
       deadline override alone keeps the bound.
   * - A capture is never overwritten before it is consumed
     - ``sdf_job_seq`` and ``sdf_capture``, two branches, ``max_capture``
       1,024 (``dv/formal/engine``, ``PROVE_CAPTURE``)
     - A buffer that ended its capture full or held is not written until
       the sequencer or a host free releases it, and a held buffer needs
       its second release. Every start of the sequencer finds the capture
       idle and its buffer free, every consume names a full buffer, and
       every retire a full or consuming one.
     - every decide is answered three clocks later with a grant to a
       requesting branch, a host free is a retire of a held buffer in a
       clock the sequencer leaves idle, and a build is asked only for a
       branch the engine does not own. The capture word counters, the settle
       and slot counters and the latched capture length are cut, so every
       capture length, settle time and slot length is covered.
   * - Every granted slot ends in exactly one outcome record
     - as above (``PROVE_RECORD``)
     - An adaptation slot starts only for the branch of the waiting or
       present grant, and a build slot only for a branch that asked for a
       build. Every record belongs to the running slot of its branch, the
       first one closes it, and no slot ends without one. Decides never come
       in consecutive clocks. Lemmas tie the harness state to the slot grid
       and the sequencer state, and k-induction proves them with the rest.
     - as above, except that the slot counter is not free. The harness lets
       it count down from any length of three clocks or more, which holds
       every length that ``ENG_SLOT_LEN`` gives.
   * - No grant meets an earlier grant still waiting to be taken up
     - as above (``PROVE_GRANT``)
     - A grant never comes while ``grant_ready`` of the slot grid is set, and
       a boundary never finds ``grant_ready`` or ``build_slot_ready`` set.
       In fact ``grant_ready`` never rises, so an adaptation slot never
       starts late, and a build slot waits only behind a stop that has
       lasted at most three clocks. Lemmas bound the wait of a stopping slot
       by the bank, the ownership age and the store, tie the bank and store
       that block it to the start of the slot, and tie the decides in
       flight, the waiting slots and a stop that runs past a boundary to the
       slot counter, so k-induction proves the checks for every depth.
     - as for the capture proof, except that the slot counter is not cut, so
       every slot lasts 256 clocks or more. A bank stays busy for at most 65
       clocks in a row, and turns busy only in the clock after a bank
       command of its branch or while the engine has held the branch for
       fewer than two clocks (a host command). Every ``OP_COMMIT`` and
       ``OP_ROLLBACK`` sends its ``done`` within 100 clocks of its start.
       These are the limits of *DPD and PA protection*, section Swap and
       rollback, and *Adaptation engine*, section Timing of the solver.

The engine harness replaces the capture checks with a stand-in whose finish
strobe and outcome are free, so that any capture result is covered, and the
stand-in finishes only a capture that it has loaded. The coefficient banks,
the scheduler, the alignment, accumulator, solver and builder are not in the
engine harness. Their answers and ``swap_busy`` are free inputs, which covers
every timing they can have.

The grant proof holds only while the bank and the store keep their times,
because a stopping slot that waits longer than a slot would meet the next
grant. With the limits above the wait is at most 101 clocks, and only a stop
early in its slot can wait that long, because the bank and the store are
busy only with the commands of the slot before and of the host.

Every proof of this table is in ``FORMAL_PROOFS``. You can run one alone
with ``sby -f -d build/formal/sdf_engine_capture
dv/formal/engine/sdf_engine_capture.sby`` from the repository root.

Proof results
~~~~~~~~~~~~~

Measured on a shared machine whose load average was 5 to 30 on eight cores,
so the clock times are up to several times those of an idle machine. The
processor time is the one that SymbiYosys reports. The scheduler and engine
figures come from single ``sby`` runs of the files in ``FORMAL_PROOFS`` (the
grant files pinned to two cores), and the allocator and bank figures from an
earlier ``make formal`` on the same files.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Proof
     - Result
     - Clock time
     - Processor time
   * - ``dv/formal/sched/sdf_obs_sched.sby``
     - proved by abc pdr for every depth
     - 338 s
     - 282 s
   * - ``dv/formal/alloc/sdf_cfr_alloc.sby``
     - proved by abc pdr for every depth
     - 44 s
     - 12 s
   * - ``dv/formal/alloc/sdf_cfr_alloc_cover.sby``
     - every cover reached within 9 steps
     - 4 s
     - 1 s
   * - ``dv/formal/bank/sdf_coef_bank.sby``
     - proved by abc pdr for every depth
     - 25 s
     - 6 s
   * - ``dv/formal/bank/sdf_coef_bank_cover.sby``
     - every cover reached within 67 steps
     - 10 s
     - 5 s
   * - ``dv/formal/engine/sdf_engine_capture.sby``
     - proved by abc pdr for every depth
     - 10 s
     - 3 s
   * - ``dv/formal/engine/sdf_engine_capture_cover.sby``
     - every cover reached within 17 steps
     - 13 s
     - 5 s
   * - ``dv/formal/engine/sdf_engine_record.sby``
     - proved by k-induction at depth 12
     - 10 s
     - 2 s
   * - ``dv/formal/engine/sdf_engine_record_cover.sby``
     - every cover reached within 10 steps
     - 8 s
     - 3 s
   * - ``dv/formal/engine/sdf_engine_grant.sby``
     - proved by k-induction at depth 8
     - 2 s
     - 2 s
   * - ``dv/formal/engine/sdf_engine_grant_cover.sby``
     - every cover reached within 16 steps
     - 4 s
     - 3 s

The processor times add up to about 325 s. The scheduler proof holds most of
it, because abc pdr has to find the deadline invariant for every bound. A
``make formal`` with every proof, at a load average of about 30, stopped at
the scheduler proof when it reached the limit of 1,200 s. ``make formal``
with the other eight proofs passed in 80 s of clock time at the same load.
``make formal`` with all eleven proofs, pinned to two cores
(``taskset -c 0,1``) at a load average of about 9, passed in 504 s, of which
the scheduler proof took 456 s.

Vacuity
~~~~~~~

The cover files beside the allocator, bank and engine proofs show that the
checked cases occur, with ``smtbmc`` over a bounded depth. Faults were also planted by
hand in copies under ``build/`` to see each proof fail, and the product RTL
never holds them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Reached covers and planted faults
   * - Allocator
     - Covers, depth 40: a grant of generator 7, a drop with free generators
       held for the other group, and a group 1 grant while group 0 is below
       its share. Fault: ``free_count >= unused`` in the share test
       (fails at step 2).
   * - Coefficient bank
     - Covers, depth 70: a swap out of bypass, a shadow write landing in
       the clock of a swap request, and a reset in mid-swap. Fault: the
       lower point RAMs addressed with ``active_bank`` instead of the bank
       select registered with the index (fails at step 67).
   * - Scheduler
     - No cover file. Fault: ``>`` for ``>=`` in the deadline test
       (``tight``), fails at step 6.
   * - Capture buffers
     - Covers, depth 30: a capture into one buffer while the other is kept
       (step 15), a held buffer freed by its second release (step 17), and
       a host free in the clock where a capture ends held (step 10). Fault:
       a retire of a full or consuming buffer frees it whatever
       ``ENG_CAP_HOLD`` says, fails at step 15.
   * - Outcome records
     - Covers, depth 30: a record after a rollback wait (step 7), and a
       build slot starting while a grant waits (step 10). Fault: build slots
       left out of the records, fails at step 5.
   * - Grants
     - Cover, depth 24: a stopping slot that has waited more than 8 clocks
       for its bank (step 16). Faults: the store limit left out (the
       induction fails), no time-out in ``ST_SOLVE`` (the induction fails),
       and a shortest slot of 64 clocks in ``sdf_job_seq_grid`` (fails at
       step 2). A stop that runs past a boundary lies about 260 clocks deep,
       and no cover reaches it, because ``smtbmc`` took 16 minutes to reach
       step 110.

Cover properties
----------------

The cover points of this plan are covergroup bins in ``dv/cover``, bound
into the RTL by ``dv/cover/sdf_cover.sv``. Every simulation build compiles
them through ``dv/cover/sdf_cover.f``, which ``dv/common/sim.py`` adds to
the sources, and a build with ``--coverage-user`` counts every bin on its
own in its ``coverage.dat``. A bind whose module is not in a build is
ignored, so unit builds carry only the points of their own units.

Each cover module has one covergroup for each kind of point, with one bin
for each index (an outcome code, a state, a group or a cause). The module
calls ``sample()`` with the index in every clock in which that point is hit,
from an ``always_ff`` block, so several indices can be hit in one clock.
Verilator merges the bins of every instance of a module by name, so the
points of different stages, branches and builds add up. Where one cover
module is bound into several modules (``sdf_trip_cover`` and
``sdf_refusal_cover``), every bind uses the same bins and takes its own
codes from an ``OFFSET`` parameter. ``make coverage`` reads each bin from
the merged data file, because ``get_coverage()`` returns 0 in Verilator.
A bin is named in the report and in ``dv/coverage/known_misses.txt`` by
its covergroup, sample argument and bin, for example
``capture_steps.buffer_step.step[13]``.

No whole ``make test`` has been run with the bins. These unit tests were
run with the counters on and read bin by bin: ``engine/test_capture.py``,
``ctrl/test_job_seq.py``, ``cfr/test_cfr_alloc.py``,
``dpd/test_dpd_reset.py``, ``dpd/test_dpd_protect.py``,
``ctrl/test_regfile.py``, ``ctrl/test_engine_regs.py`` and
``combiner/test_combiner_group_limit.py``. Together they hit 76 of the 114
bins, among them all 16 outcome codes, every swap kind at its flip and at a
reset, 18 of the 19 refusals (not a swap while the engine owns the branch)
and 4 of the 5 trip causes (not a group limit trip of group 1). They hit 17
of the 20 buffer steps (not full to held on buffer 0, nor consuming to free
or to held on buffer 1) and neither allocator bin. The other misses are
sequencer states that only the top-level tests of the table below reach,
and those tests were not run with the bins.

The tests of swaps and soft resets across a slot were run alone with the
counters on, and their bins were read from their own data files with
``scripts/coverage_report.py --data``. ``ctrl/test_job_seq_states.py`` hits
all 14 bins of ``seq_swaps`` and the 13 bins of ``seq_soft_resets`` outside
``ST_IDLE``. At the top level ``top_sched/test_engine_swap_states.py`` hits
``seq_swaps`` in states 1 to 5 and 7 to 9, and
``top_sched/test_engine_soft_reset_states.py`` hits ``seq_soft_resets`` in
states 1, 4, 9, 12 and 13. ``engine/test_capture.py`` now hits all 20 buffer
steps. A capture step is counted one clock after it, because the cover
module compares the state with its value of the clock before. The
consuming to free step on buffer 1 that ``capture_while_reading`` takes in
its last clock was therefore never counted, and ``release_steps`` runs two
more clocks after each step that it must count.

The top-level sweep started no swap in ``ST_SOLVE_WAIT``. By *Job sequencing
and adaptation rules*, section Slot sequence, the solve waits only for a
commit of the slot before, which takes at most 100 clocks and has ended long
before any accumulation at the top level, so there the state lasts a clock
or two at most, and a swap every 40 clocks misses it. The swaps in
``ST_LOAD_WAIT``, ``ST_LOAD``, ``ST_ROLLBACK_WAIT`` and ``ST_STOP`` and the
soft resets in ``ST_ACCUM`` to ``ST_BUILD``, ``ST_LOAD_WAIT`` and
``ST_LOAD`` are left to the sequencer's unit test, because each needs a slot
of its own at the top level, of up to 13,312 clocks in these tests.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Cover point
     - Defined in (bound into)
     - Test expected to hit it
   * - A slot or build recorded with each of the 16 outcome codes
       (``seq_outcomes``, bin ``code[c]``, ``c`` the code)
     - ``sdf_seq_cover`` (``sdf_job_seq``)
     - ``top_sched/test_engine_refusals.py`` (clipped, low power, invalid
       observation), ``test_engine_trips.py`` (tripped),
       ``test_engine_ownership.py`` (cancelled), ``test_engine_rollback.py``
       and ``top_loop/test_drive.py`` (OK). The remaining codes are
       reached only in ``ctrl/test_job_seq.py``, where the testbench plays
       the units, and ``OUTCOME_GAIN_CHANGED`` is not reachable at the top
       level (see the known issues).
   * - ``rst_n`` asserted in each of the 14 sequencer states
       (``seq_resets``, bin ``state[i]``, ``i`` the state code)
     - ``sdf_seq_cover`` (``sdf_job_seq``)
     - ``top_sched/test_engine_resets.py`` for the states it resets in.
       No test resets in every state.
   * - Soft reset of the slot's branch in each sequencer state
       (``seq_soft_resets``, bin ``state[i]``). The bin of ``ST_IDLE`` is
       listed in ``dv/coverage/known_misses.txt``, because an idle
       sequencer has no slot branch.
     - ``sdf_seq_cover`` (``sdf_job_seq``)
     - ``ctrl/test_job_seq_states.py`` for every state,
       ``top_sched/test_engine_soft_reset_states.py`` and
       ``test_engine_resets.py`` at the top level
   * - A bank swap starting on any branch in each sequencer state
       (``seq_swaps``, bin ``state[i]``)
     - ``sdf_seq_cover`` (``sdf_job_seq``)
     - ``ctrl/test_job_seq_states.py`` for every state,
       ``top_sched/test_engine_swap_states.py`` at the top level
   * - Each of the ten buffer state steps on both buffers
       (``capture_steps``, bin ``step[10 b + i]``, ``i`` 0 to 9: free to filling,
       filling to full, free and held, full to consuming, free and held,
       consuming to free and held, held to free)
     - ``sdf_capture_cover`` (``sdf_capture``)
     - ``engine/test_capture.py``, and at the top level
       ``top_sched/test_engine_refusals.py`` and ``test_engine_resets.py``
   * - A peak of each group finding no free generator
       (``alloc_no_generator``, bin ``group[g]``), and one dropped while
       generators are kept free for the other group's share
       (``alloc_share_kept``, bin ``group[g]``)
     - ``sdf_alloc_cover`` (``sdf_cfr_alloc``)
     - ``top_corner/test_peak_overload.py``
   * - Every swap kind (swap with copy, swap out of bypass, rollback with
       restore, rollback to bypass, ``k`` 0 to 3) reaching its flip
       (``swap_flips``, bin ``kind[k]``) and meeting ``rst_n``
       (``swap_resets``, bin ``kind[k]``)
     - ``sdf_swap_cover`` (``sdf_coef_swap``)
     - ``top_corner/test_resets.py``, ``dpd/test_dpd_reset.py`` and
       ``top_sched/test_engine_rollback.py``
   * - Each trip cause of the PA protection: the peak, the windowed mean and
       a refused clear (``trip_causes``, bin ``cause[c]``, ``c`` 0 to 2)
     - ``sdf_trip_cover`` (``sdf_power_protect``)
     - ``dpd/test_dpd_protect.py``, and ``top_sched/test_contain_trip.py``
       at the top level
   * - A group limit trip of each group (``trip_causes``, bin
       ``cause[3 + g]``)
     - ``sdf_trip_cover`` (``sdf_comb_group_limit``)
     - ``top_bittrue/test_bittrue_four_branches_limits.py``
   * - Each refusal of the register file: a ``pprot`` refusal of the host
       window, any other decode refusal, and an answer with ``PSLVERR`` from
       the global, branch, pulse, LUT, engine, coefficient and capture
       targets (``refusal_reasons``, bin ``reason[r]``, ``r`` 0 to 8 in
       that order)
     - ``sdf_refusal_cover`` (``sdf_ctrl_regs``)
     - ``top_corner/test_apb.py`` and ``test_top_isolation.py``
   * - Each refusal of a branch block: an unmapped word, swap with rollback,
       swap while busy, swap while the engine owns the branch, and rollback
       without a rollback state (bin ``reason[9 + r]``, ``r`` 0 to 4)
     - ``sdf_refusal_cover`` (``sdf_ctrl_branch``)
     - ``top_corner/test_apb.py``, ``test_resets.py`` and
       ``top_sched/test_engine_ownership.py``
   * - Each refusal of the engine block: an unmapped word, and a build of an
       owned branch, of invalid coefficients, while a build is busy and while
       the bank is busy (bin ``reason[14 + r]``, ``r`` 0 to 4)
     - ``sdf_refusal_cover`` (``sdf_ctrl_engine``)
     - ``ctrl/test_engine_regs.py`` and ``top_sched/test_engine_ownership.py``
