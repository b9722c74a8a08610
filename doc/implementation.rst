Implementation
==============

Silkeborg-DFE is implemented on ASAP7 at one clock of 368.64 MHz (a period
of 2,712.6 ps). ``make synth`` synthesizes the design and times it before
placement, and ``make pnr`` lays it out in jobs of one unit or part of a
unit each, some at reduced sizes. Both run outside CI. Slacks are given in
ps, with the slow corner as WC and the fast corner as BC.

Synthesis
---------

``make synth`` runs ``syn/synth.py``, which synthesizes each unique module
of ``sdf_top`` once with the slow-corner RVT libraries and times it with
the same port budgets as the layout jobs. Set ``SYNTH_TOP=<module>`` to
synthesize one module alone. The report separates the paths from and to
the ports from the paths inside the module.

The modules of ``SYNTH_KEEP`` in the ``Makefile`` are synthesized on their
own, and every other module is mapped inside its parent. The budget gates
(``sdf_cfr_budget``) are mapped inside their CFR stage, because a gate's
room tests, the stage's decision and the gates' headroom registers form
one loop within a clock that crosses the gate's ports twice. The mapping of
a module on its own gives each output the whole period less its port
budget, so with the gate kept apart its weak test reached the port after
1,966 ps and the loop missed the period by 101 ps.

The whole design (``make synth`` on e70c4b7) has 12,094,298 cells and 486
macros and meets 368.64 MHz at the slow corner, with a worst setup slack
of +138 ps in the second CFR stage. Every module meets the period inside
and at its port budgets.

.. list-table:: Whole design, slow corner, before placement, e70c4b7
   :header-rows: 1
   :widths: 26 10 16 10 19 19

   * - Module
     - Instances
     - Cells in total
     - Macros
     - Setup slack
     - Ports at budget
   * - ``sdf_top``
     - 1
     - 1,477
     - 0
     - +578 ps
     - +578 ps
   * - ``sdf_align``
     - 1
     - 333,791
     - 0
     - +656 ps
     - +656 ps
   * - ``sdf_basis_accum``
     - 1
     - 521,474
     - 0
     - +805 ps
     - +805 ps
   * - ``sdf_branch``
     - 4
     - 43,380
     - 0
     - +1,546 ps
     - +184 ps
   * - ``sdf_capture``
     - 1
     - 19,336
     - 16
     - +1,056 ps
     - +1,056 ps
   * - ``sdf_carrier``
     - 16
     - 1,230,352
     - 0
     - +861 ps
     - +861 ps
   * - ``sdf_cfr_cpg``
     - 64
     - 2,537,152
     - 0
     - +1,061 ps
     - +1,061 ps
   * - ``sdf_cfr_peak_detect``
     - 8
     - 874,104
     - 0
     - +947 ps
     - +947 ps
   * - ``sdf_cfr_stage_0``
     - 4
     - 2,400,912
     - 22
     - +248 ps
     - +237 ps
   * - ``sdf_cfr_stage_1``
     - 4
     - 2,388,644
     - 30
     - +138 ps
     - +138 ps
   * - ``sdf_coef_bank``
     - 4
     - 32,756
     - 64
     - +1,943 ps
     - +1,705 ps
   * - ``sdf_combiner``
     - 4
     - 243,820
     - 0
     - +757 ps
     - +757 ps
   * - ``sdf_ctrl``
     - 1
     - 62,816
     - 0
     - +1,874 ps
     - +1,285 ps
   * - ``sdf_dpd_actuator``
     - 4
     - 121,368
     - 0
     - +1,178 ps
     - +1,178 ps
   * - ``sdf_dpd_term``
     - 96
     - 1,030,080
     - 0
     - +1,024 ps
     - +1,024 ps
   * - ``sdf_lut_builder``
     - 1
     - 53,626
     - 0
     - +1,151 ps
     - +1,151 ps
   * - ``sdf_obs_sched``
     - 1
     - 1,876
     - 0
     - +1,831 ps
     - +1,831 ps
   * - ``sdf_power_protect``
     - 4
     - 73,584
     - 0
     - +1,131 ps
     - +1,131 ps
   * - ``sdf_solver``
     - 1
     - 123,750
     - 6
     - +1,009 ps
     - +1,009 ps

Some modules were also synthesized alone (``make synth SYNTH_TOP=<module>``)
while they changed.

