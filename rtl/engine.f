rtl/engine/sdf_fp_seed_pkg.sv
rtl/engine/sdf_solver_pkg.sv
rtl/engine/sdf_fp_mul.sv
rtl/engine/sdf_fp_add.sv
rtl/engine/sdf_fp_from_uint.sv
rtl/engine/sdf_fp_newton_update.sv
rtl/engine/sdf_fp_newton_finish.sv
rtl/engine/sdf_fp_recip.sv
rtl/engine/sdf_fp_rsqrt.sv
rtl/engine/sdf_solver_ctrl_delay.sv
rtl/engine/sdf_solver_datapath.sv
rtl/engine/sdf_solver_scalar.sv
rtl/engine/sdf_solver_copy.sv
rtl/engine/sdf_solver_store.sv
rtl/engine/sdf_solver_cholesky.sv
rtl/engine/sdf_solver_seq.sv
rtl/engine/sdf_solver.sv
rtl/engine/sdf_lut_builder_round.sv
rtl/engine/sdf_lut_builder.sv
rtl/engine/sdf_basis_pkg.sv
rtl/engine/sdf_basis_schedule.sv
rtl/engine/sdf_basis_gen.sv
rtl/engine/sdf_basis_convert.sv
rtl/engine/sdf_split_acc.sv
rtl/engine/sdf_mac_energy.sv
rtl/engine/sdf_mac_lane.sv
rtl/engine/sdf_basis_accum.sv
rtl/engine/sdf_capture_check.sv
rtl/engine/sdf_capture.sv
rtl/engine/sdf_obs_sched.sv
rtl/engine/sdf_align_reader.sv
rtl/engine/sdf_align_lane.sv
rtl/engine/sdf_align_envelope.sv
rtl/engine/sdf_align_interp_rail.sv
rtl/engine/sdf_align_interp.sv
rtl/engine/sdf_align_peak.sv
rtl/engine/sdf_align_side.sv
rtl/engine/sdf_align_gain.sv
rtl/engine/sdf_align_error.sv
rtl/engine/sdf_align_datapath.sv
rtl/engine/sdf_align.sv
rtl/engine/sdf_engine.sv
