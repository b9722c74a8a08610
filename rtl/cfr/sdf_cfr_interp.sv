// CFR 4x interpolator

module sdf_cfr_interp #(
    parameter int unsigned LATENCY = 5
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  sdf_pkg::iq2_t                                        x,
    output sdf_cfr_pkg::peak_iq_t [sdf_cfr_pkg::PEAK_POINTS-1:0] points
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned TAPS = 8;
  localparam int unsigned PHASES = 4;
  localparam int unsigned TAP_W = $clog2(TAPS);
  localparam int unsigned COEF_SHIFT = 9;
  localparam int unsigned MAX_TERMS = 4;
  localparam int unsigned ACC_W = 26;
  localparam int unsigned HISTORY = 5;
  localparam int unsigned WINDOW = HISTORY * SAMPLES_PER_CLK;
  localparam int unsigned HALF_POINTS = PEAK_POINTS / 2;
  localparam int signed ROUNDING = 1 << (COEF_SHIFT - 1);

  // Coefficient of a phase for taps x[n-3] to x[n+4], scaled by 2**9
  function automatic int coef(int unsigned phase, logic [TAP_W-1:0] tap);
    int row[TAPS];
    case (phase)
      1: row = '{-7, 25, -72, 452, 151, -52, 21, -6};
      2: row = '{-9, 32, -85, 318, 318, -85, 32, -9};
      3: row = '{-6, 21, -52, 151, 452, -72, 25, -7};
      default: row = '{0, 0, 0, 512, 0, 0, 0, 0};
    endcase
    return row[tap];
  endfunction

  typedef logic signed [ACC_W-1:0] acc_t;

  // Term of a coefficient in non-adjacent form, as +-(shift + 1), or 0 past the last term
  function automatic int naf_term(int factor, int unsigned term);
    int value;
    int digit;
    int unsigned found;
    int result;
    value  = factor;
    found  = 0;
    result = 0;
    for (int position = 0; position < ACC_W; position++) begin
      if (value[0]) begin
        digit = value[1] ? -1 : 1;
        if (found == term) begin
          result = digit * (position + 1);
        end
        found++;
        value = value - digit;
      end
      value = value >>> 1;
    end
    return result;
  endfunction

  function automatic int naf_weight(int factor);
    int weight;
    weight = 0;
    for (int term = 0; term < ACC_W; term++) begin
      if (naf_term(factor, term) != 0) begin
        weight++;
      end
    end
    return weight;
  endfunction

  function automatic acc_t shifted(sample_t sample, int term);
    acc_t widened;
    widened = acc_t'(sample);
    if (term > 0) begin
      return widened <<< (term - 1);
    end else if (term < 0) begin
      return -(widened <<< (-term - 1));
    end
    return '0;
  endfunction

  // Keep every product to two adder levels
  for (genvar phase = 1; phase < PHASES; phase++) begin : g_check_phase
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_check_tap
      if (naf_weight(coef(phase, tap)) > MAX_TERMS) begin : g_too_many_terms
        $error("interpolator coefficient needs more than four terms");
      end
    end
  end

  // Hold the last four clocks
  iq2_t history[HISTORY];
  sample_t window_i[WINDOW];
  sample_t window_q[WINDOW];

  assign history[0] = x;

  always_ff @(posedge clk) begin
    for (int age = 1; age < HISTORY; age++) begin
      history[age] <= history[age-1];
    end
  end

  // Window element k is sample 2t - 4 + k of the clock t being interpolated
  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      window_i[k] = history[HISTORY-1-k/SAMPLES_PER_CLK][k%SAMPLES_PER_CLK].i;
      window_q[k] = history[HISTORY-1-k/SAMPLES_PER_CLK][k%SAMPLES_PER_CLK].q;
    end
  end

  // Point q sits at sample 2t + (q - 2) / 4, phase (q + 2) mod 4 of base sample floor((q - 2) / 4)
  acc_t product_i[PEAK_POINTS][TAPS];
  acc_t product_q[PEAK_POINTS][TAPS];
  acc_t partial_i[PEAK_POINTS][2];
  acc_t partial_q[PEAK_POINTS][2];

  for (genvar q = 0; q < PEAK_POINTS; q++) begin : g_point
    localparam int unsigned PHASE = (q + 2) % PHASES;
    localparam int unsigned BASE = (q + 2) / PHASES;

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      localparam int unsigned INDEX = BASE + tap;
      localparam int TERM0 = naf_term(coef(PHASE, tap), 0);
      localparam int TERM1 = naf_term(coef(PHASE, tap), 1);
      localparam int TERM2 = naf_term(coef(PHASE, tap), 2);
      localparam int TERM3 = naf_term(coef(PHASE, tap), 3);

      // Multiply by shift and add
      always_ff @(posedge clk) begin
        product_i[q][tap] <= (shifted(
            window_i[INDEX], TERM0
        ) + shifted(
            window_i[INDEX], TERM1
        )) + (shifted(
            window_i[INDEX], TERM2
        ) + shifted(
            window_i[INDEX], TERM3
        ));
        product_q[q][tap] <= (shifted(
            window_q[INDEX], TERM0
        ) + shifted(
            window_q[INDEX], TERM1
        )) + (shifted(
            window_q[INDEX], TERM2
        ) + shifted(
            window_q[INDEX], TERM3
        ));
      end
    end

    // Sum the taps in two levels per stage
    for (genvar half = 0; half < 2; half++) begin : g_half
      localparam int unsigned FIRST = half * HALF_POINTS;

      always_ff @(posedge clk) begin
        partial_i[q][half] <= (product_i[q][FIRST] + product_i[q][FIRST+1])
                            + (product_i[q][FIRST+2] + product_i[q][FIRST+3]);
        partial_q[q][half] <= (product_q[q][FIRST] + product_q[q][FIRST+1])
                            + (product_q[q][FIRST+2] + product_q[q][FIRST+3]);
      end
    end

    // Round to sample LSBs, half up, and drop the fraction
    /* verilator lint_off UNUSEDSIGNAL */
    acc_t sum_i;
    acc_t sum_q;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sum_i = partial_i[q][0] + partial_i[q][1] + acc_t'(ROUNDING);
    assign sum_q = partial_q[q][0] + partial_q[q][1] + acc_t'(ROUNDING);

    always_ff @(posedge clk) begin
      points[q].i <= sum_i[COEF_SHIFT+:PEAK_VALUE_W];
      points[q].q <= sum_q[COEF_SHIFT+:PEAK_VALUE_W];
    end
  end

  if (LATENCY != 5) begin : g_latency_check
    $error("sdf_cfr_interp latency is five clocks");
  end

`ifndef SYNTHESIS
  // Points on the input grid pass unchanged
  sample_t grid_i;
  sample_t grid_q;

  assign grid_i = window_i[4];
  assign grid_q = window_q[5];

  assert property (@(posedge clk) disable iff (!rst_n) points[2].i == PEAK_VALUE_W'($past(
      grid_i, 3
  )) && points[6].q == PEAK_VALUE_W'($past(
      grid_q, 3
  )))
  else $error("interpolator altered an input sample");
`endif

endmodule
