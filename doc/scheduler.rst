Observation scheduler
=====================

The observation scheduler (``sdf_obs_sched``) picks the branch that the
adaptation engine serves in the next slot. At every slot boundary the job
sequencer asks for one decision, naming the branches that want a slot, and
the scheduler answers with at most one grant. Branches share the slots in
proportion to their weights by smooth weighted round-robin, and a deadline
check takes over whenever a branch would otherwise wait longer than the
scheduling bound. A decision depends only on the request bits, the weights
and the bound, so a slot that faults or is refused counts as a grant like
any other.

You set the request bits with the ``ENABLE`` bits of ``ENG_BR_CTRL``, the
weights with its ``WEIGHT`` fields and the bound with ``ENG_BOUND``.

Ports
-----

.. list-table:: Ports of ``sdf_obs_sched``
   :header-rows: 1
   :widths: 18 8 26 48

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset
   * - ``weight``
     - in
     - ``[MAX_BRANCHES][WEIGHT_W]``
     - Weight of each branch, 0 to 15
   * - ``bound``
     - in
     - ``[BOUND_W]``
     - Bound in slots, 0 to 15 (0 acts as 1)
   * - ``req``
     - in
     - ``sched_req_t``
     - ``decide`` strobe and one ``request`` bit per branch
   * - ``rsp``
     - out
     - ``sched_rsp_t``
     - ``valid`` strobe, ``grant`` and the granted ``branch``

Request bits of branches at or above ``CFG.num_branches`` are ignored.

A decision is taken when ``req.decide`` is high at an edge, which also
samples ``request``, ``weight`` and ``bound``. For a decide sampled at edge
``t``, ``rsp.valid`` is high for one clock after edge ``t + 2``, with
``grant`` and ``branch`` set when a branch was granted. Every other field
of ``rsp`` is zero. At least one clock without ``decide`` must lie between
two decisions.

Decision
--------

Each branch ``i`` keeps ``age[i]`` (0 to 15), ``credit[i]`` (-128 to 63) and
``active[i]`` (it requested at the previous decision). Reset clears them.
Below, ``r[i]`` is the request bit and ``w[i]`` the weight at the decision,
and ``B`` is the bound (1 when it is 0). When no branch requests, nothing is
granted and every register is cleared. Otherwise:

#. Take the effective age ``a[i]``, which is ``age[i]`` for a branch that
   requested at this and the previous decision and 0 otherwise, and the
   effective credit ``c[i]``, which is ``credit[i]`` when every request bit
   equals its ``active`` bit and 0 for every branch otherwise.
#. Form the total weight ``W`` over the requesting branches and
   ``q[i] = c[i] + w[i]`` for each requesting branch.
#. Count ``n[i]``, the requesting branches ``j`` with ``a[j] >= a[i]``
   (``i`` included). The deadline override is on when some requesting
   branch has ``a[i] + n[i] >= B``.
#. The deadline candidate is the requesting branch with the largest
   ``a[i]``, and the round-robin candidate the requesting branch with a
   nonzero weight and the largest ``q[i]``, the lowest index on a tie.
#. Grant the deadline candidate when the override is on or every
   requesting weight is 0, and the round-robin candidate otherwise.
#. For every requesting branch set ``v[i] = q[i] - W`` for the granted one
   and ``v[i] = q[i]`` for the others. When the largest ``v[i]`` is 64 or
   more, subtract 64 from every ``v[i]``. Then
   ``credit[i] = max(v[i], -128)``, ``age[i]`` is 0 for the granted branch
   and ``min(a[i] + 1, 15)`` for the others, and ``active[i]`` is set.
#. Clear the registers of every branch that does not request.

A grant forced by the override is charged like any other, so a branch that
the deadlines serve beyond its weight runs into debt. Changes of weight or
bound apply from the next decision.

Deadlines and the bound
-----------------------

The override is earliest-deadline-first, which takes over when, for some
``s``, at least ``s`` requesting branches have their deadlines within the
next ``s`` decisions. When at most ``B`` branches request at every decision
and the bound is not lowered, every requesting branch is granted by its
``B``-th requesting decision. With four branches this holds for any request
pattern and weights at a bound of 4 or more, including the reset value of
4. A branch left past a lowered bound keeps the override on and is granted
first, the oldest first. When ``n`` branches request and ``n`` exceeds
``B``, the branches are served in turn, oldest first, so each waits
``n - 1`` decisions.

A build slot takes its boundary without a decision, so the bound counts
adaptation slots, not slots of the grid.

Shares
------

With ``n`` requesting branches (``n`` at most ``B``), a nonzero total weight
and a constant request set, branch ``i`` receives the long-run share

.. code-block:: text

   p[i] = max(1 / B, (w[i] - d) / W)

where ``d`` is the one value for which the shares add up to 1. A branch of
weight 0 gets exactly ``1 / B``. When every requesting weight is 0, each
branch gets ``1 / n``.

.. list-table:: Long-run shares
   :header-rows: 1
   :widths: 24 10 26 40

   * - Weights
     - Bound
     - Shares (%)
     - Held at ``1 / B``
   * - 15, 1, 1, 1 or 15, 15, 1, 1
     - 4
     - 25 each
     - every branch
   * - 15, 1, 1, 1
     - 8
     - 62.5, 12.5, 12.5, 12.5
     - branches 1 to 3
   * - 15, 15, 1, 1
     - 8
     - 37.5, 37.5, 12.5, 12.5
     - branches 2 and 3
   * - 4, 0, 0, 12
     - 8
     - 12.5, 12.5, 12.5, 62.5
     - branches 0 to 2
   * - 2, 1, 1 (three branches)
     - 4
     - 50, 25, 25
     - none
   * - 4, 2, 1, 1
     - 8
     - 50, 25, 12.5, 12.5
     - none

Results
-------

Concurrent assertions check in simulation that decides are at least two
clocks apart, that a decision grants at most one requesting branch and
always grants when one requests, and that no branch waits past the bound
while the requesting branches stay within it.

.. list-table:: Results
   :header-rows: 1
   :widths: 44 34 22

   * - Check
     - Result
     - Make target
   * - A requesting branch is granted by its ``B``-th requesting decision,
       four branches, every bound from 0 to 15 that is never lowered
     - Proved for every depth by k-induction at depth 4, 2 s of processor time
     - ``make formal`` (``dv/formal/sched``)
   * - Every answer against the reference model, random requests, weights
       and bounds, four-branch and one-branch builds
     - No mismatch
     - ``make test`` (``test_obs_sched.py``)
   * - Shares of the table above where the weights can be met, 64 and 512
       decisions
     - Within 3.1% and 1.6% of the long-run share
     - ``make test`` (``test_obs_sched.py``)
   * - Synthesis alone, slow ASAP7 corner, 368.64 MHz, before placement
     - 1,876 cells, setup slack +1,831 ps
     - ``make synth SYNTH_TOP=sdf_obs_sched SYNTH_KEEP=``
