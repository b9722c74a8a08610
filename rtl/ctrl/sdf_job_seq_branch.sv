// Adaptation job branch state

module sdf_job_seq_branch #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type coef_state_t = sdf_pkg::coef_state_t,
    parameter int unsigned AGE_W = 2,
    localparam int unsigned NB = CFG.num_branches,
    localparam int unsigned SW = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
    input logic clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the valid and compare flags of the coefficient state are read
    /* verilator lint_off UNUSEDSIGNAL */
    input coef_state_t [NB-1:0] coef_state,
    input logic [sdf_pkg::MAX_BRANCHES-1:0] requests,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NB-1:0] tripped,
    input logic [NB-1:0] soft_reset,
    input logic [NB-1:0] swap_busy,
    input logic [NB-1:0][AGE_W-1:0] own_age,
    input logic [sdf_pkg::BRANCH_INDEX_W-1:0] branch,
    input logic [sdf_pkg::BRANCH_INDEX_W-1:0] pickup_branch,
    input logic build_mode,
    input logic go_stop,
    input logic stop_tripped,
    input logic stop_swap,
    input logic stop_rollback,
    input logic [NB-1:0] swap_complete,
    output logic [NB-1:0] branch_hot,
    output logic [NB-1:0] pickup_hot,
    output logic [SW-1:0] switch_select,
    output logic trip_event,
    output logic disable_event,
    output logic bank_free,
    output logic coef_invalid,
    output logic pending_selected
);

  import sdf_pkg::*;

  localparam int unsigned OWN_SETTLE = 2;

  // Trips while a table is on trial
  logic [NB-1:0] commit_flight;
  logic [NB-1:0] on_trial;
  logic [NB-1:0] trip_latch;
  logic [NB-1:0] trip_taken;
  logic [NB-1:0] trip_spent;
  logic [NB-1:0] trial_over;
  logic [NB-1:0] trial_ending;
  logic [NB-1:0] trial_live;

  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      on_trial[index] = coef_state[index].compare_pending || commit_flight[index];
    end
  end

  // Select the slot's branch
  logic tripped_selected;
  logic latched_selected;
  logic enable_selected;
  logic busy_selected;
  logic [AGE_W-1:0] age_selected;
  logic valid_selected;

  always_comb begin
    tripped_selected = 1'b0;
    latched_selected = 1'b0;
    enable_selected = 1'b0;
    busy_selected = 1'b0;
    age_selected = '0;
    valid_selected = 1'b0;
    pending_selected = 1'b0;
    switch_select = '0;
    for (int unsigned index = 0; index < NB; index++) begin
      branch_hot[index] = branch == BRANCH_INDEX_W'(index);
      pickup_hot[index] = pickup_branch == BRANCH_INDEX_W'(index);
      if (branch_hot[index]) begin
        switch_select = SW'(index);
        tripped_selected = tripped[index] || soft_reset[index];
        latched_selected = trip_latch[index];
        enable_selected = requests[index];
        busy_selected = swap_busy[index];
        age_selected = own_age[index];
        valid_selected = coef_state[index].coef_valid;
        pending_selected = coef_state[index].compare_pending;
      end
    end
  end

  // Conditions of the slot's branch
  assign trip_event = !build_mode && (tripped_selected || latched_selected);
  assign disable_event = !build_mode && !enable_selected;
  assign bank_free = !busy_selected && age_selected >= AGE_W'(OWN_SETTLE);
  assign coef_invalid = !valid_selected;

  // Latch trips of a branch whose table is on trial
  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      trip_taken[index] = go_stop && !build_mode && branch_hot[index] && stop_tripped;
      trial_ending[index] = go_stop && branch_hot[index] && (stop_rollback || stop_swap && build_mode);
      trial_live[index] = on_trial[index] && !trial_over[index] && !trial_ending[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_flight <= '0;
      trip_latch <= '0;
      trip_spent <= '0;
      trial_over <= '0;
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (go_stop && stop_swap && !build_mode && branch_hot[index]) begin
          commit_flight[index] <= 1'b1;
        end else if (swap_complete[index]) begin
          commit_flight[index] <= 1'b0;
        end

        // End the trial at a rollback stop or a build swap, before the store clears
        // COMPARE_PENDING. A slot that starts right after must not meet the old table's trip.
        trial_over[index] <= on_trial[index] && (trial_over[index] || trial_ending[index]);

        // Ignore the trip that stopped a slot until its rollback has ended the trial
        trip_spent[index] <= on_trial[index] && (trip_spent[index] || trip_taken[index]);
        trip_latch[index] <= trial_live[index] && !trip_taken[index] && !trip_spent[index] &&
            (trip_latch[index] || tripped[index] || soft_reset[index]);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < NB; index++) begin : g_trial_check
    assert property (@(posedge clk) disable iff (!rst_n) trip_latch[index] |-> $past(
        on_trial[index]
    ))
    else $error("sdf_job_seq_branch: trip latched without a table on trial");
  end
`endif

endmodule
