Adaptation engine rules
=======================

The accumulator, the solver and the LUT builder of the adaptation engine are
built (see *Adaptation engine*), but the observation scheduler, the capture
unit, alignment and the job sequencer are not, so the engine is not connected
at the top level yet. Until it is, ``obs_sw_sel`` and ``obs_sw_strobe`` stay
at zero, the observation inputs are ignored, ``ENGINE_OWN`` reads zero, and
the engine port of every coefficient bank is idle. The rules
below are settled now because they decide how the coefficient bank and the
register file must behave once the engine exists. The tests that will show
them are listed as planned in the test plan.

Slot start and bank choice
--------------------------

A swap takes effect a fixed number of clocks after its request, because the
active bank is first copied into the rollback copy. When one branch is the
only requester it gets consecutive slots, so slot k + 1 can start while the
swap that ends slot k is still pending. The settle time of a slot therefore
starts only after every pending swap or rollback on that branch has completed,
and the LUT builder's target bank is chosen at that point, not at the slot
boundary. The wait counts against the slot's own time.

Divergence that blocks its own detection
----------------------------------------

A table that overdrives the power amplifier can make the next capture clip,
fail the alignment quality check, or trip the branch. Each of these refuses
the capture, so no error is computed and the normal comparison never rolls the
table back. Until a newly swapped table has passed its first comparison, a
clipped capture, an alignment refusal or a trip on that branch is treated as
divergence and rolls the branch back. A silent or low-power capture leaves the
comparison pending.

Linear gain hold
----------------

Scaling every coefficient by one complex factor changes the observation and
the alignment gain together, so the error and the update do not see it, and
the predistorter's gain and phase would drift from solve to solve. Before the
LUTs are built, the new coefficients are scaled by one complex factor so that
the correlation of the predistorter output with its input, divided by the
input energy, equals a programmed constant.

Disabling adaptation in mid-slot
--------------------------------

Clearing a branch's adaptation enable while a slot runs on that branch
cancels the slot's build and its end-of-slot swap. The engine keeps ownership
of the shadow bank until that slot has stopped, which a status bit shows, and
shadow writes and software swaps on that branch complete with ``PSLVERR``
until then.
