// DPD branch term

module sdf_dpd_term (
    input  logic                                          clk,
    input  sdf_pkg::lut_entry_t                           entry_low,
    input  sdf_pkg::lut_entry_t                           entry_high,
    input  logic                [sdf_dpd_pkg::FRAC_W-1:0] fraction,
    input  sdf_pkg::iq_t                                  sample,
    output logic signed         [sdf_dpd_pkg::TERM_W-1:0] term_i,
    output logic signed         [sdf_dpd_pkg::TERM_W-1:0] term_q
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned DIFF_W = LUT_W + 1;
  localparam int unsigned INTERP_W = DIFF_W + FRAC_W + 1;

  // Rounding half of one LUT step, placed below the entry
  localparam logic [FRAC_W-1:0] HALF_STEP = FRAC_W'(1) << (FRAC_W - 1);

  logic signed [DIFF_W-1:0] diff_i;
  logic signed [DIFF_W-1:0] diff_q;
  lut_entry_t base_diff;
  logic [FRAC_W-1:0] fraction_diff;

  logic signed [INTERP_W-1:0] slope_i;
  logic signed [INTERP_W-1:0] slope_q;
  lut_entry_t base_slope;

  // The sign extension and the fraction below the entry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [INTERP_W-1:0] gain_i_full;
  logic signed [INTERP_W-1:0] gain_q_full;
  /* verilator lint_on UNUSEDSIGNAL */
  lut_entry_t gain;
  iq_t sample_gain;

  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_qq;
  logic signed [PRODUCT_W-1:0] product_iq;
  logic signed [PRODUCT_W-1:0] product_qi;

  // Take the step between the two entries
  always_ff @(posedge clk) begin
    diff_i <= DIFF_W'(entry_high.i) - DIFF_W'(entry_low.i);
    diff_q <= DIFF_W'(entry_high.q) - DIFF_W'(entry_low.q);
    base_diff <= entry_low;
    fraction_diff <= fraction;
  end

  // Scale the step by the fraction
  always_ff @(posedge clk) begin
    slope_i <= diff_i * $signed({1'b0, fraction_diff});
    slope_q <= diff_q * $signed({1'b0, fraction_diff});
    base_slope <= base_diff;
  end

  // Add the base entry with round half up; the sum lies between the two entries
  assign gain_i_full = INTERP_W'($signed({base_slope.i, HALF_STEP})) + slope_i;
  assign gain_q_full = INTERP_W'($signed({base_slope.q, HALF_STEP})) + slope_q;

  always_ff @(posedge clk) begin
    gain.i <= gain_i_full[FRAC_W+:LUT_W];
    gain.q <= gain_q_full[FRAC_W+:LUT_W];
    sample_gain <= sample;
  end

  // Multiply the sample by the gain
  always_ff @(posedge clk) begin
    product_ii <= sample_gain.i * gain.i;
    product_qq <= sample_gain.q * gain.q;
    product_iq <= sample_gain.i * gain.q;
    product_qi <= sample_gain.q * gain.i;
  end

  always_ff @(posedge clk) begin
    term_i <= TERM_W'(product_ii) - TERM_W'(product_qq);
    term_q <= TERM_W'(product_iq) + TERM_W'(product_qi);
  end

endmodule
