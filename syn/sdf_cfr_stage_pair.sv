// Both CFR stages for synthesis

module sdf_cfr_stage_pair (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input sdf_pkg::cfr_stage_cfg_t [sdf_pkg::NUM_CFR_STAGES-1:0] stage_cfg,
    input sdf_pkg::carrier_cfg_t [sdf_pkg::NUM_CARRIERS-1:0] carrier_cfg,
    input sdf_pkg::pulse_table_t pulse_table,
    input sdf_pkg::spill_table_t spill_table,
    input logic [sdf_pkg::NUM_CARRIERS-1:0] spill_stale,
    input sdf_pkg::cfr_bus_t in,
    output sdf_pkg::cfr_bus_t out,
    output logic [sdf_pkg::NUM_CFR_STAGES-1:0][sdf_pkg::NUM_GROUPS-1:0] peak_drop,
    output logic [sdf_pkg::NUM_CFR_STAGES-1:0][sdf_pkg::NUM_CARRIERS-1:0] budget_refusal
);

  sdf_pkg::cfr_bus_t [sdf_pkg::NUM_CFR_STAGES:0] bus;

  assign bus[0] = in;
  assign out = bus[sdf_pkg::NUM_CFR_STAGES];

  for (genvar stage = 0; stage < sdf_pkg::NUM_CFR_STAGES; stage++) begin : g_stage
    sdf_cfr_stage #(
        .CFG  (sdf_pkg::CFG_DEFAULT),
        .STAGE(stage)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .stage_cfg     (stage_cfg[stage]),
        .carrier_cfg   (carrier_cfg),
        .pulse_table   (pulse_table),
        .spill_table   (spill_table),
        .spill_stale   (spill_stale),
        .in            (bus[stage]),
        .out           (bus[stage+1]),
        .peak_drop     (peak_drop[stage]),
        .budget_refusal(budget_refusal[stage])
    );
  end

endmodule
