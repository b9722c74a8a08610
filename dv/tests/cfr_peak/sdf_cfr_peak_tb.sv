// CFR peak detector test wrapper

module sdf_cfr_peak_tb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic [63:0] x,
    input  logic [63:0] x0,
    input  logic [15:0] threshold,
    input  logic [ 4:0] pulse_len,
    output logic [74:0] peak
);

  sdf_pkg::peak_t record;

  sdf_cfr_peak_detect #(
      .CFG(sdf_pkg::CFG_DEFAULT)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .x        (sdf_pkg::iq2_t'(x)),
      .x0       (sdf_pkg::iq2_t'(x0)),
      .raw_x    (sdf_pkg::iq2_t'(x)),
      .raw_x0   (sdf_pkg::iq2_t'(x0)),
      .threshold(threshold),
      .pulse_len(pulse_len),
      .peak     (record)
  );

  assign peak = record;

endmodule
