Observation scheduler
=====================

The observation scheduler (``sdf_obs_sched``) picks the branch that the
adaptation engine serves in the next slot. The job sequencer asks for one
decision at every slot boundary, naming the branches that want a slot, and
the scheduler answers with at most one grant. Branches share the slots in
proportion to their weights by smooth weighted round-robin, and a deadline
check overrides the round-robin whenever a branch would otherwise wait
longer than the scheduling bound. Every decision depends only on the request
bits, the weights and the bound. The scheduler does not see the outcome of
a slot, and a slot that faults or is refused counts as a grant like any
other.

In the engine you set the request bits with the ``ENABLE`` bits of
``ENG_BR_CTRL``, the weights with its ``WEIGHT`` fields and the bound with
``ENG_BOUND``. The sequencer and the engine wrapper pass them on in
``sdf_pkg::sched_cfg_t`` (see *Interface specification*, section Adaptation
engine registers).

Ports
-----

The module has ``clk``, ``rst_n`` and the parameter ``CFG``, and takes the
request and response structs as the type parameters ``req_t`` and ``rsp_t``.

.. list-table:: Ports of ``sdf_obs_sched``
   :header-rows: 1
   :widths: 18 8 26 48

   * - Port
     - Dir
     - Type
     - Use
   * - ``weight``
     - in
     - ``[MAX_BRANCHES][WEIGHT_W]``
     - Weight of each branch, 0 to 15
   * - ``bound``
     - in
     - ``[BOUND_W]``
     - Scheduling bound in slots, 0 to 15 (0 acts as 1)
   * - ``req``
     - in
     - ``sched_req_t``
     - The ``decide`` strobe and one ``request`` bit per branch
   * - ``rsp``
     - out
     - ``sched_rsp_t``
     - The ``valid`` strobe, ``grant`` and the granted ``branch``

Request bits of branches at or above ``CFG.num_branches`` are ignored.

Decision timing
---------------

A decision is taken when ``req.decide`` is high at a clock edge. The
scheduler samples ``req.request``, ``weight`` and ``bound`` at that same
edge. If the decide is sampled at edge ``t``, ``rsp.valid`` is high for one
clock after edge ``t + 2``, with ``grant`` high when a branch was granted
and ``branch`` naming it. With no branch requesting, ``grant`` and
``branch`` are zero. Outside that clock every field of ``rsp`` is zero.

You must leave at least one clock without ``decide`` between two
decisions, because the state of one decision is written in the clock that
the next one would read it. The sequencer decides once per slot, so this
never limits it.

Branch state
------------

The scheduler keeps three registers per branch.

.. list-table:: State of branch ``i``
   :header-rows: 1
   :widths: 14 20 66

   * - Name
     - Range
     - Meaning
   * - ``age[i]``
     - 0 to 15
     - Decisions the branch has requested without a grant since its last
       grant or the start of its request
   * - ``credit[i]``
     - -128 to 63
     - Round-robin credit
   * - ``active[i]``
     - 0 or 1
     - The branch requested at the previous decision

Reset clears every register of every branch and any decision in flight.

Decision
--------

In the steps below ``r[i]`` is the request bit and ``w[i]`` the weight of
branch ``i`` at the decision, ``B`` is the bound (1 when it is 0), and a
requesting branch is one with ``r[i]`` set. When no branch requests, the
decision grants nothing and clears every register.

#. Take the effective age ``a[i]``, which is ``age[i]`` for a branch that
   requested at this and at the previous decision and 0 for every other
   branch. Take the effective credit ``c[i]``, which is ``credit[i]`` when
   every request bit equals the ``active`` bit of its branch, and 0 for
   every branch otherwise.
#. Form the total weight ``W``, the sum of ``w[i]`` over the requesting
   branches, and the raised credit ``q[i] = c[i] + w[i]`` of every
   requesting branch.
#. Count for every requesting branch ``n[i]``, the number of requesting
   branches ``j`` (``i`` included) with ``a[j] >= a[i]``. The deadline
   override is on when some requesting branch has ``a[i] + n[i] >= B``.
#. Find the deadline candidate, the requesting branch with the largest
   ``a[i]``, the lowest index on a tie.
#. Find the round-robin candidate, the requesting branch with a nonzero
   weight and the largest ``q[i]``, the lowest index on a tie.
#. Grant the deadline candidate when the override is on or no requesting
   branch has a nonzero weight, and the round-robin candidate otherwise.
#. Update every requesting branch. Set ``v[i] = q[i] - W`` for the granted
   branch and ``v[i] = q[i]`` for the others. When the largest ``v[i]`` is
   64 or more, subtract 64 from every ``v[i]``. Then
   ``credit[i] = max(v[i], -128)``, ``age[i]`` is 0 for the granted branch
   and ``min(a[i] + 1, 15)`` for the others, and ``active[i]`` is set.
#. Clear ``credit``, ``age`` and ``active`` of every branch that does not
   request.

