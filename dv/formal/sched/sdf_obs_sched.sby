# Observation scheduler bound, four branches, bound 4, any weights

# The file paths are taken from the repository root, where make formal runs.
# Requests, weights and the reset are free inputs, and decides are at least
# two clocks apart. PDR proves the properties for every depth.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS sdf_pkg.sv sdf_obs_sched.sv sdf_obs_sched_formal.sv --top sdf_obs_sched_formal
prep -top sdf_obs_sched_formal

[files]
sdf_pkg.sv rtl/common/sdf_pkg.sv
sdf_obs_sched.sv rtl/engine/sdf_obs_sched.sv
sdf_obs_sched_formal.sv dv/formal/sched/sdf_obs_sched_formal.sv
