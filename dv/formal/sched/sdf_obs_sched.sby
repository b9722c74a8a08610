# Observation scheduler bound, four branches, every bound from 0 to 15

# The file paths are taken from the repository root, where make formal runs.
# Requests, weights, the bound and the reset are free inputs, and decides are
# at least two clocks apart. The bound may rise between decisions but never
# falls, and no more branches request than the bound. The credits are cut to
# free values in every clock, because the deadline override alone keeps the
# bound whatever the round-robin picks. Lemmas bound each branch's age by the
# last bound less the branches at least as old and tie the wait counts to the
# ages, so k-induction proves the checks for every depth.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS sdf_pkg.sv sdf_obs_sched.sv sdf_obs_sched_formal.sv --top sdf_obs_sched_formal
prep -top sdf_obs_sched_formal
cutpoint w:dut.credit

[files]
sdf_pkg.sv rtl/common/sdf_pkg.sv
sdf_obs_sched.sv rtl/engine/sdf_obs_sched.sv
sdf_obs_sched_formal.sv dv/formal/sched/sdf_obs_sched_formal.sv
