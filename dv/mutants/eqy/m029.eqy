# Budget gate allowance cast

# Read both trees at the default parameters
[gold]
read_slang --dir-prefix gold/ -f gold/rtl/common.f -f gold/rtl/cfr_peak.f -f gold/rtl/cfr.f --top sdf_cfr_budget
prep -top sdf_cfr_budget

[gate]
read_slang --dir-prefix gate/ -f gate/rtl/common.f -f gate/rtl/cfr_peak.f -f gate/rtl/cfr.f --top sdf_cfr_budget
prep -top sdf_cfr_budget

[strategy sat]
use sat
depth 5
