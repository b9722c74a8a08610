dv/cover/sdf_seq_cover.sv
dv/cover/sdf_capture_cover.sv
dv/cover/sdf_alloc_cover.sv
dv/cover/sdf_swap_cover.sv
dv/cover/sdf_trip_cover.sv
dv/cover/sdf_refusal_cover.sv
dv/cover/sdf_cover.sv
