# Budget gate allowance cast

# Not run by scripts/mutants_run.py: since the spend meter and the spill logic
# joined the gate, this proof no longer finishes within the 900 s limit, and
# m029 is waived in dv/mutants/known_survivors.tsv.

# scripts/mutants_run.py links the tree as gold/ and the planted copy as gate/
# in an otherwise empty folder. The prefix applies only to paths that are not
# found from the working folder, so never run this from the repository root.
# Read both at the default parameters.
[gold]
read_slang --dir-prefix gold/ -f gold/rtl/common.f -f gold/rtl/cfr_peak.f -f gold/rtl/cfr.f --top sdf_cfr_budget
prep -top sdf_cfr_budget

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/common.f -f gate/rtl/cfr_peak.f -f gate/rtl/cfr.f --top sdf_cfr_budget
prep -top sdf_cfr_budget

# Keep the bits of each signal in one partition
# Split per bit, it made over 130 partitions, each a process of its own. All
# of it in one partition left induction running for minutes.
[collect *]
join *

[strategy sat]
use sat
depth 5
