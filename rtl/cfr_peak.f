rtl/cfr/sdf_cfr_pkg.sv
rtl/cfr/sdf_cfr_peak_detect.sv
