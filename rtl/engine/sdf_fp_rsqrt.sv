// FP32 reciprocal square root

module sdf_fp_rsqrt (
    input  logic           clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           flush,
    input  logic           valid_in,
    input  sdf_pkg::fp32_t a,
    output logic           valid_out,
    output sdf_pkg::fp32_t y
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  localparam int unsigned STEPS = 2;
  localparam int unsigned STEP_LATENCY = 3 * MUL_LATENCY + ADD_LATENCY;
  localparam fp32_t THREE_HALVES = 32'h3FC0_0000;

  typedef logic signed [9:0] exp_t;

  // Split into m in [1, 4) and an even exponent, and read the seed
  logic odd;
  exp_t unbiased;

  assign unbiased = exp_t'(a[30:23]) - exp_t'(127);
  assign odd = unbiased[0];

  fp32_t half_0;
  fp32_t seed_0;
  exp_t  exp_0;

  always_ff @(posedge clk) begin
    half_0 <= {1'b0, odd ? 8'd127 : 8'd126, a[22:0]};
    seed_0 <= sdf_fp_seed_pkg::RSQRT_SEED[{odd, a[22:17]}];
    exp_0  <= unbiased >>> 1;
  end

  // Refine by y = y * (1.5 - y * y * m / 2)
  fp32_t half_step[STEPS+1];
  fp32_t root_step[STEPS+1];

  assign half_step[0] = half_0;
  assign root_step[0] = seed_0;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    fp32_t square;
    fp32_t half_delayed;
    fp32_t scaled;

    sdf_fp_mul u_square (
        .clk(clk),
        .a  (root_step[step]),
        .b  (root_step[step]),
        .y  (square)
    );

    sdf_delay #(
        .T    (fp32_t),
        .DELAY(MUL_LATENCY)
    ) u_half_delay (
        .clk (clk),
        .din (half_step[step]),
        .dout(half_delayed)
    );

    sdf_fp_mul u_scaled (
        .clk(clk),
        .a  (square),
        .b  (half_delayed),
        .y  (scaled)
    );

    sdf_fp_newton_update #(
        .CONSTANT        (THREE_HALVES),
        .ESTIMATE_LATENCY(2 * MUL_LATENCY)
    ) u_update (
        .clk      (clk),
        .root     (root_step[step]),
        .estimate (scaled),
        .root_next(root_step[step+1])
    );

    sdf_delay #(
        .T    (fp32_t),
        .DELAY(STEP_LATENCY)
    ) u_half_step_delay (
        .clk (clk),
        .din (half_step[step]),
        .dout(half_step[step+1])
    );
  end

  // Apply the exponent
  sdf_fp_newton_finish #(
      .LATENCY(RSQRT_LATENCY)
  ) u_finish (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .valid_in (valid_in),
      .exponent (exp_0),
      .root     (root_step[STEPS]),
      .valid_out(valid_out),
      .y        (y)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_in |-> !a[31] && a[30:23] != 8'd0 && a[30:23] != 8'hFF)
  else $error("sdf_fp_rsqrt: input is not positive and normal");
  initial begin
    assert (RSQRT_LATENCY == STEPS * STEP_LATENCY + 2)
    else $error("sdf_fp_rsqrt: RSQRT_LATENCY does not match the pipeline");
  end
`endif

endmodule
