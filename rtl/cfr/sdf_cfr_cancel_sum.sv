// CFR cancellation sums

module sdf_cfr_cancel_sum #(
    parameter sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    parameter int unsigned   STAGE = 0
) (
    input logic clk,
    input sdf_cfr_stage_pkg::cpg_product_t [sdf_pkg::NUM_CPG-1:0] product,
    input logic [sdf_pkg::NUM_CARRIERS-1:0] enable,
    input sdf_pkg::cancel_t earlier,
    output sdf_pkg::cancel_t own,
    output sdf_cfr_stage_pkg::total_iq_t [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::SAMPLES_PER_CLK-1:0] total,
    output sdf_pkg::cancel_t sum
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned NC = NUM_CARRIERS;
  localparam int unsigned NS = SAMPLES_PER_CLK;

  typedef logic signed [QUAD_SUM_W-1:0] quad_t;

  quad_t [NC-1:0][NS-1:0][1:0][1:0] quad;

  // Sum the generators per carrier in two stages
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      for (int unsigned sample = 0; sample < NS; sample ++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          quad[carrier][sample][half][0] <= quad_t'(product[4*half][carrier][sample].i)
                                          + quad_t'(product[4*half+1][carrier][sample].i)
                                          + quad_t'(product[4*half+2][carrier][sample].i)
                                          + quad_t'(product[4*half+3][carrier][sample].i);
          quad[carrier][sample][half][1] <= quad_t'(product[4*half][carrier][sample].q)
                                          + quad_t'(product[4*half+1][carrier][sample].q)
                                          + quad_t'(product[4*half+2][carrier][sample].q)
                                          + quad_t'(product[4*half+3][carrier][sample].q);
        end
      end
    end
  end

  // Round, saturate and drop disabled carriers
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      for (int unsigned sample = 0; sample < NS; sample ++) begin
        if (enable[carrier]) begin
          own[carrier][sample].i <= saturate_cancel(
              (64'(quad[carrier][sample][0][0]) + 64'(quad[carrier][sample][1][0])
               + 64'(2 ** (PULSE_FRAC - 1))) >>> PULSE_FRAC
          );
          own[carrier][sample].q <= saturate_cancel(
              (64'(quad[carrier][sample][0][1]) + 64'(quad[carrier][sample][1][1])
               + 64'(2 ** (PULSE_FRAC - 1))) >>> PULSE_FRAC
          );
        end else begin
          own[carrier][sample] <= '0;
        end
      end
    end
  end

  // Add the earlier stages' cancellation
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      for (int unsigned sample = 0; sample < NS; sample ++) begin
        total[carrier][sample].i <= TOTAL_W'(own[carrier][sample].i)
            + ((STAGE > 0) ? TOTAL_W'(earlier[carrier][sample].i) : '0);
        total[carrier][sample].q <= TOTAL_W'(own[carrier][sample].q)
            + ((STAGE > 0) ? TOTAL_W'(earlier[carrier][sample].q) : '0);
        sum[carrier][sample].i <= saturate_cancel(
            64'(own[carrier][sample].i) + 64'(earlier[carrier][sample].i)
        );
        sum[carrier][sample].q <= saturate_cancel(
            64'(own[carrier][sample].q) + 64'(earlier[carrier][sample].q)
        );
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cpg == NUM_CPG);
    assert (NUM_CPG == 8);
  end

  assert property (@(posedge clk) enable == '0 |=> own == '0)
  else $error("sdf_cfr_cancel_sum: cancellation from a disabled carrier");
`endif

endmodule
