rtl/cfr/sdf_pulse_table.sv
rtl/cfr/sdf_cfr_stage.sv
