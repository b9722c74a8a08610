// CFR stage

module sdf_cfr_stage #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
  parameter int unsigned STAGE = 0
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  logic                                              clear,
  input  sdf_pkg::cfr_stage_cfg_t                           stage_cfg,
  input  sdf_pkg::carrier_cfg_t [sdf_pkg::NUM_CARRIERS-1:0] carrier_cfg,
  input  sdf_pkg::pulse_table_t                             pulse_table,
  input  sdf_pkg::cfr_bus_t                                 in,
  output sdf_pkg::cfr_bus_t                                 out,
  output logic [sdf_pkg::NUM_GROUPS-1:0]                    peak_drop,
  output logic [sdf_pkg::NUM_CARRIERS-1:0]                  budget_refusal
);

  import sdf_pkg::*;

  // Placeholder until the stage lands
  always_ff @(posedge clk) begin
    out <= in;
  end

  assign peak_drop = '0;
  assign budget_refusal = '0;

endmodule
