// Newton-Raphson result scaling

module sdf_fp_newton_finish #(
    parameter  int unsigned LATENCY = 3,
    localparam int unsigned EXP_W   = 10
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       valid_in,
    input  logic signed    [EXP_W-1:0] exponent,
    input  sdf_pkg::fp32_t             root,
    output logic                       valid_out,
    output sdf_pkg::fp32_t             y
);

  import sdf_pkg::*;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Apply the exponent, flushing a result below the least normal
  exp_t exp_last;
  exp_t exp_out;

  sdf_delay #(
      .T    (exp_t),
      .DELAY(LATENCY - 2)
  ) u_exp_delay (
      .clk (clk),
      .din (exponent),
      .dout(exp_last)
  );

  assign exp_out = exp_t'(root[30:23]) - exp_last;

  always_ff @(posedge clk) begin
    if (root[30:23] == 8'd0 || exp_out < 1) begin
      y <= {root[31], 31'd0};
    end else begin
      y <= {root[31], exp_out[7:0], root[22:0]};
    end
  end

  // Track valid data, cleared by a flush
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], valid_in};
    end
  end

  assign valid_out = valid_pipe[LATENCY-1];

endmodule
