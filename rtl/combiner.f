rtl/combiner/sdf_sincos.sv
rtl/combiner/sdf_combiner.sv
