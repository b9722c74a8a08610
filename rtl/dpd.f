rtl/dpd/sdf_dpd_pkg.sv
rtl/dpd/sdf_dpd_sqrt.sv
rtl/dpd/sdf_dpd_term.sv
rtl/dpd/sdf_dpd_actuator.sv
rtl/dpd/sdf_coef_swap.sv
rtl/dpd/sdf_coef_bank.sv
rtl/dpd/sdf_protect_step.sv
rtl/dpd/sdf_power_protect.sv
