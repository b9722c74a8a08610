# Peak detector clear gating, unfinished proof

# The runner does not pick this file up. It is kept so that the attempt behind
# the m019 waiver can be repeated. Link the tree as gold/ and a copy with m019
# planted as gate/ in an otherwise empty folder and run eqy there.
# The stages that never see x0 stand in as black boxes. Every register starts
# at its reset value, so the proof begins after reset.
# Only the x0 path, its part of the excess unit and the flush counter are left
# unmatched, so the multipliers, the divider and the share pipeline are proved
# in partitions of their own. Every partition except sdf_cfr_peak_detect.peak
# is proved. That one holds the x0 delay, the K0 delay and the group split of
# both copies, about 4,000 state bits, and abc pdr must learn for every bit
# that a difference at stage k needs a flush count of at most k. It reached
# frame 38, the depth of the pipeline, and did not finish in 40 minutes.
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
gold-nomatch u_excess.x0
gate-nomatch u_excess.x0
gold-nomatch u_excess.alpha0*
gate-nomatch u_excess.alpha0*
gold-nomatch u_excess.peak
gate-nomatch u_excess.peak
gold-nomatch u_excess.done0*
gate-nomatch u_excess.done0*
gold-nomatch u_excess.u_done0_delay.*
gate-nomatch u_excess.u_done0_delay.*
gold-nomatch u_excess.less_done0_16
gate-nomatch u_excess.less_done0_16
gold-nomatch u_excess.upper_16
gate-nomatch u_excess.upper_16
gold-nomatch u_excess.target*
gate-nomatch u_excess.target*
gold-nomatch u_excess.rest*
gate-nomatch u_excess.rest*
gold-nomatch u_excess.alpha1*
gate-nomatch u_excess.alpha1*
gold-nomatch u_excess.owner
gate-nomatch u_excess.owner

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
