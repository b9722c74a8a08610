// Pipelined reciprocal square root

module sdf_rsqrt #(
    parameter int unsigned IN_W = 34,
    parameter int unsigned FRAC_W = 18,
    parameter int unsigned EXP_W = $clog2(IN_W / 2 + 1),
    parameter int unsigned LATENCY = 11
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] value,
    output logic [ FRAC_W:0] root,
    output logic [EXP_W-1:0] exponent
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned TABLE_SIZE = 1 << INDEX_W;
  localparam int unsigned INDEX_FIRST = TABLE_SIZE / 4;
  localparam int unsigned ROOT_W = FRAC_W + 1;
  localparam int unsigned MANT_W = FRAC_W + 2;
  localparam int unsigned SCALED_W = FRAC_W + 4;
  localparam int unsigned SQUARE_W = 2 * ROOT_W;
  localparam int unsigned MANT_PRODUCT_W = 2 * MANT_W;
  localparam int unsigned REFINED_W = ROOT_W + MANT_W;
  localparam int unsigned ITERATIONS = 2;
  localparam int unsigned ZEROS_W = $clog2(IN_W + 1);
  localparam int unsigned THREE = 3 << FRAC_W;

  typedef logic [ROOT_W-1:0] root_t;
  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SCALED_W-1:0] scaled_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [MANT_PRODUCT_W-1:0] mant_product_t;
  typedef logic [REFINED_W-1:0] refined_t;

  // Seed of index i, the integer nearest sqrt(2**(2 * FRAC_W + 5) / (2 * i + 1))
  function automatic root_t [TABLE_SIZE-1:0] seed_table();
    root_t [TABLE_SIZE-1:0] table_out;
    longint unsigned limit;
    longint unsigned denominator;
    longint unsigned result;
    longint unsigned trial;
    limit = 64'd1 << (2 * FRAC_W + 7);
    for (int unsigned index = 0; index < TABLE_SIZE; index++) begin
      denominator = 2 * longint'(index) + 1;
      if (index < INDEX_FIRST) begin
        denominator = 2 * longint'(INDEX_FIRST) + 1;
      end
      result = 0;
      for (int position = FRAC_W; position >= 0; position--) begin
        trial = result | (64'd1 << position);
        if ((2 * trial - 1) * (2 * trial - 1) * denominator <= limit) begin
          result = trial;
        end
      end
      table_out[index] = root_t'(result);
    end
    return table_out;
  endfunction

  localparam root_t [TABLE_SIZE-1:0] SEED = seed_table();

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
  exp_t exponent_1;

  always_ff @(posedge clk) begin
    value_1 <= value;
    exponent_1 <= exp_t'(zeros >> 1);
  end

  // Normalize by an even shift into [1, 4), truncating the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_W-1:0] normal;
  /* verilator lint_on UNUSEDSIGNAL */
  mant_t mant_2;
  index_t index_2;
  exp_t exponent_2;

  assign normal = value_1 << (2 * exponent_1);

  always_ff @(posedge clk) begin
    mant_2 <= normal[IN_W-1-:MANT_W];
    index_2 <= normal[IN_W-1-:INDEX_W];
    exponent_2 <= exponent_1;
  end

  // Read the seed
  root_t seed_3;
  mant_t seed_mant_3;
  exp_t  seed_exponent_3;

  always_ff @(posedge clk) begin
    seed_3 <= SEED[index_2];
    seed_mant_3 <= mant_2;
    seed_exponent_3 <= exponent_2;
  end

  // Refine twice by y = y * (3 - m * y * y) / 2, four stages each
  root_t root_step[ITERATIONS+1];
  mant_t mant_step[ITERATIONS];
  exp_t exponent_step[ITERATIONS+1];

  assign root_step[0] = seed_3;
  assign mant_step[0] = seed_mant_3;
  assign exponent_step[0] = seed_exponent_3;

  for (genvar step = 0; step < ITERATIONS; step++) begin : g_step
    // Products keep only the bits of the next format
    /* verilator lint_off UNUSEDSIGNAL */
    square_t square;
    mant_product_t scaled;
    refined_t refined;
    /* verilator lint_on UNUSEDSIGNAL */
    mant_t square_1;
    scaled_t scaled_2;
    mant_t factor_3;
    root_t root_1;
    root_t root_2;
    root_t root_3;
    root_t root_4;
    mant_t mant_1;
    exp_t step_exponent_1;
    exp_t step_exponent_2;
    exp_t step_exponent_3;
    exp_t step_exponent_4;

    assign square  = square_t'(root_step[step]) * square_t'(root_step[step]);
    assign scaled  = mant_product_t'(mant_1) * mant_product_t'(square_1);
    assign refined = refined_t'(root_3) * refined_t'(factor_3);

    always_ff @(posedge clk) begin
      square_1 <= square[FRAC_W+:MANT_W];
      root_1 <= root_step[step];
      mant_1 <= mant_step[step];
      step_exponent_1 <= exponent_step[step];

      scaled_2 <= scaled[FRAC_W+:SCALED_W];
      root_2 <= root_1;
      step_exponent_2 <= step_exponent_1;

      factor_3 <= mant_t'(scaled_t'(THREE) - scaled_2);
      root_3 <= root_2;
      step_exponent_3 <= step_exponent_2;

      root_4 <= refined[FRAC_W+1+:ROOT_W];
      step_exponent_4 <= step_exponent_3;
    end

    // Carry the mantissa to the next iteration only
    if (step + 1 < ITERATIONS) begin : g_mant
      mant_t delay_2;
      mant_t delay_3;
      mant_t delay_4;

      always_ff @(posedge clk) begin
        delay_2 <= mant_1;
        delay_3 <= delay_2;
        delay_4 <= delay_3;
      end

      assign mant_step[step+1] = delay_4;
    end

    assign root_step[step+1] = root_4;
    assign exponent_step[step+1] = step_exponent_4;
  end

  assign root = root_step[ITERATIONS];
  assign exponent = exponent_step[ITERATIONS];

  if (LATENCY != 3 + 4 * ITERATIONS) begin : g_latency_check
    $error("sdf_rsqrt latency is eleven clocks");
  end

  if (IN_W % 2 != 0 || IN_W < MANT_W) begin : g_width_check
    $error("sdf_rsqrt needs an even input width of at least FRAC_W + 2");
  end

`ifndef SYNTHESIS
  // Count clocks since reset, so the checks start once the pipeline holds computed values
  int unsigned filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
    end else if (filled < LATENCY) begin
      filled <= filled + 1;
    end
  end

  // A nonzero value normalizes into [1, 4)
  assert property (@(posedge clk) disable iff (!rst_n || filled < LATENCY)
    mant_2 == '0 || mant_2[MANT_W-1-:2] != '0)
  else $error("reciprocal root normalization failed");

  // Every Newton step starts within 4% of convergence, so the wrapped factor is exact
  for (genvar step = 0; step < ITERATIONS; step++) begin : g_converge
    assert property (@(posedge clk) disable iff (!rst_n || filled < LATENCY) $past(
        g_step[step].mant_1
    ) == '0 || (g_step[step].scaled_2 > scaled_t'((96 << FRAC_W) / 100) &&
                g_step[step].scaled_2 < scaled_t'((104 << FRAC_W) / 100)))
    else $error("reciprocal root step out of range");
  end
`endif

endmodule
