# Absent-branch tie-off of the one-branch register file

# Read both trees with the submodules as black boxes
# Start each register at its reset value, so that the proof begins after reset.
[gold]
read_slang --keep-hierarchy --dir-prefix gold/ -f gold/rtl/common.f -f gold/rtl/ctrl.f gold/dv/tests/ctrl/sdf_ctrl_one_branch_tb.sv --top sdf_ctrl_one_branch_tb
prep -top sdf_ctrl_one_branch_tb
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_ctrl_branch* sdf_ctrl_mem_port* sdf_apb_slave*

[gate]
read_slang --keep-hierarchy --dir-prefix gate/ -f gate/rtl/common.f -f gate/rtl/ctrl.f gate/dv/tests/ctrl/sdf_ctrl_one_branch_tb.sv --top sdf_ctrl_one_branch_tb
prep -top sdf_ctrl_one_branch_tb
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_ctrl_branch* sdf_ctrl_mem_port* sdf_apb_slave*

# Leave the tie-off, the decode and the access state unmatched
# The tie-off is reached only through a stored decode of an absent branch,
# which the decode never produces. The proof needs that invariant, so the
# access state must stay inside one partition for PDR to find it.
[match *]
gold-nomatch lut_rdata
gate-nomatch lut_rdata
gold-nomatch decode*
gate-nomatch decode*
gold-nomatch state
gate-nomatch state

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
