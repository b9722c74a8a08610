// CFR peak excess and group split

module sdf_cfr_excess #(
    parameter int unsigned LATENCY = 17
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  sdf_cfr_pkg::peak_survivor_t                         survivor,
    input  sdf_pkg::iq2_t                                       x,
    input  sdf_pkg::iq2_t                                       x0,
    input  sdf_pkg::iq2_t                                       raw_x,
    input  sdf_pkg::iq2_t                                       raw_x0,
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
  localparam int unsigned DONE_W = SAMPLE_W + 1;
  localparam int unsigned TOTAL_W = CANCEL_W + 1;
  localparam int unsigned PART_W = TOTAL_W + GAIN_W;
  localparam int unsigned TARGET_W = PART_W - PEAK_FRAC_W;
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
  typedef logic signed [DONE_W-1:0] done_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TARGET_W-1:0] target_t;
  typedef logic signed [CANCEL_W-1:0] cancel_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic [DOT_ENERGY_W-1:0] energy_t;

  function automatic int magnitude_of(cancel_t value);
    return value < 0 ? -int'(value) : int'(value);
  endfunction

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
  done_t done_i_14;
  done_t done_q_14;
  total_t total_i_15;
  total_t total_q_15;

  assign rounded_i = scaled_i_14 + scaled_t'(HALF);
  assign rounded_q = scaled_q_14 + scaled_t'(HALF);

  // Add the earlier stages' cancellation to the rounded excess. Adding half
  // an LSB carries out of the fraction exactly when its top bit is set.
  always_ff @(posedge clk) begin
    alpha_15.i <= rounded_i[PEAK_FRAC_W+:CANCEL_W];
    alpha_15.q <= rounded_q[PEAK_FRAC_W+:CANCEL_W];
    total_i_15 <= total_t'(signed'(scaled_i_14[PEAK_FRAC_W+:CANCEL_W]))
                + total_t'(unsigned'(scaled_i_14[PEAK_FRAC_W-1])) + total_t'(done_i_14);
    total_q_15 <= total_t'(signed'(scaled_q_14[PEAK_FRAC_W+:CANCEL_W]))
                + total_t'(unsigned'(scaled_q_14[PEAK_FRAC_W-1])) + total_t'(done_q_14);
  end

  // Select the raw peak sample and form Re(r0 * conj(r)) and |r|^2
  iq_t sample_1;
  iq_t group_1;
  product_t dot_i_1;
  product_t dot_q_1;
  product_t square_i_1;
  product_t square_q_1;

  assign sample_1 = raw_x[survivor.slot];
  assign group_1  = raw_x0[survivor.slot];

  always_ff @(posedge clk) begin
    dot_i_1 <= product_t'(group_1.i) * product_t'(sample_1.i);
    dot_q_1 <= product_t'(group_1.q) * product_t'(sample_1.q);
    square_i_1 <= product_t'(sample_1.i) * product_t'(sample_1.i);
    square_q_1 <= product_t'(sample_1.q) * product_t'(sample_1.q);
  end

  // Take the cancellation already made at the peak sample, K and K0
  done_t [1:0] done_1;
  done_t [1:0] done0_1;
  done_t [1:0] done0_15;

  always_ff @(posedge clk) begin
    done_1[0]  <= done_t'(sample_1.i) - done_t'(x[survivor.slot].i);
    done_1[1]  <= done_t'(sample_1.q) - done_t'(x[survivor.slot].q);
    done0_1[0] <= done_t'(group_1.i) - done_t'(x0[survivor.slot].i);
    done0_1[1] <= done_t'(group_1.q) - done_t'(x0[survivor.slot].q);
  end

  sdf_delay #(
      .T    (done_t[1:0]),
      .DELAY(13)
  ) u_done_delay (
      .clk (clk),
      .din (done_1),
      .dout({done_q_14, done_i_14})
  );

  sdf_delay #(
      .T    (done_t[1:0]),
      .DELAY(14)
  ) u_done0_delay (
      .clk (clk),
      .din (done0_1),
      .dout(done0_15)
  );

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

  always_ff @(posedge clk) begin
    share_13 <= full_12 ? gain_t'(ONE) : gain_t'({1'b0, quotient_12});
    share_14 <= share_13;
    share_15 <= share_14;
  end

  // Apply the share to the whole cancellation, and prepare the clip and the owner bound
  part_t part_i_16;
  part_t part_q_16;
  cancel_iq_t alpha_16;
  target_t [1:0] less_done0_16;
  target_t [1:0] upper_16;
  logic major_i_16;
  logic major_positive_16;
  target_t bound_16;
  cancel_t major_15;

  assign major_15 = magnitude_of(alpha_15.i) >= magnitude_of(alpha_15.q) ? alpha_15.i : alpha_15.q;

  always_ff @(posedge clk) begin
    part_i_16 <= part_t'(total_i_15) * part_t'(share_15);
    part_q_16 <= part_t'(total_q_15) * part_t'(share_15);
    alpha_16 <= alpha_15;
    less_done0_16[0] <= -target_t'(done0_15[0]);
    less_done0_16[1] <= -target_t'(done0_15[1]);
    upper_16[0] <= target_t'(alpha_15.i) + target_t'(done0_15[0]);
    upper_16[1] <= target_t'(alpha_15.q) + target_t'(done0_15[1]);
    major_i_16 <= magnitude_of(alpha_15.i) >= magnitude_of(alpha_15.q);
    major_positive_16 <= major_15 > 0;
    bound_16 <= major_15 > 0 ? (target_t'(major_15) + target_t'(1)) >>> 1
                             : target_t'(major_15) >>> 1;
  end

  // Round the group-0 target, take K0 off it and form alpha - a0 beside it.
  // The fraction below the rounding bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  part_t [1:0] part_16;
  /* verilator lint_on UNUSEDSIGNAL */
  target_t [1:0] target;
  target_t [1:0] rest;
  cancel_t [1:0] alpha_part;
  cancel_t [1:0] alpha0;
  cancel_t [1:0] alpha1;
  target_t target_major;
  logic owner;

  assign part_16 = {part_q_16, part_i_16};
  assign alpha_part = {alpha_16.q, alpha_16.i};

  for (genvar axis = 0; axis < 2; axis++) begin : g_clip
    assign target[axis] = part_16[axis][PEAK_FRAC_W+:TARGET_W]
                        + target_t'(unsigned'(part_16[axis][PEAK_FRAC_W-1])) + less_done0_16[axis];
    assign rest[axis] = upper_16[axis] - part_16[axis][PEAK_FRAC_W+:TARGET_W]
                      - target_t'(unsigned'(part_16[axis][PEAK_FRAC_W-1]));

    // Clip the group-0 part between zero and the excess
    always_comb begin
      if (alpha_part[axis] >= 0 ? target[axis] < 0 : target[axis] > 0) begin
        alpha0[axis] = '0;
        alpha1[axis] = alpha_part[axis];
      end else if (alpha_part[axis] >= 0 ? target[axis] > target_t'(alpha_part[axis])
                                         : target[axis] < target_t'(alpha_part[axis])) begin
        alpha0[axis] = alpha_part[axis];
        alpha1[axis] = '0;
      end else begin
        alpha0[axis] = cancel_t'(target[axis]);
        alpha1[axis] = cancel_t'(rest[axis]);
      end
    end
  end

  // Give the peak to group 0 when its part holds half of the larger component
  assign target_major = major_i_16 ? target[0] : target[1];
  assign owner = major_positive_16 ? target_major < bound_16 : target_major > bound_16;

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
      peak.owner <= owner;
      peak.alpha[0].i <= alpha0[0];
      peak.alpha[0].q <= alpha0[1];
      peak.alpha[1].i <= alpha1[0];
      peak.alpha[1].q <= alpha1[1];
    end
  end

  if (LATENCY != RSQRT_LATENCY + 6) begin : g_latency_check
    $error("sdf_cfr_excess latency is the root latency plus six");
  end

`ifndef SYNTHESIS
  // The share never leaves [0, 1]
  assert property (@(posedge clk) disable iff (!rst_n) !share_13[GAIN_W-1] && share_13 <= gain_t'(ONE))
  else $error("group share out of range");

  // Each part lies between zero and the excess, and the owner's part is not zero
  for (genvar axis = 0; axis < 2; axis++) begin : g_part_checks
    assert property (@(posedge clk) disable iff (!rst_n) keep |-> magnitude_of(
        alpha0[axis]
    ) + magnitude_of(
        alpha1[axis]
    ) == magnitude_of(
        alpha_part[axis]
    ))
    else $error("group parts leave the excess");
  end

  assert property (@(posedge clk) disable iff (!rst_n) keep |-> (owner ? alpha1 : alpha0) != '0)
  else $error("owner holds no part");
`endif

endmodule
