// FP32 adder

module sdf_fp_add (
    input  logic           clk,
    input  sdf_pkg::fp32_t a,
    input  sdf_pkg::fp32_t b,
    input  logic           subtract,
    output sdf_pkg::fp32_t y
);

  import sdf_pkg::*;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned WIDE_W = MANT_W + 3;
  localparam int unsigned SUM_W = WIDE_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned EXP_W = 10;
  localparam logic signed [EXP_W-1:0] EXP_MAX = 255;
  localparam fp32_t QUIET_NAN = 32'h7FC0_0000;

  typedef enum logic [1:0] {
    CLASS_FINITE,
    CLASS_ZERO,
    CLASS_INF,
    CLASS_NAN
  } class_e;

  // Unpack, flushing subnormal operands
  logic b_sign;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic swap;
  logic [7:0] exp_diff;
  class_e sum_class;
  fp32_t special;

  assign b_sign = b[31] ^ subtract;
  assign a_zero = a[30:23] == 8'd0;
  assign b_zero = b[30:23] == 8'd0;
  assign a_inf = a[30:23] == 8'hFF && a[22:0] == '0;
  assign b_inf = b[30:23] == 8'hFF && b[22:0] == '0;
  assign a_nan = a[30:23] == 8'hFF && a[22:0] != '0;
  assign b_nan = b[30:23] == 8'hFF && b[22:0] != '0;
  assign swap = b[30:0] > a[30:0];
  assign exp_diff = swap ? b[30:23] - a[30:23] : a[30:23] - b[30:23];

  // Zero plus zero is negative only when both are negative
  always_comb begin
    special = '0;
    if (a_nan || b_nan || (a_inf && b_inf && a[31] != b_sign)) begin
      sum_class = CLASS_NAN;
      special   = QUIET_NAN;
    end else if (a_inf) begin
      sum_class = CLASS_INF;
      special   = {a[31], 8'hFF, 23'd0};
    end else if (b_inf) begin
      sum_class = CLASS_INF;
      special   = {b_sign, 8'hFF, 23'd0};
    end else if (a_zero && b_zero) begin
      sum_class = CLASS_ZERO;
      special   = {a[31] && b_sign, 31'd0};
    end else if (b_zero) begin
      sum_class = CLASS_ZERO;
      special   = a;
    end else if (a_zero) begin
      sum_class = CLASS_ZERO;
      special   = {b_sign, b[30:0]};
    end else begin
      sum_class = CLASS_FINITE;
    end
  end

  // Order by magnitude
  logic special_1;
  fp32_t special_value_1;
  logic sign_1;
  logic effective_sub_1;
  logic [7:0] exp_1;
  logic [SHIFT_W-1:0] shift_1;
  logic far_1;
  logic [MANT_W-1:0] large_1;
  logic [MANT_W-1:0] small_1;

  always_ff @(posedge clk) begin
    special_1 <= sum_class != CLASS_FINITE;
    special_value_1 <= special;
    sign_1 <= swap ? b_sign : a[31];
    effective_sub_1 <= a[31] != b_sign;
    exp_1 <= swap ? b[30:23] : a[30:23];
    shift_1 <= SHIFT_W'(exp_diff);
    far_1 <= exp_diff >= 8'(WIDE_W);
    large_1 <= swap ? {1'b1, b[22:0]} : {1'b1, a[22:0]};
    small_1 <= swap ? {1'b1, a[22:0]} : {1'b1, b[22:0]};
  end

  // Align the smaller operand with guard, round and sticky bits, then add
  logic [WIDE_W-1:0] aligned;
  logic [WIDE_W-1:0] lost_mask;
  logic lost;
  logic [WIDE_W-1:0] small_wide;
  logic [SUM_W-1:0] sum;

  assign small_wide = {small_1, 3'b000};
  assign lost_mask = ~({WIDE_W{1'b1}} << shift_1);
  assign lost = far_1 ? 1'b1 : |(small_wide & lost_mask);
  assign aligned = far_1 ? WIDE_W'(1) : (small_wide >> shift_1) | WIDE_W'(lost);
  assign sum = effective_sub_1 ? {1'b0, large_1, 3'b000} - {1'b0, aligned}
                               : {1'b0, large_1, 3'b000} + {1'b0, aligned};

  logic special_2;
  fp32_t special_value_2;
  logic sign_2;
  logic [7:0] exp_2;
  logic [SUM_W-1:0] sum_2;

  always_ff @(posedge clk) begin
    special_2 <= special_1;
    special_value_2 <= special_value_1;
    sign_2 <= sign_1;
    exp_2 <= exp_1;
    sum_2 <= sum;
  end

  // Normalize so that the leading one lands in the top bit
  localparam int unsigned ZEROS_W = $clog2(SUM_W + 1);

  logic [ZEROS_W-1:0] zeros;
  logic [  SUM_W-1:0] normal;

  always_comb begin
    zeros = ZEROS_W'(SUM_W);
    for (int position = 0; position < SUM_W; position++) begin
      if (sum_2[position]) begin
        zeros = ZEROS_W'(SUM_W - 1 - position);
      end
    end
  end

  assign normal = sum_2 << zeros;

  logic special_3;
  fp32_t special_value_3;
  logic sign_3;
  logic exact_zero_3;
  logic signed [EXP_W-1:0] exp_3;
  logic [SUM_W-1:0] normal_3;

  always_ff @(posedge clk) begin
    special_3 <= special_2;
    special_value_3 <= special_value_2;
    sign_3 <= sign_2;
    exact_zero_3 <= sum_2 == '0;
    exp_3 <= EXP_W'(exp_2) + 1'b1 - EXP_W'(zeros);
    normal_3 <= normal;
  end

  // Round to nearest even, flush tiny results and saturate to infinity
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic [MANT_W:0] rounded;
  logic signed [EXP_W-1:0] exp_round;
  fp32_t result;

  assign mant = normal_3[SUM_W-1-:MANT_W];
  assign guard = normal_3[SUM_W-1-MANT_W];
  assign sticky = |normal_3[SUM_W-2-MANT_W:0];
  assign rounded = {1'b0, mant} + (MANT_W + 1)'(guard && (sticky || mant[0]));
  assign exp_round = rounded[MANT_W] ? exp_3 + 1'b1 : exp_3;

  // An exact cancellation gives +0 under round to nearest
  always_comb begin
    if (special_3) begin
      result = special_value_3;
    end else if (exact_zero_3) begin
      result = '0;
    end else if (exp_round < 1) begin
      result = {sign_3, 31'd0};
    end else if (exp_round >= EXP_MAX) begin
      result = {sign_3, 8'hFF, 23'd0};
    end else begin
      result = {sign_3, exp_round[7:0], rounded[MANT_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

endmodule
