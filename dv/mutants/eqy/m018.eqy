# Absent-branch tie-off, one-branch register file

# scripts/mutants_run.py links the tree as gold/ and the planted copy as gate/
# in an otherwise empty folder. The prefix applies only to paths that are not
# found from the working folder, so never run this from the repository root.
# The submodules are the same in both trees and stand in as black boxes. Every
# register starts at its reset value, so the proof begins after reset.
[gold]
read_slang --keep-hierarchy --dir-prefix gold/ -f gold/rtl/common.f -f gold/rtl/ctrl.f --top sdf_ctrl_regs -G CFG=sdf_pkg::CFG_ONE_BRANCH
prep -top sdf_ctrl_regs
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_ctrl_branch* sdf_ctrl_mem_port* sdf_apb_slave* sdf_ctrl_engine*

[gate]
read_slang --keep-hierarchy --dir-prefix gate/ -f gate/rtl/common.f -f gate/rtl/ctrl.f --top sdf_ctrl_regs -G CFG=sdf_pkg::CFG_ONE_BRANCH
prep -top sdf_ctrl_regs
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_ctrl_branch* sdf_ctrl_mem_port* sdf_apb_slave* sdf_ctrl_engine*

# Leave the tie-off unmatched
[match *]
gold-nomatch carrier_group
gate-nomatch carrier_group

# Group the matched signals into one partition
# Split per bit, the register file made close to 500 partitions, each a
# process of its own, and the run time went to starting them.
[collect *]
group *

[strategy sat]
use sat
depth 5
