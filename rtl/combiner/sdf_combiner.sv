// Carrier combiner

module sdf_combiner #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic                                                  clk,
  input  logic                                                  rst_n,
  input  logic                                                  clear,
  input  sdf_pkg::cadence_t                                     cadence,
  input  logic [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
  input  logic [sdf_pkg::NUM_CARRIERS-1:0]                      s_axis_tvalid,
  output logic [sdf_pkg::NUM_CARRIERS-1:0]                      s_axis_tready,
  input  sdf_pkg::carrier_cfg_t [sdf_pkg::NUM_CARRIERS-1:0]     carrier_cfg,
  input  sdf_pkg::group_limit_cfg_t                             group_limit_cfg,
  input  logic [sdf_pkg::NUM_GROUPS-1:0]                        group_trip_clear,
  output sdf_pkg::comb_out_t                                    out,
  output logic [sdf_pkg::NUM_CARRIERS-1:0]                      underflow,
  output logic                                                  sum_saturation,
  output logic [sdf_pkg::NUM_GROUPS-1:0]                        group_trip,
  output logic [sdf_pkg::NUM_CARRIERS-1:0][31:0]                carrier_power,
  output logic [sdf_pkg::NUM_GROUPS-1:0][31:0]                  group_power,
  output logic [sdf_pkg::NUM_GROUPS-1:0]                        group_tripped
);

  import sdf_pkg::*;

  // Placeholder until the combiner lands
  assign s_axis_tready = '0;
  assign out = '0;
  assign underflow = '0;
  assign sum_saturation = 1'b0;
  assign group_trip = '0;
  assign carrier_power = '0;
  assign group_power = '0;
  assign group_tripped = '0;

endmodule
