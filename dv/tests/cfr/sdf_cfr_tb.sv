// CFR testbench top

module sdf_cfr_tb #(
    localparam int unsigned EVENTS_W = 2 * (sdf_pkg::NUM_GROUPS + sdf_pkg::NUM_CARRIERS)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                clear,
    input  sdf_pkg::cfr_stage_cfg_t                             stage_cfg_0,
    input  sdf_pkg::cfr_stage_cfg_t                             stage_cfg_1,
    input  sdf_pkg::carrier_cfg_t   [sdf_pkg::NUM_CARRIERS-1:0] carrier_cfg,
    input  sdf_pkg::spill_table_t                               spill_table,
    input  logic                    [sdf_pkg::NUM_CARRIERS-1:0] spill_stale,
    input  sdf_pkg::mem_req_t                                   table_req,
    output sdf_pkg::mem_rsp_t                                   table_rsp,
    input  sdf_pkg::cfr_bus_t                                   stage_in,
    output sdf_pkg::cfr_bus_t                                   middle,
    output sdf_pkg::cfr_bus_t                                   out,
    output logic                    [  sdf_pkg::NUM_GROUPS-1:0] peak_drop_0,
    output logic                    [  sdf_pkg::NUM_GROUPS-1:0] peak_drop_1,
    output logic                    [sdf_pkg::NUM_CARRIERS-1:0] budget_refusal_0,
    output logic                    [sdf_pkg::NUM_CARRIERS-1:0] budget_refusal_1,
    output logic                    [             EVENTS_W-1:0] events
);

  sdf_pkg::pulse_table_t pulse_table;

  // Gather the drop and refusal strobes of both stages, which the bench reads in every clock
  assign events = {budget_refusal_1, budget_refusal_0, peak_drop_1, peak_drop_0};

  // Pulse table
  sdf_pulse_table u_pulse_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (table_req),
      .rsp        (table_rsp),
      .pulse_table(pulse_table)
  );

  // Both stages in series
  sdf_cfr_stage #(
      .STAGE(0)
  ) u_stage_0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .stage_cfg     (stage_cfg_0),
      .carrier_cfg   (carrier_cfg),
      .pulse_table   (pulse_table),
      .spill_table   (spill_table),
      .spill_stale   (spill_stale),
      .in            (stage_in),
      .out           (middle),
      .peak_drop     (peak_drop_0),
      .budget_refusal(budget_refusal_0)
  );

  sdf_cfr_stage #(
      .STAGE(1)
  ) u_stage_1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .stage_cfg     (stage_cfg_1),
      .carrier_cfg   (carrier_cfg),
      .pulse_table   (pulse_table),
      .spill_table   (spill_table),
      .spill_stale   (spill_stale),
      .in            (middle),
      .out           (out),
      .peak_drop     (peak_drop_1),
      .budget_refusal(budget_refusal_1)
  );

endmodule
