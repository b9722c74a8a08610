# Pulse allocator, reachability of the checked cases

# The file paths are taken from the repository root, where make formal runs.
# Requests, owners, slots, shares, clear and the reset are free inputs. The
# harness keeps its own hold count per generator from the grants, so a grant
# to a held generator or into the other group's unused share fails.
[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS sdf_pkg.sv sdf_cfr_pkg.sv sdf_cfr_stage_pkg.sv sdf_cfr_alloc.sv sdf_cfr_alloc_formal.sv --top sdf_cfr_alloc_formal
prep -top sdf_cfr_alloc_formal

[files]
sdf_pkg.sv rtl/common/sdf_pkg.sv
sdf_cfr_pkg.sv rtl/cfr/sdf_cfr_pkg.sv
sdf_cfr_stage_pkg.sv rtl/cfr/sdf_cfr_stage_pkg.sv
sdf_cfr_alloc.sv rtl/cfr/sdf_cfr_alloc.sv
sdf_cfr_alloc_formal.sv dv/formal/alloc/sdf_cfr_alloc_formal.sv
