rtl/common/sdf_rsqrt.sv
rtl/common/sdf_fraction.sv
rtl/cfr/sdf_cfr_pkg.sv
rtl/cfr/sdf_cfr_interp.sv
rtl/cfr/sdf_cfr_peak_local.sv
rtl/cfr/sdf_cfr_nms.sv
rtl/cfr/sdf_cfr_excess.sv
rtl/cfr/sdf_cfr_peak_detect.sv
