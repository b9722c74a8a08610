// Combiner test harness

module tb_combiner (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  output logic [1:0]             cadence,
  input  logic [3:0][31:0]       s_axis_tdata,
  input  logic [3:0]             s_axis_tvalid,
  output logic [3:0]             s_axis_tready,
  input  logic [3:0]             cfg_enable,
  input  logic [3:0]             cfg_group,
  input  logic [3:0][15:0]       cfg_gain,
  input  logic [3:0][31:0]       cfg_freq,
  input  logic [3:0][ 3:0]       cfg_meter_window,
  input  logic [4:0]             group_window_log2,
  input  logic [1:0][31:0]       group_limit,
  input  logic [1:0]             group_trip_clear,
  input  logic [3:0][31:0]       nco_phase,
  input  logic [3:0]             nco_sync,
  output logic [1:0][31:0]       x,
  output logic [1:0][31:0]       x0,
  output logic [3:0][ 1:0][15:0] phase,
  output logic [3:0][31:0]       energy,
  output logic [3:0]             enable,
  output logic [3:0]             group,
  output logic [3:0]             underflow,
  output logic                   sum_saturation,
  output logic [1:0]             group_trip,
  output logic [3:0][31:0]       carrier_power,
  output logic [1:0][31:0]       group_power,
  output logic [1:0]             group_tripped
);

  import sdf_pkg::*;

  carrier_cfg_t [NUM_CARRIERS-1:0] carrier_cfg;
  group_limit_cfg_t group_limit_cfg;
  comb_out_t out;

  // Build the configuration structs; the CFR fields carry a fixed pattern
  always_comb begin
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_cfg[carrier].enable = cfg_enable[carrier];
      carrier_cfg[carrier].group = cfg_group[carrier];
      carrier_cfg[carrier].gain = cfg_gain[carrier];
      carrier_cfg[carrier].freq = cfg_freq[carrier];
      carrier_cfg[carrier].evm_budget = 16'h5a5a;
      carrier_cfg[carrier].cfr_weight = 16'ha5a5;
      carrier_cfg[carrier].pulse_energy = 16'h3c3c;
      carrier_cfg[carrier].meter_window = cfg_meter_window[carrier];
    end
    group_limit_cfg.window_log2 = group_window_log2;
    group_limit_cfg.limit = group_limit;
  end

  sdf_cadence u_cadence (
    .clk    (clk),
    .rst_n  (rst_n),
    .cadence(cadence)
  );

  sdf_combiner #(
    .CFG(CFG_DEFAULT)
  ) u_combiner (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .cadence         (cadence),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .carrier_cfg     (carrier_cfg),
    .group_limit_cfg (group_limit_cfg),
    .group_trip_clear(group_trip_clear),
    .nco_phase       (nco_phase),
    .nco_sync        (nco_sync),
    .out             (out),
    .underflow       (underflow),
    .sum_saturation  (sum_saturation),
    .group_trip      (group_trip),
    .carrier_power   (carrier_power),
    .group_power     (group_power),
    .group_tripped   (group_tripped)
  );

  assign x = out.x;
  assign x0 = out.x0;
  assign phase = out.phase;
  assign energy = out.energy;
  assign enable = out.enable;
  assign group = out.group;

endmodule
