// Job sequencer outcome records

module sdf_job_seq_record #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type coef_state_t = sdf_pkg::coef_state_t,
    parameter type align_result_t = sdf_pkg::align_result_t,
    parameter type accum_result_t = sdf_pkg::accum_result_t,
    parameter type readback_t = sdf_pkg::eng_branch_stat_t,
    parameter type branch_evt_t = sdf_pkg::eng_branch_evt_t,
    parameter type slot_end_t = sdf_pkg::eng_slot_end_t,
    localparam int unsigned NB = CFG.num_branches
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Stop of a slot or build
    input  logic                                           record,
    input  logic              [                    NB-1:0] record_hot,
    input  logic                                           record_slot,
    input  sdf_pkg::outcome_e                              record_outcome,
    input  logic                                           record_rollback,
    input  logic                                           align_reached,
    input  logic                                           accum_reached,
    input  logic                                           solve_reached,
    input  logic                                           build_reached,
    input  logic                                           record_probe,
    // Results of the units
    input  align_result_t                                  align_result,
    // The diagonal positions stay with the solver
    /* verilator lint_off UNUSEDSIGNAL */
    input  accum_result_t                                  accum_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sdf_pkg::fp32_t                                 normalized_error,
    input  logic              [sdf_pkg::CLAMP_COUNT_W-1:0] build_clamped,
    // Live state
    input  logic              [                    NB-1:0] swap_complete,
    input  logic              [                    NB-1:0] swap_busy,
    input  logic              [                    NB-1:0] build_busy,
    input  coef_state_t       [                    NB-1:0] coef_state,
    output readback_t         [                    NB-1:0] readback,
    output branch_evt_t       [                    NB-1:0] branch_evt,
    output logic              [                    NB-1:0] slot_ok,
    output slot_end_t         [                    NB-1:0] slot_end
);

  import sdf_pkg::*;

  localparam int unsigned COUNT_W = 16;

  outcome_e outcome[NB];
  logic [COUNT_W-1:0] outcome_count[NB];
  logic [CLAMP_COUNT_W-1:0] clamped[NB];
  align_result_t align_record[NB];
  logic [ENERGY_ACC_W-1:0] x_energy[NB];
  logic [ENERGY_ACC_W-1:0] e_energy[NB];
  fp32_t nerr[NB];

  // Record the stop and raise the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NB; index++) begin
        outcome[index] <= OUTCOME_OK;
        outcome_count[index] <= '0;
        clamped[index] <= '0;
        align_record[index] <= '0;
        x_energy[index] <= '0;
        e_energy[index] <= '0;
        nerr[index] <= '0;
      end
      branch_evt <= '0;
      slot_ok <= '0;
      slot_end <= '0;
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        branch_evt[index].outcome <= record && record_hot[index];
        slot_ok[index] <= record && record_hot[index] && record_slot && record_outcome == OUTCOME_OK;
        slot_end[index].probe <= record && record_hot[index] && record_slot && record_probe;
        slot_end[index].solver_diverging <= record && record_hot[index] && record_slot &&
            record_outcome == OUTCOME_DIVERGING && !build_reached;
        branch_evt[index].rollback <= record && record_rollback && record_hot[index];
        branch_evt[index].swap <= swap_complete[index];

        if (record && record_hot[index]) begin
          outcome[index] <= record_outcome;
          outcome_count[index] <= outcome_count[index] + 1'b1;
          clamped[index] <= build_reached ? build_clamped : '0;
        end

        // Keep what the slot reached, zero for the rest
        if (record && record_hot[index] && record_slot) begin
          align_record[index] <= align_reached ? align_result : '0;
          x_energy[index] <= accum_reached ? accum_result.x_energy : '0;
          e_energy[index] <= accum_reached ? accum_result.e_energy : '0;
          nerr[index] <= solve_reached ? normalized_error : '0;
        end
      end
    end
  end

  // Hold the coefficient state until the bank flips
  // The store commits about 44 clocks after the swap request and the bank
  // flips after 65, so the readback keeps the old state through the swap.
  coef_state_t coef_held[NB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NB; index++) begin
        coef_held[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (!swap_busy[index]) begin
          coef_held[index] <= coef_state[index];
        end
      end
    end
  end

  // Assemble the readback
  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      readback[index].outcome = outcome[index];
      readback[index].outcome_count = outcome_count[index];
      readback[index].clamped = clamped[index];
      readback[index].align = align_record[index];
      readback[index].x_energy = x_energy[index];
      readback[index].e_energy = e_energy[index];
      readback[index].normalized_error = nerr[index];
      readback[index].build_busy = build_busy[index];
      readback[index].coef = swap_busy[index] ? coef_held[index] : coef_state[index];
    end
  end

`ifndef SYNTHESIS
  // Held delay updates come only with an outcome record
  for (genvar index = 0; index < NB; index++) begin : g_end_check
    assert property (@(posedge clk) disable iff (!rst_n) slot_end[index] != '0 |->
        branch_evt[index].outcome)
    else $error("sdf_job_seq_record: held delay update without an outcome record");
  end
`endif

endmodule
