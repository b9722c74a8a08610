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

The whole design (``make synth`` on 7926ea8) has 12,205,715 cells and 486
macros and misses 368.64 MHz at the slow corner by 14 ps. Both failing paths lie in the CFR stages, from
a budget gate's room test through the stage's decision into the gates'
in-flight registers (*Known issues*, row CFR budget gate timing not
closed). Every other module meets the period,
inside and at its port budgets.

.. list-table:: Whole design, slow corner, before placement, 7926ea8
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
     - +526 ps
     - +526 ps
   * - ``sdf_align``
     - 1
     - 333,940
     - 0
     - +740 ps
     - +740 ps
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
     - +1,505 ps
     - +155 ps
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
   * - ``sdf_cfr_budget_0``
     - 8
     - 773,440
     - 0
     - +85 ps
     - +85 ps
   * - ``sdf_cfr_budget_1``
     - 8
     - 790,848
     - 0
     - +405 ps
     - +260 ps
   * - ``sdf_cfr_budget_2``
     - 8
     - 772,408
     - 0
     - +149 ps
     - +98 ps
   * - ``sdf_cfr_budget_3``
     - 8
     - 792,056
     - 0
     - +271 ps
     - +224 ps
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
     - 878,056
     - 22
     - -12 ps
     - -12 ps
   * - ``sdf_cfr_stage_1``
     - 4
     - 894,016
     - 30
     - -14 ps
     - -14 ps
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
     - 98,761
     - +230 ps at the port budgets, +330 ps inside
     - 7926ea8
   * - ``sdf_cfr_stage_pair``
     - 1,983,945
     - -82 ps inside stage 0, +208 ps at the port budgets (*Known issues*)
     - b22476f

The stage pair (``syn/sdf_cfr_stage_pair.sv``) holds both CFR stages, so
``sdf_cfr_stage`` is timed there with the gates and generators of each
stage as kept modules. The changed modules of ``sdf_cfr_excess`` and
``sdf_align`` also match their RTL as generic netlists
(``make netlist-random``).

Place and route
---------------

``make pnr`` runs every job of ``syn/pnr/jobs.tsv`` in the OpenROAD flow,
two at a time, and times it at both corners. A parent job
(``dpd_actuator``, ``cfr_peak_detect`` and ``align``) places the layouts of
its block jobs, which are laid out first. Each routed netlist is then
simulated from X through reset, and ``syn/pnr/check_reports.py`` prints a
table of the cells, slacks, DRC count and run time of every job. You can run one job with
``make pnr-job JOB=<name>``. Hold is repaired at clock tree synthesis with
20 ps to spare, because the routed parasitics later take a few picoseconds
from paths that ended just above zero.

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
was laid out. The modules of every job timed with the reference pin have
the RTL of the final tree. The last RTL change, the budget gate's leak and
allowance, is held only by the two budget gate jobs, which were laid out on
7926ea8. The
older rows were laid out on earlier trees, and their modules were not
compared with the final tree. Five jobs ran out of memory in detailed
routing on this 23 GB machine. Units past
40,000 cells are laid out in reduced forms: their wrappers in ``syn/pnr/``
drive some inputs with zero, so synthesis removes the logic behind them
while every pipeline stage keeps its full width. The budget gate is split
into ``cfr_budget_meter`` (meters, allowance and spill charge) and
``cfr_budget_predict`` (prediction, spill terms and the four tries), each
with one other carrier, the upconverter keeps carriers 0 and 1 at sample
0, the pulse generator three of its four carriers, and the coefficient
bank the lookups of two terms at one sample.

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
   * - ``cfr_budget_meter``
     - 51,415
     - +272 / +34
     - +1290 / +24
     - clean, 38 min
     - reference pin
     - 7926ea8
   * - ``cfr_budget_predict``
     - 37,706
     - +320 / +41
     - +1314 / +23
     - clean, 30 min
     - reference pin
     - 7926ea8
   * - ``obs_sched``
     - 1,993
     - +1644 / +40
     - +2036 / +37
     - clean, 4 min
     - reference pin
     - 2ffebf2
   * - ``dpd_term``
     - 10,794
     - +1084 / +35
     - +1745 / +34
     - clean, 10 min
     - reference pin
     - 2ffebf2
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
     - clean, 9 min
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``align_error``
     - 12,382
     - +571 / +89
     - +1422 / +46
     - clean, 14 min
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``mac_lane``
     - 12,562
     - +760 / +76
     - +1522 / +40
     - clean, 13 min
     - reference pin
     - 2ffebf2, reset check rerun with the data list of 676f3eb
   * - ``cfr_alloc``
     - 761
     - +1239 / +54
     - +1745 / +39
     - clean, 3 min
     - reference pin
     - aa72986
   * - ``comb_nco``
     - 1,081
     - +1759 / +38
     - +1988 / +37
     - clean, 3 min
     - reference pin
     - aa72986
   * - ``comb_halfband``
     - 7,522
     - +903 / +48
     - +1598 / +37
     - clean, 10 min
     - reference pin
     - aa72986
   * - ``comb_phase``
     - 5,828
     - +1104 / +64
     - +1686 / +32
     - clean, 7 min
     - reference pin
     - aa72986
   * - ``cfr_upconvert``
     - 26,192
     - +404 / +40
     - +1366 / +34
     - clean, 28 min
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
     - 3c3ecf4 (reset_x rerun with ba05db3 data list)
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
   * - ``power_protect``
     - 18,831
     - +945 / +48
     - +1680 / +28
     - clean, 23 min
     - reference pin
     - aa72986
   * - ``cfr_cpg``
     - 45,046
     - +858 / +75
     - +1767 / -13
     - BC hold on an output (whole unit, before its reduced form)
     - latency range
     - 7b3513e
   * - ``solver``
     - 118,786 in synthesis
     -
     -
     - out of memory in detailed routing (22 GB)
     - reference pin
     - cef72b1
   * - ``coef_bank``
     - 6,355 and 28 macros in synthesis
     -
     -
     - out of memory in detailed routing (14.4 GB); the form with 20 macros was not run
     - reference pin
     - cef72b1
   * - ``align_interp``
     - 87,650 in synthesis
     -
     -
     - out of memory in detailed routing (20 GB); no reduced form
     - reference pin
     - cef72b1
   * - ``cfr_cancel_sum``
     - 30,442
     - +288 / +68
     - +1281 / +24
     - clean, 35 min, detailed routing rerun alone after running out of memory beside other jobs
     - reference pin
     - 185b9a7
   * - ``cfr_peak_detect``, ``align``, ``dpd_actuator``
     -
     -
     -
     - parents, not run
     -
     -
   * - ``capture``
     - 19,782 in synthesis
     -
     -
     - out of memory in detailed routing (18.6 GB) beside another job, not rerun
     - reference pin
     - 2ffebf2
   * - ``basis_accum``
     -
     -
     -
     - out of memory in detailed routing (23.5 GB, stopped)
     - reference pin
     - aa72986
   * - ``align_gain``
     -
     -
     -
     - not run on the final RTL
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
