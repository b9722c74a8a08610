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

  // Outcome codes and the steps of a slot, one bin each
  covergroup seq_outcomes with function sample (int unsigned outcome_code);
    coverpoint outcome_code {bins code[] = {[0 : OUTCOMES - 1]};}
  endgroup

  covergroup seq_resets with function sample (int unsigned reset_step);
    coverpoint reset_step {bins state[] = {[0 : STEPS - 1]};}
  endgroup

  covergroup seq_soft_resets with function sample (int unsigned soft_reset_step);
    coverpoint soft_reset_step {bins state[] = {[0 : STEPS - 1]};}
  endgroup

  covergroup seq_swaps with function sample (int unsigned swap_step);
    coverpoint swap_step {bins state[] = {[0 : STEPS - 1]};}
  endgroup

  seq_outcomes outcomes = new;
  seq_resets resets = new;
  seq_soft_resets soft_resets = new;
  seq_swaps swaps = new;

  // Record every outcome, and resets and swap requests in every step
  always_ff @(posedge clk) begin
    if (rst_n && record) outcomes.sample(32'(outcome));
    for (int unsigned index = 0; index < STEPS; index++) begin
      if (!rst_n && step_last[index]) resets.sample(index);
      if (rst_n && step[index] && slot_soft_reset) soft_resets.sample(index);
      if (rst_n && step[index] && swap_start) swaps.sample(index);
    end
  end

endmodule
