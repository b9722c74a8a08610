// Signed sum to FP32

module sdf_basis_convert #(
    parameter  int unsigned IN_W  = sdf_basis_pkg::ACC_W,
    localparam int unsigned POS_W = $clog2(IN_W)
) (
    input  logic                       clk,
    input  logic signed    [ IN_W-1:0] value,
    output sdf_pkg::fp32_t             result,
    output logic           [POS_W-1:0] leading
);

  import sdf_pkg::*;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned BIAS = 127;

  // Split sign and magnitude
  logic negative_1;
  logic [IN_W-1:0] magnitude_1;

  always_ff @(posedge clk) begin
    negative_1  <= value[IN_W-1];
    magnitude_1 <= value[IN_W-1] ? -value : value;
  end

  // Find the leading one
  logic [POS_W-1:0] position;
  logic nonzero;

  always_comb begin
    position = '0;
    nonzero  = 1'b0;
    for (int unsigned bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (magnitude_1[bit_index]) begin
        position = POS_W'(bit_index);
        nonzero  = 1'b1;
      end
    end
  end

  logic negative_2;
  logic nonzero_2;
  logic [POS_W-1:0] position_2;
  logic [IN_W-1:0] magnitude_2;

  always_ff @(posedge clk) begin
    negative_2  <= negative_1;
    nonzero_2   <= nonzero;
    position_2  <= position;
    magnitude_2 <= magnitude_1;
  end

  // Normalize so that the leading one is the top bit
  logic negative_3;
  logic nonzero_3;
  logic [POS_W-1:0] position_3;
  logic [IN_W-1:0] normal_3;

  always_ff @(posedge clk) begin
    negative_3 <= negative_2;
    nonzero_3  <= nonzero_2;
    position_3 <= position_2;
    normal_3   <= magnitude_2 << (POS_W'(IN_W - 1) - position_2);
  end

  // Round to nearest even and pack
  // A mantissa that rounds up to 2^24 leaves zeros in the fraction field and
  // carries into the exponent.
  logic [MANT_W-1:0] mantissa;
  logic guard;
  logic sticky;
  logic [MANT_W:0] rounded;
  logic [7:0] exponent;

  assign mantissa = normal_3[IN_W-1-:MANT_W];
  assign guard = normal_3[IN_W-1-MANT_W];
  assign sticky = |normal_3[IN_W-2-MANT_W:0];
  assign rounded = {1'b0, mantissa} + (MANT_W + 1)'(guard && (sticky || mantissa[0]));
  assign exponent = 8'(BIAS) + 8'(position_3) + 8'(rounded[MANT_W]);

  always_ff @(posedge clk) begin
    if (!nonzero_3) begin
      result <= '0;
    end else begin
      result <= {negative_3, exponent, rounded[MANT_W-2:0]};
    end
    leading <= position_3;
  end

`ifndef SYNTHESIS
  initial begin
    assert (IN_W > MANT_W + 1 && IN_W < BIAS)
    else $error("sdf_basis_convert: width outside the supported range");
  end
`endif

endmodule
