// Shift-and-add FIR section

module sdf_comb_fir #(
    parameter int unsigned FILTER = 0,
    parameter int unsigned NUM_TAPS = 1,
    parameter int unsigned OUT_W = 16
) (
    input  logic                                                      clk,
    input  logic signed [sdf_comb_table_pkg::FILTER_IN_W[FILTER]-1:0] taps  [NUM_TAPS],
    output logic signed [                                  OUT_W-1:0] result
);

  import sdf_comb_table_pkg::*;

  localparam int unsigned IN_W = FILTER_IN_W[FILTER];
  localparam int unsigned ACC_W = FILTER_ACC_W[FILTER];
  localparam int unsigned BASE = FILTER_TERM_BASE[FILTER];
  localparam int unsigned NUM_TERMS_HERE = FILTER_TERM_COUNT[FILTER];
  localparam int unsigned STAGES = FILTER_TREE_STAGES[FILTER];

  // A negative digit adds the inverted term, and the constant makes up the
  // missing ones together with the rounding offset.
  localparam logic [ACC_W-1:0] OFFSET = ACC_W'(FILTER_NEG_COUNT[FILTER])
                                      + (ACC_W'(1) << (COEF_FRAC - 1));

  typedef logic signed [ACC_W-1:0] acc_t;

  acc_t terms[NUM_TERMS_HERE+1];
  acc_t sum;

  // Shift each tap by its digit
  for (genvar term = 0; term < NUM_TERMS_HERE; term++) begin : g_term
    localparam int unsigned TAP = TERM_TAP[BASE+term];
    localparam int unsigned SHIFT = TERM_SHIFT[BASE+term];
    localparam bit NEGATIVE = TERM_NEG[BASE+term];

    if (NEGATIVE) begin : g_negative
      assign terms[term] = ~(acc_t'(taps[TAP]) <<< SHIFT);
    end else begin : g_positive
      assign terms[term] = acc_t'(taps[TAP]) <<< SHIFT;
    end
  end

  assign terms[NUM_TERMS_HERE] = acc_t'(OFFSET);

  sdf_comb_adder_tree #(
      .NUM_INPUTS(NUM_TERMS_HERE + 1),
      .WIDTH     (ACC_W),
      .STAGES    (STAGES)
  ) u_tree (
      .clk  (clk),
      .terms(terms),
      .sum  (sum)
  );

  // Drop the fraction, which leaves at most OUT_W integer bits
  assign result = OUT_W'(sum >>> COEF_FRAC);

`ifndef SYNTHESIS
  initial begin
    assert (NUM_TAPS > 0 && IN_W > 0)
    else $fatal(1, "sdf_comb_fir: no taps");
  end
`endif

endmodule
