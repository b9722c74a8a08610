rtl/ctrl/sdf_ctrl_pkg.sv
rtl/ctrl/sdf_apb_slave.sv
rtl/ctrl/sdf_event_counter.sv
rtl/ctrl/sdf_ctrl_events.sv
rtl/ctrl/sdf_ctrl_branch.sv
rtl/ctrl/sdf_ctrl_mem_port.sv
rtl/ctrl/sdf_job_seq_grid.sv
rtl/ctrl/sdf_job_seq_record.sv
rtl/ctrl/sdf_job_seq_branch.sv
rtl/ctrl/sdf_job_seq_cmd.sv
rtl/ctrl/sdf_job_seq.sv
rtl/ctrl/sdf_ctrl_engine.sv
rtl/ctrl/sdf_ctrl_regs.sv
rtl/ctrl/sdf_ctrl.sv
