// Power monitor and PA protection

module sdf_power_protect #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  input  sdf_pkg::iq2_t          u,
  input  sdf_pkg::protect_cfg_t  cfg,
  input  logic                   trip_clear,
  output sdf_pkg::iq2_t          dac,
  output logic                   trip,
  output logic                   tripped,
  output logic [31:0]            mean_power,
  output logic [31:0]            peak_power
);

  import sdf_pkg::*;

  // Placeholder until the monitor lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac <= '0;
    end else begin
      dac <= clear ? '0 : u;
    end
  end

  assign trip = 1'b0;
  assign tripped = 1'b0;
  assign mean_power = '0;
  assign peak_power = '0;

endmodule
