# Capture buffers under the sequencer, nothing overwritten before it is consumed

# The file paths are taken from the repository root, where make formal runs.
# The sequencer, the capture unit and the host free are real, and the capture
# checks are a stand-in with a free result. The other units, the scheduler
# answer and the bank state are free inputs. The word counters, the settle
# counter, the slot counter and the latched capture length are cut to free
# values in every clock. The property concerns buffer states and commands
# only, so it then holds for every capture length, settle time and slot
# length, and PDR no longer has to step through them.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D PROVE_CAPTURE sdf_pkg.sv sdf_ram_sp.sv sdf_capture_check.sv sdf_capture.sv sdf_job_seq_grid.sv sdf_job_seq_record.sv sdf_job_seq_branch.sv sdf_job_seq_cmd.sv sdf_job_seq.sv sdf_engine_ctrl_formal.sv --top sdf_engine_ctrl_formal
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
