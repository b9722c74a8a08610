// CFR peak excess and group split

module sdf_cfr_excess #(
    parameter int unsigned LATENCY = 17
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  sdf_cfr_pkg::peak_survivor_t                         survivor,
    input  sdf_pkg::iq2_t                                       x,
    input  sdf_pkg::iq2_t                                       x0,
    input  logic                        [sdf_pkg::SAMPLE_W-1:0] threshold,
    output sdf_pkg::peak_t                                      peak
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned RSQRT_LATENCY = 11;
  localparam int unsigned DIVIDE_LATENCY = 9;
  localparam int unsigned ROOT_W = PEAK_FRAC_W + 1;
  localparam int unsigned EXP_W = $clog2(PEAK_POWER_W / 2 + 1);
  localparam int unsigned HALF_EXP = PEAK_POWER_W / 2 - 1;
  localparam int unsigned RATIO_W = SAMPLE_W + ROOT_W;
  localparam int unsigned GAIN_W = PEAK_FRAC_W + 2;
  localparam int unsigned SCALED_W = PEAK_VALUE_W + GAIN_W;
  localparam int unsigned PART_W = CANCEL_W + GAIN_W;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned DOT_W = PRODUCT_W + 1;
  localparam int unsigned DOT_ENERGY_W = PRODUCT_W;
  localparam int unsigned ONE = 1 << PEAK_FRAC_W;
  localparam int unsigned HALF = 1 << (PEAK_FRAC_W - 1);

  typedef logic [ROOT_W-1:0] root_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [RATIO_W-1:0] ratio_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [CANCEL_W-1:0] cancel_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic [DOT_ENERGY_W-1:0] energy_t;

  // Reciprocal root of the peak power
  root_t root;
  exp_t  exponent;

  sdf_rsqrt #(
      .IN_W   (PEAK_POWER_W),
      .FRAC_W (PEAK_FRAC_W),
      .EXP_W  (EXP_W),
      .LATENCY(RSQRT_LATENCY)
  ) u_rsqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .value   (survivor.power),
      .root    (root),
      .exponent(exponent)
  );

  // Scale the survivor's threshold by the root
  logic [SAMPLE_W-1:0] threshold_11;
  ratio_t threshold_root_12;
  exp_t exponent_12;

  sdf_delay #(
      .T    (logic [SAMPLE_W-1:0]),
      .DELAY(RSQRT_LATENCY)
  ) u_threshold_delay (
      .clk (clk),
      .din (threshold),
      .dout(threshold_11)
  );

  always_ff @(posedge clk) begin
    threshold_root_12 <= ratio_t'(threshold_11) * ratio_t'(root);
    exponent_12 <= exponent;
  end

  // Align to T / |p| and subtract from one, which clamps at zero
  logic [EXP_W-1:0] shift;
  ratio_t ratio;
  gain_t gain_13;

  assign shift = exponent_12 >= exp_t'(HALF_EXP) ? '0 : exp_t'(HALF_EXP) - exponent_12;
  assign ratio = threshold_root_12 >> shift;

  always_ff @(posedge clk) begin
    gain_13 <= ratio >= ratio_t'(ONE) ? '0 : gain_t'(ONE) - gain_t'(ratio);
  end

  // Scale the peak value by the gain
  peak_iq_t value_13;
  scaled_t  scaled_i_14;
  scaled_t  scaled_q_14;

  sdf_delay #(
      .T    (peak_iq_t),
      .DELAY(13)
  ) u_value_delay (
      .clk (clk),
      .din (survivor.value),
      .dout(value_13)
  );

  always_ff @(posedge clk) begin
    scaled_i_14 <= scaled_t'(value_13.i) * scaled_t'(gain_13);
    scaled_q_14 <= scaled_t'(value_13.q) * scaled_t'(gain_13);
  end

  // Round the excess, half up
  // The fraction and the unused sign extension are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  scaled_t rounded_i;
  scaled_t rounded_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cancel_iq_t alpha_15;

  assign rounded_i = scaled_i_14 + scaled_t'(HALF);
  assign rounded_q = scaled_q_14 + scaled_t'(HALF);

  always_ff @(posedge clk) begin
    alpha_15.i <= rounded_i[PEAK_FRAC_W+:CANCEL_W];
    alpha_15.q <= rounded_q[PEAK_FRAC_W+:CANCEL_W];
  end

  // Select the peak sample and form Re(x0 * conj(x)) and |x|^2
  iq_t sample_1;
  iq_t group_1;
  product_t dot_i_1;
  product_t dot_q_1;
  product_t square_i_1;
  product_t square_q_1;

  assign sample_1 = x[survivor.slot];
  assign group_1  = x0[survivor.slot];

  always_ff @(posedge clk) begin
    dot_i_1 <= product_t'(group_1.i) * product_t'(sample_1.i);
    dot_q_1 <= product_t'(group_1.q) * product_t'(sample_1.q);
    square_i_1 <= product_t'(sample_1.i) * product_t'(sample_1.i);
    square_q_1 <= product_t'(sample_1.q) * product_t'(sample_1.q);
  end

  dot_t dot_2;
  energy_t energy_2;

  always_ff @(posedge clk) begin
    dot_2 <= dot_t'(dot_i_1) + dot_t'(dot_q_1);
    energy_2 <= energy_t'(square_i_1) + energy_t'(square_q_1);
  end

  // Clamp the share to [0, 1] before dividing
  logic dot_positive;

  assign dot_positive = !dot_2[DOT_W-1] && dot_2 != '0;

  logic full_3;
  energy_t numerator_3;
  energy_t denominator_3;

  always_ff @(posedge clk) begin
    full_3 <= !dot_positive ? 1'b0 : dot_2 >= dot_t'({1'b0, energy_2});
    if (!dot_positive || dot_2 >= dot_t'({1'b0, energy_2})) begin
      numerator_3   <= '0;
      denominator_3 <= energy_t'(1);
    end else begin
      numerator_3   <= energy_t'(dot_2);
      denominator_3 <= energy_2;
    end
  end

  logic [PEAK_FRAC_W-1:0] quotient_12;
  logic full_12;

  sdf_fraction #(
      .DEN_W         (DOT_ENERGY_W),
      .QUOT_W        (PEAK_FRAC_W),
      .BITS_PER_STAGE(2),
      .LATENCY       (DIVIDE_LATENCY)
  ) u_fraction (
      .clk        (clk),
      .rst_n      (rst_n),
      .numerator  (numerator_3),
      .denominator(denominator_3),
      .quotient   (quotient_12)
  );

  sdf_delay #(
      .T    (logic),
      .DELAY(DIVIDE_LATENCY)
  ) u_full_delay (
      .clk (clk),
      .din (full_3),
      .dout(full_12)
  );

  // The zero case already divides 0 by 1
  gain_t share_13;
  gain_t share_14;
  gain_t share_15;
  gain_t share_16;

  always_ff @(posedge clk) begin
    share_13 <= full_12 ? gain_t'(ONE) : gain_t'({1'b0, quotient_12});
    share_14 <= share_13;
    share_15 <= share_14;
    share_16 <= share_15;
  end

  // Split the excess
  part_t part_i_16;
  part_t part_q_16;
  cancel_iq_t alpha_16;

  always_ff @(posedge clk) begin
    part_i_16 <= part_t'(alpha_15.i) * part_t'(share_15);
    part_q_16 <= part_t'(alpha_15.q) * part_t'(share_15);
    alpha_16  <= alpha_15;
  end

  // The fraction and the unused sign extension are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  part_t   part_round_i;
  part_t   part_round_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cancel_t alpha0_i;
  cancel_t alpha0_q;

  assign part_round_i = part_i_16 + part_t'(HALF);
  assign part_round_q = part_q_16 + part_t'(HALF);
  assign alpha0_i = part_round_i[PEAK_FRAC_W+:CANCEL_W];
  assign alpha0_q = part_round_q[PEAK_FRAC_W+:CANCEL_W];

  // Carry valid and slot
  logic valid_16;
  logic slot_16;

  sdf_delay #(
      .T    (logic [1:0]),
      .DELAY(16)
  ) u_valid_delay (
      .clk (clk),
      .din ({survivor.valid, survivor.slot}),
      .dout({valid_16, slot_16})
  );

  // Drop a peak whose excess rounds to zero and clear empty records
  logic keep;

  assign keep = valid_16 && alpha_16 != '0;

  always_ff @(posedge clk) begin
    peak <= '0;
    if (keep) begin
      peak.valid <= 1'b1;
      peak.slot <= slot_16;
      peak.owner <= share_16 < gain_t'(HALF);
      peak.alpha[0].i <= alpha0_i;
      peak.alpha[0].q <= alpha0_q;
      peak.alpha[1].i <= alpha_16.i - alpha0_i;
      peak.alpha[1].q <= alpha_16.q - alpha0_q;
    end
  end

  if (LATENCY != RSQRT_LATENCY + 6) begin : g_latency_check
    $error("sdf_cfr_excess latency is the root latency plus six");
  end

`ifndef SYNTHESIS
  // The share never leaves [0, 1]
  assert property (@(posedge clk) disable iff (!rst_n) !share_13[GAIN_W-1] && share_13 <= gain_t'(ONE))
  else $error("group share out of range");

  // The owner holds the larger part, up to rounding
  function automatic int magnitude(cancel_t value);
    return value < 0 ? -int'(value) : int'(value);
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) !peak.owner |-> magnitude(
      peak.alpha[1].i
  ) <= magnitude(
      peak.alpha[0].i
  ) + 1 && magnitude(
      peak.alpha[1].q
  ) <= magnitude(
      peak.alpha[0].q
  ) + 1)
  else $error("owner holds the smaller part");
`endif

endmodule
