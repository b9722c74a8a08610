// Sine and cosine generator

module sdf_sincos (
  input  logic                                  clk,
  input  logic [sdf_pkg::CFR_PHASE_W-1:0]       phase,
  output logic signed [sdf_pkg::SINCOS_W-1:0]   cos_out,
  output logic signed [sdf_pkg::SINCOS_W-1:0]   sin_out
);

  import sdf_pkg::*;

  // Placeholder until the generator lands: latency SINCOS_LATENCY
  logic [CFR_PHASE_W-1:0] phase_delayed;

  sdf_delay #(
    .T    (logic [CFR_PHASE_W-1:0]),
    .DELAY(SINCOS_LATENCY)
  ) u_delay (
    .clk (clk),
    .din (phase),
    .dout(phase_delayed)
  );

  assign cos_out = '0;
  assign sin_out = '0;

endmodule
