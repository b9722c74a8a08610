// LUT entry rounding

module sdf_lut_builder_round (
    input  logic                                clk,
    input  sdf_pkg::fp32_t                      value,
    output logic signed    [sdf_pkg::LUT_W-1:0] entry,
    output logic                                saturated
);

  import sdf_pkg::*;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MAG_W = LUT_W + 1;

  // The entry scale 2^16 moves the binary point to bit 23 - (exp - 111)
  localparam logic [7:0] EXP_HALF = 8'd110;
  localparam logic [7:0] EXP_TOP = 8'd128;
  localparam logic [7:0] SHIFT_BASE = 8'd134;
  localparam logic [MAG_W-1:0] POSITIVE_LIMIT = MAG_W'((1 << (LUT_W - 1)) - 1);
  localparam logic [MAG_W-1:0] NEGATIVE_LIMIT = MAG_W'(1 << (LUT_W - 1));

  // Split off the integer part
  logic [MANT_W-1:0] mant;
  logic [SHIFT_W-1:0] shift;
  logic [MANT_W-1:0] lost_mask;
  logic not_number;
  logic huge;
  logic tiny;

  assign mant = {1'b1, value[22:0]};
  assign shift = SHIFT_W'(SHIFT_BASE - value[30:23]);
  assign lost_mask = ~({MANT_W{1'b1}} << shift);
  assign not_number = value[30:23] == 8'hFF && value[22:0] != '0;
  assign huge = value[30:23] > EXP_TOP;
  assign tiny = value[30:23] < EXP_HALF;

  logic sign_1;
  logic not_number_1;
  logic huge_1;
  logic [LUT_W-1:0] whole_1;
  logic guard_1;
  logic sticky_1;

  always_ff @(posedge clk) begin
    sign_1 <= value[31];
    not_number_1 <= not_number;
    huge_1 <= huge && !not_number;
    if (tiny) begin
      whole_1  <= '0;
      guard_1  <= 1'b0;
      sticky_1 <= 1'b0;
    end else begin
      whole_1  <= LUT_W'(mant >> shift);
      guard_1  <= mant[shift-1'b1];
      sticky_1 <= |(mant & (lost_mask >> 1));
    end
  end

  // Round to nearest even, then clamp
  logic [MAG_W-1:0] magnitude;
  logic over;

  assign magnitude = MAG_W'(whole_1) + MAG_W'(guard_1 && (sticky_1 || whole_1[0]));
  assign over = huge_1 || (sign_1 ? magnitude > NEGATIVE_LIMIT : magnitude > POSITIVE_LIMIT);

  always_ff @(posedge clk) begin
    saturated <= over || not_number_1;
    if (not_number_1) begin
      entry <= '0;
    end else if (over) begin
      entry <= sign_1 ? LUT_W'(NEGATIVE_LIMIT) : LUT_W'(POSITIVE_LIMIT);
    end else begin
      entry <= sign_1 ? -LUT_W'(magnitude) : LUT_W'(magnitude);
    end
  end

endmodule
