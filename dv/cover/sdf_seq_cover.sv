// Job sequencer cover points

module sdf_seq_cover #(
    parameter  int unsigned STEPS    = 14,
    parameter  int unsigned BRANCHES = 4,
    localparam int unsigned OUTCOMES = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             record,
    input sdf_pkg::outcome_e                outcome,
    input logic              [   STEPS-1:0] step,
    input logic                             slot_soft_reset,
    input logic              [BRANCHES-1:0] swap_busy
);

  logic [STEPS-1:0] step_last;
  logic [BRANCHES-1:0] busy_last;
  logic swap_start;

  // Keep the step through a reset, which clears the sequencer at once
  always_ff @(posedge clk) begin
    step_last <= step;
    busy_last <= swap_busy;
  end

  assign swap_start = (swap_busy & ~busy_last) != '0;

  // Record every outcome code
  for (genvar code = 0; code < OUTCOMES; code++) begin : g_outcome
    c_record :
    cover property (@(posedge clk) disable iff (!rst_n) record && 32'(outcome) == code);
  end

  // Reset, soft reset and swap requests in every step of a slot
  for (genvar index = 0; index < STEPS; index++) begin : g_step
    c_reset :
    cover property (@(posedge clk) !rst_n && step_last[index]);

    c_soft_reset :
    cover property (@(posedge clk) disable iff (!rst_n) step[index] && slot_soft_reset);

    c_swap :
    cover property (@(posedge clk) disable iff (!rst_n) step[index] && swap_start);
  end

endmodule
