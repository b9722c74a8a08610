# Peak detector clear gating, unfinished proof

# The runner does not pick this file up. It is kept so that the attempt behind
# the m019 waiver can be repeated. Link the tree as gold/ and a copy with m019
# planted as gate/ in an otherwise empty folder and run eqy there. Every
# partition except sdf_cfr_peak_detect.peak is proved. On that one abc pdr
# stalls at frame 21 on the excess multipliers.
# The stages that never see x0 stand in as black boxes. Every register starts
# at its reset value, so the proof begins after reset.
[gold]
read_slang --keep-hierarchy --dir-prefix gold/ -f gold/rtl/common.f -f gold/rtl/cfr_peak.f --top sdf_cfr_peak_detect
prep -top sdf_cfr_peak_detect
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_cfr_interp* sdf_cfr_peak_local* sdf_cfr_nms* sdf_rsqrt*
flatten
prep -top sdf_cfr_peak_detect

[gate]
read_slang --keep-hierarchy --dir-prefix gate/ -f gate/rtl/common.f -f gate/rtl/cfr_peak.f --top sdf_cfr_peak_detect
prep -top sdf_cfr_peak_detect
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdf_cfr_interp* sdf_cfr_peak_local* sdf_cfr_nms* sdf_rsqrt*
flatten
prep -top sdf_cfr_peak_detect

# Leave the x0 path, the flush counter and the output gate unmatched
[match *]
gold-nomatch flush_count
gate-nomatch flush_count
gold-nomatch open
gate-nomatch open
gold-nomatch x0_in
gate-nomatch x0_in
gold-nomatch x0_peak
gate-nomatch x0_peak
gold-nomatch record
gate-nomatch record
gold-nomatch u_x0_delay.*
gate-nomatch u_x0_delay.*
gold-nomatch u_excess.group_1
gate-nomatch u_excess.group_1
gold-nomatch u_excess.x0
gate-nomatch u_excess.x0
gold-nomatch u_excess.dot*
gate-nomatch u_excess.dot*
gold-nomatch u_excess.full*
gate-nomatch u_excess.full*
gold-nomatch u_excess.numerator_3
gate-nomatch u_excess.numerator_3
gold-nomatch u_excess.denominator_3
gate-nomatch u_excess.denominator_3
gold-nomatch u_excess.u_fraction.*
gate-nomatch u_excess.u_fraction.*
gold-nomatch u_excess.u_full_delay.*
gate-nomatch u_excess.u_full_delay.*
gold-nomatch u_excess.quotient_12
gate-nomatch u_excess.quotient_12
gold-nomatch u_excess.share*
gate-nomatch u_excess.share*
gold-nomatch u_excess.part*
gate-nomatch u_excess.part*
gold-nomatch u_excess.alpha0*
gate-nomatch u_excess.alpha0*
gold-nomatch u_excess.peak
gate-nomatch u_excess.peak

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
