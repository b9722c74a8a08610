// FP32 reciprocal

module sdf_fp_recip (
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
  localparam int unsigned STEP_LATENCY = 2 * MUL_LATENCY + ADD_LATENCY;
  localparam fp32_t TWO = 32'h4000_0000;

  typedef logic signed [9:0] exp_t;

  // Split into a mantissa in [1, 2) and an exponent, and read the seed
  fp32_t mant_0;
  fp32_t seed_0;
  exp_t  exp_0;

  always_ff @(posedge clk) begin
    mant_0 <= {1'b0, 8'd127, a[22:0]};
    seed_0 <= sdf_fp_seed_pkg::RECIP_SEED[a[22:16]];
    exp_0  <= exp_t'(a[30:23]) - exp_t'(127);
  end

  // Refine by r = r * (2 - m * r)
  fp32_t mant_step[STEPS+1];
  fp32_t root_step[STEPS+1];

  assign mant_step[0] = mant_0;
  assign root_step[0] = seed_0;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    fp32_t estimate;

    sdf_fp_mul u_product (
        .clk(clk),
        .a  (mant_step[step]),
        .b  (root_step[step]),
        .y  (estimate)
    );

    sdf_fp_newton_update #(
        .CONSTANT        (TWO),
        .ESTIMATE_LATENCY(MUL_LATENCY)
    ) u_update (
        .clk      (clk),
        .root     (root_step[step]),
        .estimate (estimate),
        .root_next(root_step[step+1])
    );

    sdf_delay #(
        .T    (fp32_t),
        .DELAY(STEP_LATENCY)
    ) u_mant_delay (
        .clk (clk),
        .din (mant_step[step]),
        .dout(mant_step[step+1])
    );
  end

  // Apply the exponent
  sdf_fp_newton_finish #(
      .LATENCY(RECIP_LATENCY)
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
  else $error("sdf_fp_recip: input is not positive and normal");
  initial begin
    assert (RECIP_LATENCY == STEPS * STEP_LATENCY + 2)
    else $error("sdf_fp_recip: RECIP_LATENCY does not match the pipeline");
  end
`endif

endmodule
