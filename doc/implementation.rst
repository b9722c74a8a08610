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

The whole design met 368.64 MHz at the slow corner with +509 ps, in 10.1
million cells and 452 macros. That tree predates the module splits, the
registered bank read, the budget gate rework and the delay probe, and the
whole design was not synthesized again. The modules that changed since were
synthesized alone at the slow corner.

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
     - 86,727
     - +167 ps at the port budgets, +313 ps inside
     - 4a2eba6, whose text of the module is that of the final tree
   * - ``sdf_cfr_stage_pair``
     - 1,983,945
     - -82 ps inside stage 0, +208 ps at the port budgets (*Known issues*)
     - b22476f

The stage pair (``syn/sdf_cfr_stage_pair.sv``) holds both CFR stages, so
``sdf_cfr_stage`` is timed there with the gates and generators of each
stage as kept modules. ``sdf_cfr_excess`` and ``sdf_align`` were not
synthesized again. Their changed modules match their RTL as generic
netlists (``make netlist-random``).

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

The table gives the last run of each job. No job has been run with the
reference pin, so every figure below was measured with an older port
timing. The commit is that of the tree that was laid out.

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
   * - ``obs_sched``
     - 1,994
     - +1647 / +18
     - +2024 / +32
     - clean, 13 min
     - slow latency
     - 11ad49a
   * - ``dpd_term``
     - 10,857
     - +1081 / +18
     - +1729 / +27
     - clean, 44 min
     - slow latency
     - 11ad49a
   * - ``power_protect``
     - 18,889
     - +946 / +31
     - +1666 / +21
     - clean, 61 min
     - slow latency
     - 11ad49a
   * - ``cfr_interp``
     - 27,408
     - +867 / +55
     - +1518 / -4
     - BC hold on an output, a rerun stopped for memory
     - slow latency
     - 7252645
   * - ``cfr_peak_local``
     - 34,864
     - +524 / +54
     - +1341 / -14
     - BC hold on an output
     - slow latency
     - 7252645
   * - ``cfr_cpg``
     - 45,046
     - +858 / +75
     - +1767 / -13
     - BC hold on an output, 77 min
     - latency range
     - 7b3513e
   * - ``cfr_upconvert``
     -
     -
     -
     - stopped in detailed routing at 20 GB for the CI run
     - latency range
     - 7b3513e
   * - ``coef_bank``
     - 8,189, 64 macros
     -
     -
     - hold repaired at clock tree synthesis, then out of memory (17.8 GB)
       in detailed routing
     - slow latency
     - 7252645
   * - ``cfr_excess``
     -
     -
     -
     - stopped in global routing for the CI run
     - latency range
     - d4a5aae
   * - ``comb_group_limit``
     - 18,575
     - +75 / +46
     - +1142 / -3
     - BC hold on an output, 12 min
     - latency range
     - 658ab25
   * - ``cfr_alloc``, ``comb_nco``, ``comb_halfband``, ``comb_phase``,
       ``cfr_nms``
     -
     -
     -
     - clean, not rerun
     - ideal
     - 5fa2320 to 8d041c7
   * - the other 15 jobs
     -
     -
     -
     - not run on the final RTL
     -
     -

The four BC hold failures are listed in *Known issues*, row Layout not
finished.

Netlist checks
--------------

Every routed netlist of ``make pnr`` is simulated in Icarus from X through
reset by ``syn/pnr/reset_x.py``, which requires every control output to be
known one clock and 100 clocks after reset. The netlists of ``obs_sched``,
``dpd_term`` and ``power_protect`` pass.

``syn/netlist/lockstep.py <job>`` runs a job's routed netlist beside its
RTL on the job's unit test and stops on the first clock after reset on
which their outputs differ. ``obs_sched`` and ``power_protect`` match their
RTL.

``make netlist-random`` builds a generic Yosys netlist of each module of
``syn/netlist/random_lockstep.tsv`` and runs it beside its RTL on random
inputs or on its unit test. ``make netlist-sim`` runs a bit-true top-level
test on the netlist of the reduced one-branch top. *Verification plan*,
section Netlist simulation, describes both and gives their results.
