# Sequencer outcome records, one for every slot

# The file paths are taken from the repository root, where make formal runs.
# The harness is the one of the capture proof, with the record checks and the
# decide spacing selected. The counters are cut as in the capture proof, and
# the harness lets the slot counter count down from any length of three
# clocks or more. Lemmas tie the harness to the slot grid, so k-induction
# proves the checks for every depth.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D PROVE_RECORD sdf_pkg.sv sdf_ram_sp.sv sdf_capture_check.sv sdf_capture.sv sdf_job_seq_grid.sv sdf_job_seq_record.sv sdf_job_seq_branch.sv sdf_job_seq_cmd.sv sdf_job_seq.sv sdf_engine_ctrl_formal.sv --top sdf_engine_ctrl_formal
hierarchy -top sdf_engine_ctrl_formal
setundef -undriven -anyseq
prep -top sdf_engine_ctrl_formal
cutpoint w:u_capture.word_index w:u_capture.last_index w:u_seq.settle_left w:u_seq.u_grid.slot_left w:u_seq.words

[files]
sdf_pkg.sv rtl/common/sdf_pkg.sv
sdf_ram_sp.sv dv/formal/common/sdf_ram_sp.sv
sdf_capture_check.sv dv/formal/engine/sdf_capture_check.sv
sdf_capture.sv rtl/engine/sdf_capture.sv
sdf_job_seq_grid.sv rtl/ctrl/sdf_job_seq_grid.sv
sdf_job_seq_record.sv rtl/ctrl/sdf_job_seq_record.sv
sdf_job_seq_branch.sv rtl/ctrl/sdf_job_seq_branch.sv
sdf_job_seq_cmd.sv rtl/ctrl/sdf_job_seq_cmd.sv
sdf_job_seq.sv rtl/ctrl/sdf_job_seq.sv
sdf_engine_ctrl_formal.sv dv/formal/engine/sdf_engine_ctrl_formal.sv
