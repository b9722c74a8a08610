syn/asap7/sdf_asap7_ram_macro.sv
syn/asap7/sdf_asap7_regfile_macro.sv
syn/asap7/sdf_ram_sp.sv
syn/asap7/sdf_ram_1r1w.sv
