// Ramp step divider

module sdf_protect_step (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [sdf_dpd_pkg::RAMP_LEN_W-1:0] ramp_len,
    output logic [    sdf_dpd_pkg::GAIN_W-1:0] step,
    output logic [sdf_dpd_pkg::RAMP_LEN_W-1:0] step_ramp_len
);

  import sdf_dpd_pkg::*;

  // Restoring division of unity gain by ramp_len, one quotient bit per clock, rerun forever.
  // The divisor is shown with its quotient so that a trip can latch a matching pair.
  localparam int unsigned BITS = GAIN_W;
  localparam int unsigned REM_W = RAMP_LEN_W + 1;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC_W;

  logic [$clog2(BITS)-1:0] bit_count;
  logic [RAMP_LEN_W-1:0] divisor;
  logic [RAMP_LEN_W-1:0] remainder;
  logic [GAIN_W-2:0] quotient;
  logic [REM_W-1:0] shifted;
  logic fits;

  assign shifted = {remainder, GAIN_ONE[bit_count]};
  assign fits = shifted >= REM_W'(divisor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_count <= ($clog2(BITS))'(BITS - 1);
      divisor <= '0;
      remainder <= '0;
      quotient <= '0;
      step <= '0;
      step_ramp_len <= '0;
    end else begin
      remainder <= RAMP_LEN_W'(fits ? shifted - REM_W'(divisor) : shifted);
      quotient  <= {quotient[GAIN_W-3:0], fits};
      if (bit_count == '0) begin
        step <= {quotient, fits};
        step_ramp_len <= divisor;
        bit_count <= ($clog2(BITS))'(BITS - 1);
        divisor <= ramp_len;
        remainder <= '0;
      end else begin
        bit_count <= bit_count - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) bit_count < ($clog2(BITS))'(BITS))
  else $error("sdf_protect_step: bit count out of range");
  assert property (@(posedge clk) disable iff (!rst_n) bit_count == '0 && divisor != '0 |=> step <= GAIN_ONE)
  else $error("sdf_protect_step: step above unity");
`endif

endmodule
