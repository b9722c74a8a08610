# Coefficient bank, reachability of swaps, rollbacks and resets

# The file paths are taken from the repository root, where make formal runs.
# The RAMs are stand-ins with free read data, because the property concerns
# the bank of every read and write address, not the contents. Swap,
# rollback, engine ownership, the host and engine ports, the actuator
# addresses and the reset are free inputs, so a reset can fall in any
# clock of a swap.
[options]
mode cover
depth 70

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS sdf_pkg.sv sdf_dpd_pkg.sv sdf_ram_1r1w.sv sdf_ram_sp.sv sdf_coef_swap.sv sdf_coef_bank.sv sdf_coef_bank_formal.sv --top sdf_coef_bank_formal
hierarchy -top sdf_coef_bank_formal
setundef -undriven -anyseq
prep -top sdf_coef_bank_formal

[files]
sdf_pkg.sv rtl/common/sdf_pkg.sv
sdf_dpd_pkg.sv rtl/dpd/sdf_dpd_pkg.sv
sdf_ram_1r1w.sv dv/formal/common/sdf_ram_1r1w.sv
sdf_ram_sp.sv dv/formal/common/sdf_ram_sp.sv
sdf_coef_swap.sv rtl/dpd/sdf_coef_swap.sv
sdf_coef_bank.sv rtl/dpd/sdf_coef_bank.sv
sdf_coef_bank_formal.sv dv/formal/bank/sdf_coef_bank_formal.sv
