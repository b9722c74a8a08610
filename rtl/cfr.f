rtl/cfr/sdf_cfr_stage_pkg.sv
rtl/cfr/sdf_cfr_delay.sv
rtl/cfr/sdf_pulse_table.sv
rtl/cfr/sdf_cfr_alloc.sv
rtl/cfr/sdf_cfr_cpg.sv
rtl/cfr/sdf_cfr_budget.sv
rtl/cfr/sdf_cfr_cancel_sum.sv
rtl/cfr/sdf_cfr_upconvert.sv
rtl/cfr/sdf_cfr_stage.sv
