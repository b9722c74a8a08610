rtl/ctrl/sdf_ctrl.sv
