rtl/engine/sdf_basis_pkg.sv
rtl/engine/sdf_basis_schedule.sv
rtl/engine/sdf_basis_gen.sv
rtl/engine/sdf_basis_convert.sv
rtl/engine/sdf_mac_energy.sv
rtl/engine/sdf_mac_lane.sv
rtl/engine/sdf_basis_accum.sv
