// Peak detector stand-in that plays back test peaks

module sdf_cfr_peak_detect #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  sdf_pkg::iq2_t         x,
    input  sdf_pkg::iq2_t         x0,
    input  sdf_pkg::iq2_t         raw_x,
    input  sdf_pkg::iq2_t         raw_x0,
    input  logic           [15:0] threshold,
    input  logic           [ 4:0] pulse_len,
    output sdf_pkg::peak_t        peak
);

  // Written by the testbench in every clock
  sdf_pkg::peak_t inject;

  assign peak = inject;

endmodule
