// Adaptation job unit commands

module sdf_job_seq_cmd #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type cmd_t = sdf_pkg::eng_cmd_t,
    parameter type bank_cmd_t = sdf_pkg::eng_bank_cmd_t,
    localparam int unsigned NB = CFG.num_branches,
    localparam int unsigned SW = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
    input logic clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic decide_next,
    input logic [sdf_pkg::MAX_BRANCHES-1:0] requests,
    input logic go_switch,
    input logic [SW-1:0] switch_select,
    input logic go_capture,
    input logic go_align,
    input logic go_accum,
    input logic go_solve,
    input logic go_load,
    input logic go_build,
    input logic go_stop,
    input logic stop_swap,
    input logic stop_rollback,
    input logic cancel_capture,
    input logic cancel_align,
    input logic cancel_accum,
    input logic cancel_solver,
    input logic cancel_build,
    input logic [sdf_pkg::BRANCH_INDEX_W-1:0] branch,
    input logic [NB-1:0] branch_hot,
    input logic build_mode,
    input logic buffer,
    input logic first_buffer_free,
    input logic [sdf_pkg::CAP_ADDR_W:0] words,
    input logic consumed,
    input logic release_check,
    input logic buffer_held,
    output cmd_t cmd,
    output bank_cmd_t [NB-1:0] bank_cmd,
    output logic [SW-1:0] obs_sw_sel,
    output logic obs_sw_strobe
);

  import sdf_pkg::*;

  // Drive the units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
      bank_cmd <= '0;
      obs_sw_sel <= '0;
      obs_sw_strobe <= 1'b0;
    end else begin
      cmd.sched.decide <= 1'b0;
      cmd.capture.start <= 1'b0;
      cmd.align.start <= 1'b0;
      cmd.accum.start <= 1'b0;
      cmd.solver.start <= 1'b0;
      cmd.build.start <= 1'b0;
      cmd.capture.cancel <= cancel_capture;
      cmd.align.cancel <= cancel_align;
      cmd.accum.cancel <= cancel_accum;
      cmd.solver.cancel <= cancel_solver;
      cmd.build.cancel <= cancel_build;
      cmd.cap_ctrl.consume <= 1'b0;
      cmd.cap_ctrl.retire <= 1'b0;
      obs_sw_strobe <= 1'b0;

      // Only the solver and the builder read an operation
      cmd.capture.op <= OP_SOLVE;
      cmd.align.op <= OP_SOLVE;
      cmd.accum.op <= OP_SOLVE;

      // Ask the scheduler at a boundary
      if (decide_next) begin
        cmd.sched.decide  <= 1'b1;
        cmd.sched.request <= requests;
      end

      // Point the switch at the branch
      if (go_switch) begin
        obs_sw_sel <= switch_select;
        obs_sw_strobe <= 1'b1;
      end

      // Start the steps
      if (go_capture) begin
        cmd.capture.start <= 1'b1;
        cmd.capture.branch <= branch;
        cmd.capture.buffer <= !first_buffer_free;
        cmd.capture.capture_words <= words;
      end

      if (go_align) begin
        cmd.cap_ctrl.consume <= 1'b1;
        cmd.cap_ctrl.buffer <= buffer;
        cmd.align.start <= 1'b1;
        cmd.align.branch <= branch;
        cmd.align.buffer <= buffer;
        cmd.align.capture_words <= words;
      end

      if (go_accum) begin
        cmd.accum.start <= 1'b1;
        cmd.accum.branch <= branch;
        cmd.accum.buffer <= buffer;
        cmd.accum.capture_words <= words;
      end

      if (go_solve || go_load) begin
        cmd.solver.start <= 1'b1;
        cmd.solver.op <= go_load ? OP_LOAD : OP_SOLVE;
        cmd.solver.branch <= branch;
        cmd.solver.buffer <= buffer;
        cmd.solver.capture_words <= words;
      end

      if (go_build) begin
        cmd.build.start <= 1'b1;
        cmd.build.op <= build_mode ? OP_LOAD : OP_SOLVE;
        cmd.build.branch <= branch;
        cmd.build.buffer <= buffer;
        cmd.build.capture_words <= words;
      end

      // Swap or roll back at the stop
      for (int unsigned index = 0; index < NB; index++) begin
        bank_cmd[index].swap <= go_stop && stop_swap && branch_hot[index];
        bank_cmd[index].rollback <= go_stop && stop_rollback && branch_hot[index];
      end
      if (go_stop && stop_swap) begin
        cmd.solver.start <= 1'b1;
        cmd.solver.op <= OP_COMMIT;
        cmd.solver.branch <= branch;
      end
      if (go_stop && stop_rollback) begin
        cmd.solver.start <= 1'b1;
        cmd.solver.op <= OP_ROLLBACK;
        cmd.solver.branch <= branch;
      end

      // Release the buffer at the stop
      if (go_stop && consumed) begin
        cmd.cap_ctrl.retire <= 1'b1;
        cmd.cap_ctrl.buffer <= buffer;
      end
      if (release_check && buffer_held) begin
        cmd.cap_ctrl.retire <= 1'b1;
        cmd.cap_ctrl.buffer <= buffer;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $changed(obs_sw_sel) |-> obs_sw_strobe)
  else $error("sdf_job_seq_cmd: switch select changed without a strobe");
`endif

endmodule
