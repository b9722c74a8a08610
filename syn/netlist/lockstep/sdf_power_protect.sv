// Power monitor netlist beside its RTL

module sdf_power_protect #(
    /* verilator lint_off UNUSEDPARAM */
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  sdf_pkg::iq2_t                u,
    input  sdf_pkg::protect_cfg_t        cfg,
    input  logic                         trip_clear,
    output sdf_pkg::iq2_t                dac,
    output logic                         trip,
    output logic                         tripped,
    output logic                         gain_unity,
    output logic                  [31:0] mean_power,
    output logic                  [31:0] peak_power
);

  sdf_pkg::iq2_t netlist_dac;
  logic netlist_trip, netlist_tripped, netlist_gain_unity;
  logic [31:0] netlist_mean_power, netlist_peak_power;
  logic reset_seen = 1'b0;

  sdf_power_protect__rtl #(
      .CFG(CFG)
  ) u_rtl (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .u         (u),
      .cfg       (cfg),
      .trip_clear(trip_clear),
      .dac       (dac),
      .trip      (trip),
      .tripped   (tripped),
      .gain_unity(gain_unity),
      .mean_power(mean_power),
      .peak_power(peak_power)
  );

  sdf_power_protect__netlist u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .u         (u),
      .cfg       (cfg),
      .trip_clear(trip_clear),
      .dac       (netlist_dac),
      .trip      (netlist_trip),
      .tripped   (netlist_tripped),
      .gain_unity(netlist_gain_unity),
      .mean_power(netlist_mean_power),
      .peak_power(netlist_peak_power)
  );

  // Compare the outputs on every clock after the first reset
  // This is a plain always block, because the flag must start from its declared value.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && {netlist_dac, netlist_trip, netlist_tripped, netlist_gain_unity,
                                netlist_mean_power, netlist_peak_power} !==
                 {dac, trip, tripped, gain_unity, mean_power, peak_power}) begin
      $error("lockstep: sdf_power_protect netlist %h, RTL %h",
             {netlist_dac, netlist_trip, netlist_tripped, netlist_gain_unity, netlist_mean_power,
              netlist_peak_power}, {dac, trip, tripped, gain_unity, mean_power, peak_power});
    end
  end

endmodule
