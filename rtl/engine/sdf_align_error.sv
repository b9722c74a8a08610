// Aligned error

module sdf_align_error #(
    localparam int unsigned PHASES  = sdf_pkg::ALIGN_PHASES,
    localparam int unsigned YF_W    = sdf_pkg::SAMPLE_W + 1,
    localparam int unsigned GAIN_W  = sdf_pkg::INV_GAIN_W,
    localparam int unsigned LATENCY = 6
) (
    input  logic                                                         clk,
    input  logic                                                         advance,
    input  logic               [           $clog2(PHASES)-1:0]           phase,
    input  logic signed        [                   GAIN_W-1:0]           inv_gain_i,
    input  logic signed        [                   GAIN_W-1:0]           inv_gain_q,
    input  logic               [sdf_pkg::INV_GAIN_SHIFT_W-1:0]           shift,
    input  sdf_pkg::iq_t                                                 x,
    input  logic signed        [                   PHASES-1:0][YF_W-1:0] yf_i,
    input  logic signed        [                   PHASES-1:0][YF_W-1:0] yf_q,
    output sdf_pkg::iq_t                                                 x_out,
    output sdf_pkg::error_iq_t                                           e
);

  import sdf_pkg::*;

  localparam int unsigned PRODUCT_W = YF_W + GAIN_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned ROUNDED_W = TERM_W + 1;
  localparam int unsigned WIDE_SHIFT = TERM_W;
  localparam logic signed [ERROR_W-1:0] HIGH = {1'b0, {(ERROR_W - 1) {1'b1}}};
  localparam logic signed [ERROR_W-1:0] LOW = {1'b1, {(ERROR_W - 1) {1'b0}}};

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  function automatic error_t saturate(rounded_t value);
    if (value > ROUNDED_W'(HIGH)) begin
      return HIGH;
    end else if (value < ROUNDED_W'(LOW)) begin
      return LOW;
    end
    return ERROR_W'(value);
  endfunction

  iq_t [LATENCY-1:0] x_pipe;

  always_ff @(posedge clk) begin
    if (advance) begin
      x_pipe <= {x_pipe[LATENCY-2:0], x};
    end
  end

  assign x_out = x_pipe[LATENCY-1];

  // Select the phase
  logic signed [YF_W-1:0] pick_i;
  logic signed [YF_W-1:0] pick_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      pick_i <= yf_i[phase];
      pick_q <= yf_q[phase];
    end
  end

  // Multiply by the inverse gain
  product_t product_ii;
  product_t product_qq;
  product_t product_iq;
  product_t product_qi;

  always_ff @(posedge clk) begin
    if (advance) begin
      product_ii <= pick_i * inv_gain_i;
      product_qq <= pick_q * inv_gain_q;
      product_iq <= pick_i * inv_gain_q;
      product_qi <= pick_q * inv_gain_i;
    end
  end

  term_t term_i;
  term_t term_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      term_i <= TERM_W'(product_ii) - TERM_W'(product_qq);
      term_q <= TERM_W'(product_iq) + TERM_W'(product_qi);
    end
  end

  // Add half of 2^S, then shift
  // A shift at or above the term width leaves zero, because the rounding
  // constant then outweighs any term.
  logic wide;
  rounded_t round_i;
  rounded_t round_q;
  rounded_t half;

  assign half = (shift == '0) ? '0 : rounded_t'(1) <<< (shift - 1'b1);

  always_ff @(posedge clk) begin
    if (advance) begin
      wide <= 32'(shift) >= WIDE_SHIFT;
      round_i <= ROUNDED_W'(term_i) + half;
      round_q <= ROUNDED_W'(term_q) + half;
    end
  end

  error_t ya_i;
  error_t ya_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      ya_i <= wide ? '0 : saturate(round_i >>> shift);
      ya_q <= wide ? '0 : saturate(round_q >>> shift);
    end
  end

  // Subtract from the reference
  always_ff @(posedge clk) begin
    if (advance) begin
      e.i <= saturate(ROUNDED_W'(x_pipe[LATENCY-2].i) - ROUNDED_W'(ya_i));
      e.q <= saturate(ROUNDED_W'(x_pipe[LATENCY-2].q) - ROUNDED_W'(ya_q));
    end
  end

endmodule