Without the override, steps 2, 5 and 7 are smooth weighted round-robin, and
the credits of the requesting branches sum to zero. A grant forced by the
override is charged to its branch in the same way, so a branch that the
deadlines serve more often than its weight runs into debt and the others
build up credit. The subtraction of 64 keeps that credit in range without
changing the order of the branches that still compete, and the floor of
-128 holds the debt. Both limits only act when the weights cannot be met.

A branch that starts requesting begins with age 0 and, like every other
branch, with credit 0 at that decision. A branch that stops requesting
loses its age and credit. Changes of weight or bound apply from the next
decision and leave the credits as they are.

Deadlines and the bound
-----------------------

The deadline of a requesting branch is the last decision at which it can be
granted within the bound. It falls ``B`` decisions after its last grant,
or at the ``B``-th decision of its request when it has not been granted
since the request started. At a decision the deadline of branch ``i`` lies
``B - a[i]`` decisions ahead, counting the present one as the first. The
override of step 3 is therefore the earliest-deadline-first rule, which
takes over when, for some ``s``, at least ``s`` requesting branches have
their deadlines within the next ``s`` decisions. The deadline
candidate has the earliest deadline.

When at most ``B`` branches request at every decision and the bound is not
lowered, every requesting branch is granted by its deadline, which means
that ``a[i]`` never reaches ``B`` at a decision. With the four branches of
the default build this holds for any request pattern and any weights at a
bound of 4 or more, including the reset value of 4.

A bound lowered while branches wait can leave a branch past its new
deadline. Such a branch keeps the override on and is granted first, the
oldest first.

More requesting branches than the bound
---------------------------------------

When ``n`` branches request and ``n`` exceeds ``B``, the override is on at
every decision and the weights have no effect. The branches are served in
turn, oldest first, each once in every ``n`` decisions, so each waits
``n - 1`` decisions and the bound is exceeded by ``n - B``.

Shares
------

With ``n`` requesting branches, ``n`` at most ``B``, a nonzero total weight
and a constant request set, the long-run share of the slots that branch
``i`` receives is

.. code-block:: text

   p[i] = max(1 / B, (w[i] - d) / W)

where ``d`` is the one value for which the shares add up to 1. When every
requesting branch has ``w[i] / W`` of at least ``1 / B``, ``d`` is 0 and
the shares follow the weights. Otherwise the branches held at ``1 / B`` are
served by their deadlines, and because those grants are charged in full,
every other branch gives up the same amount ``d / W`` of its weighted share
rather than the same fraction of it. A branch of weight 0 always gets
exactly ``1 / B``. For example, weights 15, 1, 1, 1 at bound 8 give
``W = 18`` and ``d = 3.75``, so branch 0 receives 62.5% and the others
12.5% each. When every requesting weight is 0, the branches are served in
turn, each with ``1 / n``.

The steps of `Decision`_ decide every grant, and the shares follow from
them. The table below gives the shares of the weight sets that the engine is
tested with. At bound 4 with four requesting branches, every branch is
granted once in every four decisions whatever the weights.

.. list-table:: Long-run shares
   :header-rows: 1
   :widths: 24 10 26 40

   * - Weights
     - Bound
     - Shares (%)
     - Held at ``1 / B``
   * - 15, 1, 1, 1
     - 4
     - 25, 25, 25, 25
     - every branch
   * - 15, 15, 1, 1
     - 4
     - 25, 25, 25, 25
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
   * - equal, ``n`` branches
     - ``n`` or more
     - ``100 / n`` each
     - none

Checks
------

The module carries concurrent assertions, checked in simulation, that a
decide never follows a decide in the next clock, that a decision grants at
most one branch and only a requesting one, that a decision with a
requesting branch always grants, and that no requesting branch waits past
the bound while the count of requesting branches stays within it.

.. list-table:: Results
   :header-rows: 1
   :widths: 44 34 22

   * - Check
     - Result
     - Make target or test
   * - A requesting branch is granted by its ``B``-th requesting decision,
       four branches, every bound from 0 to 15 that is never lowered, at
       most ``B`` requesting branches, free weights, requests and resets,
       decides two clocks apart or more
     - Proved by PDR for every depth in 282 s of processor time
     - ``make formal`` (``dv/formal/sched``)
   * - Every answer against a model of this specification, with random
       request sets, weights and bounds 0 to 15, in the four-branch and
       one-branch builds
     - No mismatch
     - ``make test`` (``dv/tests/engine/test_obs_sched.py``)
   * - Shares of the weight sets of the table above (weights 7, 7, 7 and
       3, 3 added), where the weights can be met, over 64 decisions
     - At most 3.1% from the long-run share (weights 7, 7, 7)
     - ``make test`` (``dv/tests/engine/test_obs_sched.py``)
   * - Shares of the same sets over 512 decisions
     - At most 1.6% from the long-run share (weights 4, 0, 0, 12)
     - ``make test`` (``dv/tests/engine/test_obs_sched.py``)
   * - Synthesis alone, slow ASAP7 corner, 368.64 MHz, before placement
     - 1,876 cells, setup slack +1,831 ps
     - ``make synth SYNTH_TOP=sdf_obs_sched SYNTH_KEEP=``
