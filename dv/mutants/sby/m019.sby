# Peak detector clear gating, mutant m019

# scripts/mutants_run.py links the tree as gold/ and the planted copy as gate/
# in an otherwise empty folder and runs both tasks there. The first script
# line renames the planted detector, so that the miter can hold both copies.
# The other files come from the tree, because the fault is in the detector.
# The counter task proves that the two flush counters never part. The miter
# task then drives the planted copy's counter from the tree's and merges every
# register that both copies compute alike, which leaves only the x0 path and
# its part of the excess unit twice. A merged register starts with one value
# for both copies, as every register does in the eqy proofs, while the x0 path
# of each copy starts free. Lemmas per stage of that path let k-induction prove
# the outputs equal at every depth.
# Memories are mapped and the flip-flops split into single bits before the
# merge, because a shift register held in one wide flip-flop feeds itself and
# opt_merge never merges a cell in a loop.

[tasks]
counter
miter

[options]
mode prove
counter: depth 2
miter: depth 3

[engines]
smtbmc yices

[script]
!sed 's/^module sdf_cfr_peak_detect /module sdf_cfr_peak_detect_gate /' gate_detect.sv > sdf_cfr_peak_detect_gate.sv
counter: read_slang -D SYNTHESIS -D PROVE_COUNTER sdf_pkg.sv sdf_cfr_pkg.sv sdf_delay.sv sdf_rsqrt.sv sdf_fraction.sv sdf_cfr_interp.sv sdf_cfr_peak_local.sv sdf_cfr_nms.sv sdf_cfr_excess.sv sdf_cfr_peak_detect.sv sdf_cfr_peak_detect_gate.sv sdf_cfr_peak_miter.sv --top sdf_cfr_peak_miter
miter: read_slang -D SYNTHESIS sdf_pkg.sv sdf_cfr_pkg.sv sdf_delay.sv sdf_rsqrt.sv sdf_fraction.sv sdf_cfr_interp.sv sdf_cfr_peak_local.sv sdf_cfr_nms.sv sdf_cfr_excess.sv sdf_cfr_peak_detect.sv sdf_cfr_peak_detect_gate.sv sdf_cfr_peak_miter.sv --top sdf_cfr_peak_miter
prep -top sdf_cfr_peak_miter
flatten
miter: memory
miter: memory_map
miter: delete w:u_gate.flush_count %ci1 c:* %i
miter: connect -set u_gate.flush_count u_gold.flush_count
miter: techmap t:$*dff*
miter: opt -fast

[files]
sdf_pkg.sv gold/rtl/common/sdf_pkg.sv
sdf_cfr_pkg.sv gold/rtl/cfr/sdf_cfr_pkg.sv
sdf_delay.sv gold/rtl/common/sdf_delay.sv
sdf_rsqrt.sv gold/rtl/common/sdf_rsqrt.sv
sdf_fraction.sv gold/rtl/common/sdf_fraction.sv
sdf_cfr_interp.sv gold/rtl/cfr/sdf_cfr_interp.sv
sdf_cfr_peak_local.sv gold/rtl/cfr/sdf_cfr_peak_local.sv
sdf_cfr_nms.sv gold/rtl/cfr/sdf_cfr_nms.sv
sdf_cfr_excess.sv gold/rtl/cfr/sdf_cfr_excess.sv
sdf_cfr_peak_detect.sv gold/rtl/cfr/sdf_cfr_peak_detect.sv
gate_detect.sv gate/rtl/cfr/sdf_cfr_peak_detect.sv
sdf_cfr_peak_miter.sv gold/dv/mutants/sby/sdf_cfr_peak_miter.sv
