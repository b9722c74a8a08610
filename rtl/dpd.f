rtl/dpd/sdf_dpd_actuator.sv
rtl/dpd/sdf_coef_bank.sv
rtl/dpd/sdf_power_protect.sv
