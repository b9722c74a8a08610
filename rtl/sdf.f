-f rtl/common.f
-f rtl/combiner.f
-f rtl/cfr_peak.f
-f rtl/cfr.f
-f rtl/dpd.f
-f rtl/engine.f
-f rtl/ctrl.f
rtl/top/sdf_cadence.sv
rtl/top/sdf_branch.sv
rtl/top/sdf_top.sv
