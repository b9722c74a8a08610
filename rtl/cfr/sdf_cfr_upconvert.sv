// CFR cancellation upconversion

module sdf_cfr_upconvert #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input logic clk,
    input sdf_pkg::cancel_t cancel,
    input sdf_pkg::cfr_phase_t [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::SAMPLES_PER_CLK-1:0] phase,
    input logic [sdf_pkg::NUM_CARRIERS-1:0] group,
    output sdf_cfr_stage_pkg::upconvert_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total,
    output sdf_cfr_stage_pkg::upconvert_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total_group0
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned PAIR_W = PRODUCT_W + 2;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) << (SINCOS_FRAC - 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PRODUCT_W:0] rotated_t;

  logic signed [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0][SINCOS_W-1:0] cosine;
  logic signed [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0][SINCOS_W-1:0] sine;
  product_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0][3:0] product;
  rotated_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] rotated_i;
  rotated_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] rotated_q;
  rotated_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] group0_i;
  rotated_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] group0_q;
  pair_t [SAMPLES_PER_CLK-1:0][1:0][1:0] pair;
  pair_t [SAMPLES_PER_CLK-1:0][1:0][1:0] pair_group0;

  // Generate each carrier's rotation
  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    for (genvar sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin : g_sample
      sdf_sincos u_sincos (
          .clk    (clk),
          .phase  (phase[carrier][sample]),
          .cos_out(cosine[carrier][sample]),
          .sin_out(sine[carrier][sample])
      );
    end
  end

  // Multiply by e^{j theta}
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
        product[carrier][sample][0] <= cancel[carrier][sample].i * signed'(cosine[carrier][sample]);
        product[carrier][sample][1] <= cancel[carrier][sample].q * signed'(sine[carrier][sample]);
        product[carrier][sample][2] <= cancel[carrier][sample].i * signed'(sine[carrier][sample]);
        product[carrier][sample][3] <= cancel[carrier][sample].q * signed'(cosine[carrier][sample]);
      end
    end
  end

  always_comb begin
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
        rotated_i[carrier][sample] = rotated_t'(product[carrier][sample][0])
                                   - rotated_t'(product[carrier][sample][1]);
        rotated_q[carrier][sample] = rotated_t'(product[carrier][sample][2])
                                   + rotated_t'(product[carrier][sample][3]);
        group0_i[carrier][sample] = group[carrier] ? '0 : rotated_i[carrier][sample];
        group0_q[carrier][sample] = group[carrier] ? '0 : rotated_q[carrier][sample];
      end
    end
  end

  // Sum carrier pairs, all carriers and group 0 alone
  always_ff @(posedge clk) begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        pair[sample][half][0] <= pair_t'(rotated_i[2*half][sample])
                               + pair_t'(rotated_i[2*half+1][sample]);
        pair[sample][half][1] <= pair_t'(rotated_q[2*half][sample])
                               + pair_t'(rotated_q[2*half+1][sample]);
        pair_group0[sample][half][0] <= pair_t'(group0_i[2*half][sample])
                                      + pair_t'(group0_i[2*half+1][sample]);
        pair_group0[sample][half][1] <= pair_t'(group0_q[2*half][sample])
                                      + pair_t'(group0_q[2*half+1][sample]);
      end
    end
  end

  // Round the sums to the sample scale
  always_ff @(posedge clk) begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      total[sample].i <= UPCONVERT_W'((SUM_W'(pair[sample][0][0]) + SUM_W'(pair[sample][1][0])
                                       + ROUND) >>> SINCOS_FRAC);
      total[sample].q <= UPCONVERT_W'((SUM_W'(pair[sample][0][1]) + SUM_W'(pair[sample][1][1])
                                       + ROUND) >>> SINCOS_FRAC);
      total_group0[sample].i <= UPCONVERT_W'((SUM_W'(pair_group0[sample][0][0])
                                              + SUM_W'(pair_group0[sample][1][0]) + ROUND)
                                             >>> SINCOS_FRAC);
      total_group0[sample].q <= UPCONVERT_W'((SUM_W'(pair_group0[sample][0][1])
                                              + SUM_W'(pair_group0[sample][1][1]) + ROUND)
                                             >>> SINCOS_FRAC);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS);
    assert (NUM_CARRIERS % 2 == 0);
  end
`endif

endmodule
