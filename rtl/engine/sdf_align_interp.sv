// Eight-phase interpolator

module sdf_align_interp #(
    localparam int unsigned PHASES = sdf_pkg::ALIGN_PHASES,
    localparam int unsigned TAPS   = sdf_pkg::ALIGN_TAPS,
    localparam int unsigned OUT_W  = sdf_pkg::SAMPLE_W + 1
) (
    input  logic                                 clk,
    input  logic                                 advance,
    input  sdf_pkg::iq_t [  TAPS-1:0]            taps,
    output logic signed  [PHASES-1:0][OUT_W-1:0] yf_i,
    output logic signed  [PHASES-1:0][OUT_W-1:0] yf_q
);

  import sdf_pkg::*;

  localparam int unsigned COEF_W = 17;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned SHIFT = 15;
  localparam int unsigned HALF_TAPS = TAPS / 2;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Q1.15 taps h[p][k], k = -3 .. 4 from left to right
  localparam coef_t H[PHASES][TAPS] = '{
      '{1955, -5312, 19994, 19995, -5312, 1955, -591, 84},
      '{1587, -4342, 14594, 25006, -5598, 2062, -651, 110},
      '{1065, -2948, 9168, 29073, -4913, 1798, -589, 114},
      '{503, -1417, 4174, 31763, -3069, 1107, -374, 81},
      '{0, 0, 0, 32768, 0, 0, 0, 0},
      '{-377, 1114, -3088, 31967, 4201, -1426, 506, -129},
      '{-596, 1821, -4975, 29436, 9282, -2985, 1078, -293},
      '{-662, 2098, -5697, 25447, 14850, -4418, 1615, -465}
  };

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);

  // Multiply, taps[j] holding y(n + D + 4 - j)
  product_t [PHASES-1:0][TAPS-1:0] product_i;
  product_t [PHASES-1:0][TAPS-1:0] product_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        for (int unsigned j = 0; j < TAPS; j++) begin
          product_i[p][j] <= taps[j].i * H[p][TAPS-1-j];
          product_q[p][j] <= taps[j].q * H[p][TAPS-1-j];
        end
      end
    end
  end

  // Sum two levels into two halves
  sum_t [PHASES-1:0][1:0] half_i;
  sum_t [PHASES-1:0][1:0] half_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          half_i[p][h] <= (sum_t'(product_i[p][HALF_TAPS*h]) + sum_t'(product_i[p][HALF_TAPS*h+1]))
              + (sum_t'(product_i[p][HALF_TAPS*h+2]) + sum_t'(product_i[p][HALF_TAPS*h+3]));
          half_q[p][h] <= (sum_t'(product_q[p][HALF_TAPS*h]) + sum_t'(product_q[p][HALF_TAPS*h+1]))
              + (sum_t'(product_q[p][HALF_TAPS*h+2]) + sum_t'(product_q[p][HALF_TAPS*h+3]));
        end
      end
    end
  end

  // Add the halves and round
  sum_t [PHASES-1:0] total_i;
  sum_t [PHASES-1:0] total_q;

  always_comb begin
    for (int unsigned p = 0; p < PHASES; p++) begin
      total_i[p] = half_i[p][0] + half_i[p][1] + ROUND;
      total_q[p] = half_q[p][0] + half_q[p][1] + ROUND;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        yf_i[p] <= total_i[p][SHIFT+:OUT_W];
        yf_q[p] <= total_q[p][SHIFT+:OUT_W];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    for (int p = 0; p < PHASES; p++) begin
      automatic int tap_sum = 0;
      for (int j = 0; j < TAPS; j++) begin
        tap_sum += int'(H[p][j]);
      end
      assert (tap_sum == 32768)
      else $error("sdf_align_interp: phase %0d taps sum to %0d", p, tap_sum);
    end
  end
`endif

endmodule
