rtl/combiner/sdf_combiner.sv