.. list-table:: Modules synthesized alone, slow corner
   :header-rows: 1
   :widths: 22 14 44 20

   * - Module
     - Cells
     - Worst setup slack
     - Commit
   * - ``sdf_job_seq``
     - 9,764
     - +1,283 ps
     - abc56ac
   * - ``sdf_ctrl``
     - 62,816
     - +1,285 ps
     - abc56ac
   * - ``sdf_solver``
     - 123,086
     - +1,114 ps
     - abc56ac
   * - ``sdf_cfr_budget``
     - 96,787
     - +151 ps at the port budgets, +369 ps inside
     - 383f11b
   * - ``sdf_cfr_stage_pair`` with the gates kept apart
     - 2,061,621
     - -101 ps in stage 1 and -83 ps in stage 0 on the loop through the gates' ports, -7 ps inside the gate of carrier 1
     - 383f11b

The stage pair (``syn/sdf_cfr_stage_pair.sv``) holds both CFR stages. Its
row above was synthesized with ``sdf_cfr_budget`` added to ``SYNTH_KEEP``,
before the gates were mapped with their stage and before the spill sum of
c027d9b. The changed modules of ``sdf_cfr_excess`` and
``sdf_align`` also match their RTL as generic netlists
(``make netlist-random``).

Place and route
---------------

``make pnr`` runs every job of ``syn/pnr/jobs.tsv`` in the OpenROAD flow
and times it at both corners. A parent job (``dpd_actuator``,
``cfr_peak_detect``, ``align`` and ``solver``) places the layouts of its
block jobs, which are laid out first, and reads each block as a module of
its ports alone, written from the block's routed netlist. Each routed netlist is then simulated
from X through reset, and ``syn/pnr/check_reports.py`` prints a table of the
cells, slacks, DRC count and run time of every job and fails unless every
job is clean. You can run one job with ``make pnr-job JOB=<name>``. Hold is
repaired at clock tree synthesis with 20 ps to spare, because the routed
parasitics later take a few picoseconds from paths that ended just above
zero.

