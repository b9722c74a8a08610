rtl/combiner/sdf_comb_table_pkg.sv
rtl/combiner/sdf_sincos.sv
rtl/combiner/sdf_comb_adder_tree.sv
rtl/combiner/sdf_comb_fir.sv
rtl/combiner/sdf_comb_nco.sv
rtl/combiner/sdf_carrier.sv
rtl/combiner/sdf_comb_group_limit.sv
rtl/combiner/sdf_combiner.sv
