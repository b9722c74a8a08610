// FP32 multiplier

module sdf_fp_mul (
    input  logic           clk,
    input  sdf_pkg::fp32_t a,
    input  sdf_pkg::fp32_t b,
    output sdf_pkg::fp32_t y
);

  import sdf_pkg::*;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned HALF_W = 12;
  localparam int unsigned PART_W = MANT_W + HALF_W;
  localparam int unsigned PRODUCT_W = 2 * MANT_W;
  localparam int unsigned EXP_W = 10;
  localparam logic signed [EXP_W-1:0] BIAS = 127;
  localparam logic signed [EXP_W-1:0] EXP_MAX = 255;
  localparam fp32_t QUIET_NAN = 32'h7FC0_0000;
  localparam fp32_t MIN_NORMAL = 32'h0080_0000;

  typedef enum logic [1:0] {
    CLASS_FINITE,
    CLASS_ZERO,
    CLASS_INF,
    CLASS_NAN
  } class_e;

  // Unpack, flushing subnormal operands
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [MANT_W-1:0] a_mant;
  logic [MANT_W-1:0] b_mant;
  class_e product_class;

  assign a_zero = a[30:23] == 8'd0;
  assign b_zero = b[30:23] == 8'd0;
  assign a_inf  = a[30:23] == 8'hFF && a[22:0] == '0;
  assign b_inf  = b[30:23] == 8'hFF && b[22:0] == '0;
  assign a_nan  = a[30:23] == 8'hFF && a[22:0] != '0;
  assign b_nan  = b[30:23] == 8'hFF && b[22:0] != '0;
  assign a_mant = {1'b1, a[22:0]};
  assign b_mant = {1'b1, b[22:0]};

  always_comb begin
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      product_class = CLASS_NAN;
    end else if (a_inf || b_inf) begin
      product_class = CLASS_INF;
    end else if (a_zero || b_zero) begin
      product_class = CLASS_ZERO;
    end else begin
      product_class = CLASS_FINITE;
    end
  end

  // Form two partial products
  logic sign_1;
  class_e class_1;
  logic signed [EXP_W-1:0] exp_1;
  logic [PART_W-1:0] low_1;
  logic [PART_W-1:0] high_1;

  always_ff @(posedge clk) begin
    sign_1  <= a[31] ^ b[31];
    class_1 <= product_class;
    exp_1   <= EXP_W'(a[30:23]) + EXP_W'(b[30:23]) - BIAS;
    low_1   <= a_mant * PART_W'(b_mant[HALF_W-1:0]);
    high_1  <= a_mant * PART_W'(b_mant[MANT_W-1:HALF_W]);
  end

  // Add them
  logic sign_2;
  class_e class_2;
  logic signed [EXP_W-1:0] exp_2;
  logic [PRODUCT_W-1:0] product_2;

  always_ff @(posedge clk) begin
    sign_2 <= sign_1;
    class_2 <= class_1;
    exp_2 <= exp_1;
    product_2 <= PRODUCT_W'(low_1) + (PRODUCT_W'(high_1) << HALF_W);
  end

  // Normalize and round to nearest even
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic signed [EXP_W-1:0] exp_norm;
  logic [MANT_W:0] rounded;
  logic signed [EXP_W-1:0] exp_round;
  fp32_t result;

  always_comb begin
    if (product_2[PRODUCT_W-1]) begin
      mant = product_2[PRODUCT_W-1-:MANT_W];
      guard = product_2[MANT_W-1];
      sticky = |product_2[MANT_W-2:0];
      exp_norm = exp_2 + 1'b1;
    end else begin
      mant = product_2[PRODUCT_W-2-:MANT_W];
      guard = product_2[MANT_W-2];
      sticky = |product_2[MANT_W-3:0];
      exp_norm = exp_2;
    end
    rounded   = {1'b0, mant} + (MANT_W + 1)'(guard && (sticky || mant[0]));
    exp_round = rounded[MANT_W] ? exp_norm + 1'b1 : exp_norm;

    // A value in the binade below the least normal becomes that normal only
    // if IEEE rounding onto the subnormal grid would reach it, and zero
    // otherwise, because subnormal results are flushed after rounding.
    unique case (class_2)
      CLASS_NAN:  result = QUIET_NAN;
      CLASS_INF:  result = {sign_2, 8'hFF, 23'd0};
      CLASS_ZERO: result = {sign_2, 31'd0};
      default: begin
        if (exp_norm < 0) begin
          result = {sign_2, 31'd0};
        end else if (exp_norm == 0) begin
          result = (&mant[MANT_W-2:0]) ? {sign_2, MIN_NORMAL[30:0]} : {sign_2, 31'd0};
        end else if (exp_round >= EXP_MAX) begin
          result = {sign_2, 8'hFF, 23'd0};
        end else if (rounded[MANT_W]) begin
          result = {sign_2, exp_round[7:0], 23'd0};
        end else begin
          result = {sign_2, exp_round[7:0], rounded[MANT_W-2:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

endmodule