The jobs are started by ``syn/pnr/run_queue.py``. It runs at most
``PNR_PARALLEL`` jobs at a time (2 by default), each on ``PNR_CORES`` cores
(the machine's cores divided between the parallel jobs by default), and
starts a job only while the memory reserved for the running jobs fits in
``PNR_MEMORY`` GB (the machine's memory less 2 GB by default). Each job's
reservation is the ``memory`` column of the table, in GB, and the
largest job that fits is started first. A job whose reservation exceeds
``PNR_MEMORY`` fails at once. The reservations are the peaks measured with
2 or 3 cores per job where a job ran so, and 1.5 GB plus 0.25 GB per
thousand cells elsewhere. The detailed router takes most of the memory, and its
memory grows with its thread count, so with more than 4 cores per job you
should raise the reservations or run one job at a time
(``PNR_PARALLEL=1``).

Port timing
~~~~~~~~~~~

A job's ports face neighbouring blocks that the job does not hold. Each
neighbour gets 20% of the period on each side, and the minimum delays model
its clock-to-output time and its hold time. The inputs are driven by a
``BUFx2_ASAP7_75t_R`` and the outputs carry a fixed load.

.. list-table:: Port budgets
   :header-rows: 1
   :widths: 30 30 40

   * - Delay
     - Value
     - Models
   * - Input, maximum
     - 542.5 ps (20% of the period)
     - The neighbour's launch path
   * - Input, minimum
     - 50 ps
     - The neighbour's clock-to-output time
   * - Output, maximum
     - 542.5 ps (20% of the period)
     - The neighbour's capture path
   * - Output, minimum
     - -20 ps
     - The neighbour's hold time

The reset input has the same budget, and OpenSTA's recovery and removal
checks time it to every asynchronous reset pin of the job. The
synchronizer's last flip-flop and its net to the units lie in ``sdf_top``,
which no job holds.

Until clock tree synthesis the ports are timed against ``clk_port``, an
ideal copy of the clock (``syn/pnr/constraints.sdc``). Before the first
repair after clock tree synthesis, ``syn/pnr/port_latency.tcl`` removes
these delays and gives the same budgets with ``-reference_pin`` at the
register clock pin that the job's own tree reaches first (the pin of
smallest arrival at the slow corner). A neighbour's launching and capturing
registers sit at the end of a tree like this one, at the same corner. The
reference pin's arrival is propagated at each corner, so both ends of every
port check take the clock of one corner. The budgets are written in both
files, and you must change them in both.

Older jobs were timed in one of three earlier ways, named in the job table.

.. list-table:: Port timing after clock tree synthesis
   :header-rows: 1
   :widths: 18 20 62

   * - Name
     - Commits
     - Port clock
   * - Ideal
     - up to 11ad49a
     - The ideal clock, with no insertion delay.
   * - Slow latency
     - 11ad49a up to d4a5aae
     - ``clk_port`` with a source latency equal to the smallest insertion
       delay of the job's tree at the slow corner, used at both corners.
   * - Latency range
     - d4a5aae up to 4826608
     - ``clk_port`` with the smallest insertion delay over the corners as
       its early latency and the largest as its late latency.
   * - Reference pin
     - from 4826608
     - The job's own clock at the reference pin, at each corner.

A source latency takes no corner. With the slow latency and the latency
range, the hold check of an output at the fast corner therefore met a
capture clock as late as the slow corner's tree, and with the latency range
the hold check of an input at the slow corner met a launch as early as the
fast corner's tree. Hold repair inserted about 2,000 buffers in ``cfr_cpg``
and still left -13 ps on an output at the fast corner. Timed again with the
reference pin, the routed ``cfr_cpg`` of 7b3513e has +110 ps on that
output.

Jobs
~~~~

The table gives the last run of each job, with the commit of the tree that
was laid out. From a6f3b5a to the final tree the RTL changed only in the
budget gate (held by ``cfr_budget_meter`` and ``cfr_budget_predict``, laid
out on c027d9b, the last RTL change) and in the alignment interpolator,
whose rail ``align_interp`` lays out. The rows of older commits were laid
out before a6f3b5a, and their modules were not compared with the final
tree. Times are those of runs that shared the machine's eight cores with
other jobs and with synthesis.

Units past 40,000 cells are laid out in reduced forms or unit by unit.
Reduced wrappers in ``syn/pnr/`` drive some inputs with zero, so synthesis
removes the logic behind them while every pipeline stage keeps its full
width. The budget gate is split into ``cfr_budget_meter`` (meters,
allowance and spill charge) and ``cfr_budget_predict`` (prediction, spill
terms and the four tries), each with one other carrier, the upconverter
keeps carriers 0 and 1 at sample 0, the pulse generator three of its four
carriers, and the coefficient bank the lookups of two terms at one sample.
The solver at 8 terms is a parent of its datapath, its Cholesky unit and
the multipliers and adders of its scalar unit, and the alignment places
both rails of its interpolator from the one ``align_interp`` layout.

.. list-table:: Layout jobs
   :header-rows: 1
   :widths: 15 10 12 12 25 14 12

   * - Job
     - Cells
     - WC setup / hold
     - BC setup / hold
     - State
     - Port timing
     - Commit
   * - ``cfr_budget_predict``
     - 36,321
     - +282 / +27
     - +1303 / +24
     - clean, 52 min
     - reference pin
     - c027d9b
   * - ``cfr_budget_meter``
     - 51,289
     - +135 / +35
     - +1226 / +22
     - clean, 127 min
     - reference pin
     - c027d9b
   * - ``coef_bank``
     - 10,166 and 20 macros
     - +1399 / +43
     - +1814 / -15
     - routed with no DRC violation, BC hold -15.4 ps from a read index register to a register file's read address
     - reference pin
     - a6f3b5a
   * - ``solver_cholesky``
     - 12,407
     - +478 / +49
     - +1108 / +40
     - clean, 121 min
     - reference pin
     - 6f5c01d
   * - ``fp_mul``
     - 4,150
     - +740 / +64
     - +1518 / +37
     - clean, 58 min
     - reference pin
     - 6f5c01d
   * - ``fp_add``
     - 1,883
     - +1431 / +62
     - +1839 / +32
     - clean, 40 min
     - reference pin
     - 6f5c01d
   * - ``dpd_term``
     - 10,794
     - +1084 / +35
     - +1745 / +34
     - clean, 66 min
     - reference pin
     - a6f3b5a
   * - ``obs_sched``
     - 1,993
     - +1644 / +40
     - +2036 / +37
     - clean, 20 min
     - reference pin
     - a6f3b5a
   * - ``comb_phase``
     - 5,828
     - +1104 / +64
     - +1686 / +32
     - clean, 42 min
     - reference pin
     - a6f3b5a
   * - ``comb_nco``
     - 1,081
     - +1759 / +38
     - +1988 / +37
     - clean, 7 min
     - reference pin
     - a6f3b5a
   * - ``cfr_alloc``
     - 761
     - +1239 / +54
     - +1745 / +39
     - clean, 7 min
     - reference pin
     - a6f3b5a
   * - ``cfr_cpg``
     - 31,365
     - +1059 / +82
     - +1913 / +40
     - clean, 120 min
     - reference pin
     - 6f5c01d
   * - ``lut_builder``
     - 51,846
     - +940 / +40
     - +1834 / +18
     - clean, 77 min
     - reference pin
     - 2ffebf2
   * - ``align_lane``
     - 8,574
     - +525 / +32
     - +1412 / +36
     - clean, 9 min; a rerun on c027d9b was stopped in detailed routing for memory
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``align_error``
     - 12,382
     - +571 / +89
     - +1422 / +46
     - clean, 14 min; a rerun on c027d9b was stopped in detailed routing for memory
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``mac_lane``
     - 12,562
     - +760 / +76
     - +1522 / +40
     - clean, 13 min
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``comb_halfband``
     - 7,522
     - +903 / +48
     - +1598 / +37
     - clean, 10 min
     - reference pin
     - aa72986
   * - ``cfr_upconvert``
     - 26,192
     - +404 / +40
     - +1366 / +34
     - clean, 28 min
     - reference pin
     - aa72986
   * - ``power_protect``
     - 18,831
     - +945 / +48
     - +1680 / +28
     - clean, 23 min
     - reference pin
     - aa72986
   * - ``cfr_excess``
     - 38,752
     - +306 / +29
     - +1300 / +22
     - clean, 97 min
     - reference pin
     - 4826608
   * - ``align_peak``
     - 18,239
     - +1167 / +46
     - +1663 / +31
     - clean, 47 min
     - reference pin
     - 3c3ecf4, reset check rerun with the data list of ba05db3
   * - ``comb_group_limit``
     - 18,444
     - +86 / +50
     - +1212 / +33
     - clean, 34 min
     - reference pin
     - cef72b1
   * - ``cfr_nms``
     - 5,846
     - +1454 / +33
     - +1849 / +27
     - clean, 21 min
     - reference pin
     - cef72b1
   * - ``ctrl``
     - 28,589
     - +1157 / +34
     - +1521 / +29
     - clean, 46 min
     - reference pin
     - cef72b1
   * - ``cfr_interp``
     - 27,339
     - +838 / +47
     - +1567 / +41
     - clean, 43 min
     - reference pin
     - cef72b1
   * - ``cfr_peak_local``
     - 34,787
     - +486 / +57
     - +1392 / +26
     - clean, 56 min
     - reference pin
     - ecec874
   * - ``align_side``
     - 16,320
     - +964 / +34
     - +1614 / +33
     - clean, 44 min
     - reference pin
     - 7bd35c4, reset check rerun on 185b9a7
   * - ``cfr_cancel_sum``
     - 30,442
     - +288 / +68
     - +1281 / +24
     - clean, 35 min, detailed routing rerun alone after running out of memory beside other jobs
     - reference pin
     - 185b9a7
   * - ``capture``
     - 19,336 and 16 macros in synthesis
     -
     -
     - stopped in detailed routing at 12 GB beside another job
     -
     - 6f5c01d
   * - ``align_gain``
     - 51,118 in synthesis
     -
     -
     - globally routed, detailed routing not run
     - reference pin
     - 6f5c01d
   * - ``align_interp``
     - one rail
     -
     -
     - globally routed, detailed routing not run
     - reference pin
     - 6f5c01d
   * - ``solver_datapath``
     - 51,450 in synthesis
     -
     -
     - stopped in detailed routing, twice for memory and once to give the budget gate jobs the memory
     -
     - 6f5c01d
   * - ``basis_accum``
     - 86,851 in synthesis
     -
     -
     - reserves 24 GB, more than a 24 GB machine leaves the jobs; stopped at 23.5 GB in detailed routing on aa72986
     -
     - 6f5c01d
   * - ``dpd_actuator``
     -
     -
     -
     - placed, not routed
     -
     - c027d9b with the block stubs of 956e31a
   * - ``solver``
     -
     -
     -
     - parent, not run
     -
     -
   * - ``align``
     -
     -
     -
     - parent, not run
     -
     -
   * - ``cfr_peak_detect``
     -
     -
     -
     - parent, not run
     -
     -

Netlist checks
--------------

Every routed netlist of ``make pnr`` is simulated in Icarus from X through
reset by ``syn/pnr/reset_x.py``, which requires every control output to be
known one clock and 100 clocks after reset, except the data bits listed
with their reasons in ``syn/pnr/reset_x_data.tsv``. Every job of the table
above marked clean passes it. Every output of ``align_lane``,
``align_error`` and ``mac_lane`` is such a data output, so for them the
check shows only that the netlist simulates.

``syn/netlist/lockstep.py <job>`` runs a job's routed netlist beside its
RTL on the job's unit test and stops on the first clock after reset on
which their outputs differ. ``obs_sched`` and ``power_protect`` match their
RTL.

``make netlist-random`` builds a generic Yosys netlist of each module of
``syn/netlist/random_lockstep.tsv`` and runs it beside its RTL on random
inputs or on its unit test. ``make netlist-sim`` runs a bit-true top-level
test on the netlist of the reduced one-branch top. *Verification plan*,
section Netlist simulation, describes both and gives their results.
