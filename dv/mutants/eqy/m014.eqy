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

# Leave the tie-off, the decode and the access state unmatched
# Only a stored decode of an absent branch reaches the tie-off, and the decode
# never produces one. Induction alone cannot see that invariant, so the decode
# and state registers stay inside the partitions for PDR to find it.
[match *]
gold-nomatch lut_done
gate-nomatch lut_done
gold-nomatch decode*
gate-nomatch decode*
gold-nomatch state
gate-nomatch state

# Group the matched signals into one partition
# Split per bit, the register file made close to 500 partitions, each a
# process of its own, and the run time went to starting them.
[collect *]
group *

# Go straight to PDR, because induction at depth 5 leaves the decode partitions
# unknown
[strategy pdr]
use sby
engine abc pdr
