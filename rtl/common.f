rtl/common/sdf_pkg.sv
rtl/common/sdf_check_arm.sv
rtl/common/sdf_reset_sync.sv
rtl/common/sdf_delay.sv
rtl/common/sdf_delay_rst.sv
rtl/common/sdf_ram_sp.sv
rtl/common/sdf_ram_1r1w.sv
