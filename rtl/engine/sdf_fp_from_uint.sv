// Unsigned integer to FP32

module sdf_fp_from_uint #(
    parameter int unsigned IN_W = 50
) (
    input  logic                      clk,
    input  logic           [IN_W-1:0] value,
    output sdf_pkg::fp32_t            y
);

  import sdf_pkg::*;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned ZEROS_W = $clog2(IN_W + 1);
  localparam int unsigned PAD_W = (IN_W > MANT_W + 2) ? IN_W : MANT_W + 2;

  // Count leading zeros
  logic [ZEROS_W-1:0] zeros;

  always_comb begin
    zeros = ZEROS_W'(IN_W);
    for (int position = 0; position < IN_W; position++) begin
      if (value[position]) begin
        zeros = ZEROS_W'(IN_W - 1 - position);
      end
    end
  end

  logic [IN_W-1:0] value_1;
  logic [ZEROS_W-1:0] zeros_1;

  always_ff @(posedge clk) begin
    value_1 <= value;
    zeros_1 <= zeros;
  end

  // Normalize and round to nearest even
  logic [PAD_W-1:0] normal;
  logic [MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic [MANT_W:0] rounded;
  logic [7:0] exponent;
  fp32_t result;

  assign normal = {value_1 << zeros_1, {(PAD_W - IN_W) {1'b0}}};
  assign mant = normal[PAD_W-1-:MANT_W];
  assign guard = normal[PAD_W-1-MANT_W];
  assign sticky = |normal[PAD_W-2-MANT_W:0];
  assign rounded = {1'b0, mant} + (MANT_W + 1)'(guard && (sticky || mant[0]));
  assign exponent = 8'(127 + IN_W - 1) - 8'(zeros_1) + 8'(rounded[MANT_W]);

  always_comb begin
    if (value_1 == '0) begin
      result = '0;
    end else begin
      result = {1'b0, exponent, rounded[MANT_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

endmodule
