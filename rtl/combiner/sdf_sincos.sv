// Sine and cosine generator

module sdf_sincos (
    input  logic                                   clk,
    input  logic        [sdf_pkg::CFR_PHASE_W-1:0] phase,
    output logic signed [   sdf_pkg::SINCOS_W-1:0] cos_out,
    output logic signed [   sdf_pkg::SINCOS_W-1:0] sin_out
);

  import sdf_pkg::*;
  import sdf_comb_table_pkg::*;

  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned TABLE_W = SINCOS_TABLE_W;
  localparam int unsigned OFFSET_W = SINCOS_FINE_W + 1;
  localparam int unsigned SLOPE_W = OFFSET_W + 8;
  localparam int unsigned PRODUCT_W = SLOPE_W + TABLE_W + 1;
  localparam int unsigned FINE_W = TABLE_W + 1;
  localparam int unsigned CORRECTION_SHIFT = 21;
  localparam int unsigned ROUND_SHIFT = 2;
  localparam int signed FULL_SCALE = 32767;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic signed [SINCOS_W-1:0] out_t;

  logic [SINCOS_ADDR_W-1:0] address;
  offset_t offset;

  logic [QUADRANT_W-1:0] quadrant_1;
  logic [QUADRANT_W-1:0] quadrant_2;
  logic [QUADRANT_W-1:0] quadrant_3;
  logic [TABLE_W-1:0] sin_coarse_1;
  logic [TABLE_W-1:0] cos_coarse_1;
  logic [TABLE_W-1:0] sin_coarse_2;
  logic [TABLE_W-1:0] cos_coarse_2;
  slope_t slope_1;
  product_t sin_product_2;
  product_t cos_product_2;
  fine_t sin_fine_3;
  fine_t cos_fine_3;
  out_t sin_round;
  out_t cos_round;

  // Split the phase into quadrant, coarse step and offset from the step centre
  assign address = phase[CFR_PHASE_W-QUADRANT_W-1:SINCOS_FINE_W];
  assign offset = offset_t'({1'b0, phase[SINCOS_FINE_W-1:0]}) - offset_t'(1 << (SINCOS_FINE_W - 1));

  // Read the table and scale the offset by 201 (128 + 64 + 8 + 1). The slope
  // 201 / 2**21 approximates 2*pi / 2**16 within 3e-4, which keeps the linear
  // correction error below a tenth of an output LSB.
  always_ff @(posedge clk) begin
    quadrant_1 <= phase[CFR_PHASE_W-1-:QUADRANT_W];
    sin_coarse_1 <= SIN_TABLE[address];
    cos_coarse_1 <= COS_TABLE[address];
    slope_1 <= (slope_t'(offset) <<< 7) + (slope_t'(offset) <<< 6)
             + (slope_t'(offset) <<< 3) + slope_t'(offset);
  end

  // Multiply the offset angle by the quadrature value
  always_ff @(posedge clk) begin
    quadrant_2 <= quadrant_1;
    sin_coarse_2 <= sin_coarse_1;
    cos_coarse_2 <= cos_coarse_1;
    sin_product_2 <= product_t'(slope_1) * product_t'({1'b0, cos_coarse_1});
    cos_product_2 <= product_t'(slope_1) * product_t'({1'b0, sin_coarse_1});
  end

  // Apply the first-order correction
  always_ff @(posedge clk) begin
    quadrant_3 <= quadrant_2;
    sin_fine_3 <= fine_t'({1'b0, sin_coarse_2})
                + fine_t'(sin_product_2 >>> CORRECTION_SHIFT)
                + fine_t'({1'b0, sin_product_2[CORRECTION_SHIFT-1]});
    cos_fine_3 <= fine_t'({1'b0, cos_coarse_2})
                - fine_t'(cos_product_2 >>> CORRECTION_SHIFT)
                - fine_t'({1'b0, cos_product_2[CORRECTION_SHIFT-1]});
  end

  // Round to the output scale and clamp to full scale
  always_comb begin
    fine_t sin_scaled;
    fine_t cos_scaled;
    sin_scaled = (sin_fine_3 + fine_t'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    cos_scaled = (cos_fine_3 + fine_t'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    sin_round  = (sin_scaled > fine_t'(FULL_SCALE)) ? out_t'(FULL_SCALE) : out_t'(sin_scaled);
    cos_round  = (cos_scaled > fine_t'(FULL_SCALE)) ? out_t'(FULL_SCALE) : out_t'(cos_scaled);
  end

  // Rotate into the quadrant
  always_ff @(posedge clk) begin
    case (quadrant_3)
      2'd0: begin
        cos_out <= cos_round;
        sin_out <= sin_round;
      end
      2'd1: begin
        cos_out <= -sin_round;
        sin_out <= cos_round;
      end
      2'd2: begin
        cos_out <= -cos_round;
        sin_out <= -sin_round;
      end
      default: begin
        cos_out <= sin_round;
        sin_out <= -cos_round;
      end
    endcase
  end

`ifndef SYNTHESIS
  // Output never reaches the asymmetric negative code
  assert property (@(posedge clk) !$isunknown(quadrant_3) |=> cos_out != out_t'(-FULL_SCALE - 1))
  else $error("sdf_sincos: cosine at -32768");
  assert property (@(posedge clk) !$isunknown(quadrant_3) |=> sin_out != out_t'(-FULL_SCALE - 1))
  else $error("sdf_sincos: sine at -32768");
`endif

endmodule
