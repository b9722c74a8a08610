// CFR peak detector

module sdf_cfr_peak_detect #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic           clk,
  input  logic           rst_n,
  input  logic           clear,
  input  sdf_pkg::iq2_t  x,
  input  sdf_pkg::iq2_t  x0,
  input  logic [15:0]    threshold,
  input  logic [4:0]     pulse_len,
  output sdf_pkg::peak_t peak
);

  import sdf_pkg::*;

  // Placeholder until the detector lands
  assign peak = '0;

endmodule
