// Alignment envelope

module sdf_align_envelope (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,
    input  logic         valid_in,
    input  sdf_pkg::iq_t x_in,
    input  sdf_pkg::iq_t y_in,
    output logic         valid_out,
    output sdf_pkg::iq_t x_out,
    output sdf_pkg::iq_t y_out
);

  import sdf_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned RADICAND_W = 2 * SAMPLE_W;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned SQRT_STEPS = 2;
  localparam int unsigned SQRT_LATENCY = ROOT_W / SQRT_STEPS;
  localparam int unsigned AMP_W = SAMPLE_W - 1;
  localparam int unsigned SPAN = 8;
  localparam int unsigned SPAN_SHIFT = $clog2(SPAN);
  localparam int unsigned SUM_W = AMP_W + SPAN_SHIFT;
  localparam int unsigned FILL_W = $clog2(SPAN + 1);

  // Clocks from the input to the amplitude register
  localparam int unsigned AMP_LATENCY = 2 + SQRT_LATENCY + 1;

  localparam logic [ROOT_W-1:0] AMP_MAX = ROOT_W'((1 << AMP_W) - 1);

  typedef logic [AMP_W-1:0] amp_t;
  typedef logic [SUM_W-1:0] sum_t;

  iq_t [STREAMS-1:0] sample;

  assign sample[0] = x_in;
  assign sample[1] = y_in;

  // Track the samples through the amplitude pipeline
  logic [AMP_LATENCY-1:0] valid_pipe;
  logic amp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[AMP_LATENCY-2:0], valid_in};
    end
  end

  assign amp_valid = valid_pipe[AMP_LATENCY-1];

  // Count the amplitudes until the span is full
  logic [FILL_W-1:0] fill;
  logic full;

  assign full = 32'(fill) >= SPAN - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      valid_out <= 1'b0;
    end else if (clear) begin
      fill <= '0;
      valid_out <= 1'b0;
    end else begin
      valid_out <= amp_valid && full;
      if (amp_valid && !full) begin
        fill <= fill + 1'b1;
      end
    end
  end

  sum_t [STREAMS-1:0] span_sum;

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    // Square and sum
    logic signed [RADICAND_W-1:0] square_i;
    logic signed [RADICAND_W-1:0] square_q;
    logic [RADICAND_W-1:0] radicand;
    logic [ROOT_W-1:0] root;
    amp_t amplitude;

    always_ff @(posedge clk) begin
      square_i <= sample[s].i * sample[s].i;
      square_q <= sample[s].q * sample[s].q;
      radicand <= $unsigned(square_i) + $unsigned(square_q);
    end

    sdf_dpd_sqrt #(
        .IN_W           (RADICAND_W),
        .STEPS_PER_STAGE(SQRT_STEPS)
    ) u_sqrt (
        .clk     (clk),
        .radicand(radicand),
        .root    (root)
    );

    // Clamp the amplitude to 15 bits
    always_ff @(posedge clk) begin
      amplitude <= (root > AMP_MAX) ? AMP_MAX[AMP_W-1:0] : root[AMP_W-1:0];
    end

    // Keep the sum of the last eight amplitudes
    amp_t [SPAN-1:0] history;

    always_ff @(posedge clk) begin
      if (clear) begin
        history <= '0;
        span_sum[s] <= '0;
      end else if (amp_valid) begin
        history <= {history[SPAN-2:0], amplitude};
        span_sum[s] <= span_sum[s] + SUM_W'(amplitude) - SUM_W'(history[SPAN-1]);
      end
    end
  end

  always_comb begin
    x_out   = '0;
    y_out   = '0;
    x_out.i = SAMPLE_W'(span_sum[0] >> SPAN_SHIFT);
    y_out.i = SAMPLE_W'(span_sum[1] >> SPAN_SHIFT);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) valid_out |-> 32'(fill) == SPAN - 1)
  else $error("sdf_align_envelope: envelope sample before the span is full");
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !amp_valid && !valid_out)
  else $error("sdf_align_envelope: sample from before a clear");
`endif

endmodule
