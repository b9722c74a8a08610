// Alignment quality and inverse gain

module sdf_align_gain #(
    localparam int unsigned ACC_W   = sdf_pkg::ALIGN_ACC_W,
    localparam int unsigned POWER_W = 49
) (
    input  logic                                           clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           flush,
    input  logic                                           start,
    input  logic signed    [                    ACC_W-1:0] peak_re,
    input  logic signed    [                    ACC_W-1:0] peak_im,
    input  logic           [                    ACC_W-1:0] x_energy,
    input  logic           [                    ACC_W-1:0] y_energy,
    input  logic           [                  POWER_W-1:0] peak_power,
    input  logic           [       sdf_pkg::QUALITY_W-1:0] quality,
    output logic                                           finished,
    output logic                                           quality_failed,
    output logic                                           refused,
    output sdf_pkg::fp32_t                                 inv_gain_re,
    output sdf_pkg::fp32_t                                 inv_gain_im,
    output logic signed    [      sdf_pkg::INV_GAIN_W-1:0] inv_gain_i,
    output logic signed    [      sdf_pkg::INV_GAIN_W-1:0] inv_gain_q,
    output logic           [sdf_pkg::INV_GAIN_SHIFT_W-1:0] inv_gain_shift
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  localparam int unsigned FROM_UINT_LATENCY = 2;
  localparam int unsigned SQUARE_AT = 1 + FROM_UINT_LATENCY;
  localparam int unsigned SUM_AT = SQUARE_AT + MUL_LATENCY;
  localparam int unsigned RECIP_AT = SUM_AT + ADD_LATENCY;
  localparam int unsigned FACTOR_AT = RECIP_AT + RECIP_LATENCY;
  localparam int unsigned GAIN_AT = FACTOR_AT + MUL_LATENCY;
  localparam int unsigned PICK_AT = GAIN_AT + MUL_LATENCY;
  localparam int unsigned ROUND_AT = PICK_AT + 1;
  localparam int unsigned FINISH_AT = ROUND_AT + 1;

  localparam int unsigned DROP = 20;
  localparam int unsigned WINDOW_ENERGY_W = 43;
  localparam int unsigned SCALED_W = WINDOW_ENERGY_W - DROP;
  localparam int unsigned HALF_W = 12;
  localparam int unsigned PRODUCT_W = 2 * SCALED_W;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned CHUNK_PRODUCT_W = CHUNK_W + QUALITY_W;
  localparam int unsigned QUALITY_BOUND_W = PRODUCT_W + QUALITY_W;
  localparam int unsigned LEFT_W = POWER_W + 16;

  localparam int unsigned MANT_W = 24;
  localparam int unsigned FRACTION_W = 32;
  localparam int unsigned WIDE_W = MANT_W + FRACTION_W;
  localparam int unsigned MAG_W = INV_GAIN_W + 1;
  localparam logic [7:0] EXP_LOW = 8'd80;
  localparam logic [7:0] EXP_HIGH = 8'd143;
  localparam logic [7:0] EXTRA_SHIFT = 8'd7;
  localparam logic [MAG_W-1:0] MAG_LIMIT = MAG_W'(1) << (INV_GAIN_W - 1);

  typedef logic [ACC_W-1:0] mag_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  // Track the request through the pipeline
  logic [FINISH_AT:1] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else if (flush) begin
      stage <= '0;
    end else begin
      stage <= {stage[FINISH_AT-1:1], start};
    end
  end

  // Check the quality, M_4 * 2^16 >= Q * (Ex >> 20) * (Ey >> 20)
  scaled_t x_scaled;
  scaled_t y_scaled;
  logic [SCALED_W+HALF_W-1:0] energy_low;
  logic [SCALED_W+HALF_W-1:0] energy_high;
  logic [PRODUCT_W-1:0] energy_product;
  logic [CHUNKS*CHUNK_W-1:0] energy_chunks;
  logic [CHUNKS-1:0][CHUNK_PRODUCT_W-1:0] bound_part;
  logic [1:0][QUALITY_BOUND_W-1:0] bound_pair;
  logic [QUALITY_BOUND_W-1:0] bound;
  logic [LEFT_W-1:0] left;
  logic quality_met;

  assign x_scaled = SCALED_W'(x_energy >> DROP);
  assign y_scaled = SCALED_W'(y_energy >> DROP);

  always_ff @(posedge clk) begin
    energy_low <= x_scaled * (SCALED_W + HALF_W)'(y_scaled[HALF_W-1:0]);
    energy_high <= x_scaled * (SCALED_W + HALF_W)'(y_scaled[SCALED_W-1:HALF_W]);
    left <= {peak_power, 16'd0};
  end

  always_ff @(posedge clk) begin
    energy_product <= PRODUCT_W'(energy_low) + (PRODUCT_W'(energy_high) << HALF_W);
  end

  // Zero-extend the product to whole chunks, because the top chunk would
  // otherwise select bits past its end. Yosys reads those bits as X, which
  // spreads through the multiply and lets the quality check fold away.
  assign energy_chunks = (CHUNKS * CHUNK_W)'(energy_product);

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      bound_part[c] <= CHUNK_PRODUCT_W'(energy_chunks[CHUNK_W*c+:CHUNK_W]) * CHUNK_PRODUCT_W'(quality);
    end
  end

  always_ff @(posedge clk) begin
    bound_pair[0] <= QUALITY_BOUND_W'(bound_part[0]) + (QUALITY_BOUND_W'(bound_part[1]) << CHUNK_W);
    bound_pair[1] <= (QUALITY_BOUND_W'(bound_part[2]) << (2 * CHUNK_W)) + (QUALITY_BOUND_W'(bound_part[3]) << (3 * CHUNK_W));
  end

  always_ff @(posedge clk) begin
    bound <= bound_pair[0] + bound_pair[1];
  end

  always_ff @(posedge clk) begin
    quality_met <= left >= LEFT_W'(bound);
  end

  // Convert C_p* and Ex to FP32
  mag_t  abs_re;
  mag_t  abs_im;
  mag_t  energy;
  logic  sign_re;
  logic  sign_im;
  // The conversions of magnitudes always give a clear sign bit
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t mag_re_fp;
  fp32_t mag_im_fp;
  /* verilator lint_on UNUSEDSIGNAL */
  fp32_t ex;
  fp32_t cr;
  fp32_t ci;

  always_ff @(posedge clk) begin
    abs_re  <= peak_re[ACC_W-1] ? mag_t'(-peak_re) : mag_t'(peak_re);
    abs_im  <= peak_im[ACC_W-1] ? mag_t'(-peak_im) : mag_t'(peak_im);
    sign_re <= peak_re[ACC_W-1];
    sign_im <= peak_im[ACC_W-1];
    energy  <= x_energy;
  end

  sdf_fp_from_uint #(
      .IN_W(ACC_W)
  ) u_from_re (
      .clk  (clk),
      .value(abs_re),
      .y    (mag_re_fp)
  );

  sdf_fp_from_uint #(
      .IN_W(ACC_W)
  ) u_from_im (
      .clk  (clk),
      .value(abs_im),
      .y    (mag_im_fp)
  );

  sdf_fp_from_uint #(
      .IN_W(ACC_W)
  ) u_from_energy (
      .clk  (clk),
      .value(energy),
      .y    (ex)
  );

  logic [1:0] sign_delayed;

  sdf_delay #(
      .T    (logic [1:0]),
      .DELAY(FROM_UINT_LATENCY)
  ) u_sign_delay (
      .clk (clk),
      .din ({sign_im, sign_re}),
      .dout(sign_delayed)
  );

  assign cr = {sign_delayed[0] && mag_re_fp[30:0] != '0, mag_re_fp[30:0]};
  assign ci = {sign_delayed[1] && mag_im_fp[30:0] != '0, mag_im_fp[30:0]};

  // Form m = cr^2 + ci^2
  fp32_t square_re;
  fp32_t square_im;
  fp32_t m;

  sdf_fp_mul u_square_re (
      .clk(clk),
      .a  (cr),
      .b  (cr),
      .y  (square_re)
  );

  sdf_fp_mul u_square_im (
      .clk(clk),
      .a  (ci),
      .b  (ci),
      .y  (square_im)
  );

  sdf_fp_add u_sum (
      .clk     (clk),
      .a       (square_re),
      .b       (square_im),
      .subtract(1'b0),
      .y       (m)
  );

  // Form f = ex * recip(m)
  logic  m_zero;
  logic  recip_valid;
  fp32_t recip_m;
  fp32_t ex_delayed;
  fp32_t f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_zero <= 1'b0;
    end else if (stage[RECIP_AT]) begin
      m_zero <= m[30:23] == 8'd0;
    end
  end

  sdf_fp_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .valid_in (stage[RECIP_AT] && m[30:23] != 8'd0),
      .a        (m),
      .valid_out(recip_valid),
      .y        (recip_m)
  );

  sdf_delay #(
      .T    (fp32_t),
      .DELAY(FACTOR_AT - SQUARE_AT)
  ) u_energy_delay (
      .clk (clk),
      .din (ex),
      .dout(ex_delayed)
  );

  sdf_fp_mul u_factor (
      .clk(clk),
      .a  (ex_delayed),
      .b  (recip_m),
      .y  (f)
  );

  // Form g = conj(C) * f
  fp32_t cr_delayed;
  fp32_t ci_delayed;
  fp32_t gain_re;
  fp32_t gain_im_neg;
  fp32_t gain_im;

  sdf_delay #(
      .T    (cfp32_t),
      .DELAY(GAIN_AT - SQUARE_AT)
  ) u_peak_delay (
      .clk (clk),
      .din ({ci, cr}),
      .dout({ci_delayed, cr_delayed})
  );

  sdf_fp_mul u_gain_re (
      .clk(clk),
      .a  (cr_delayed),
      .b  (f),
      .y  (gain_re)
  );

  sdf_fp_mul u_gain_im (
      .clk(clk),
      .a  (ci_delayed),
      .b  (f),
      .y  (gain_im_neg)
  );

  assign gain_im = {~gain_im_neg[31], gain_im_neg[30:0]};

  // Pick the block exponent of the larger part
  logic [7:0] exp_max;
  logic [7:0] exp_re;
  logic [7:0] exp_im;
  logic in_range;
  logic [1:0][5:0] part_shift;
  logic [1:0][MANT_W-1:0] part_mant;
  logic [1:0] part_sign;
  fp32_t held_re;
  fp32_t held_im;
  logic [5:0] block_shift;

  assign exp_re  = gain_re[30:23];
  assign exp_im  = gain_im[30:23];
  assign exp_max = (gain_re[30:0] >= gain_im[30:0]) ? exp_re : exp_im;

  always_ff @(posedge clk) begin
    held_re <= gain_re;
    held_im <= gain_im;
    in_range <= exp_max >= EXP_LOW && exp_max <= EXP_HIGH;
    block_shift <= 6'(EXP_HIGH - exp_max);
    part_shift[0] <= (exp_max - exp_re > 8'd56) ? 6'd63 : 6'(exp_max - exp_re + EXTRA_SHIFT);
    part_shift[1] <= (exp_max - exp_im > 8'd56) ? 6'd63 : 6'(exp_max - exp_im + EXTRA_SHIFT);
    part_mant[0] <= (exp_re == 8'd0) ? '0 : {1'b1, gain_re[22:0]};
    part_mant[1] <= (exp_im == 8'd0) ? '0 : {1'b1, gain_im[22:0]};
    part_sign <= {gain_im[31], gain_re[31]};
  end

  // Shift the mantissas by S, rounding to nearest even
  logic [1:0][WIDE_W-1:0] wide;
  logic [1:0][MAG_W-1:0] whole;
  logic [1:0] round_up;
  logic [1:0][MAG_W-1:0] rounded;
  logic [1:0][MAG_W-1:0] limited;
  logic [1:0] sign_1;
  logic in_range_1;
  logic [5:0] block_shift_1;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      wide[p] = {part_mant[p], {FRACTION_W{1'b0}}} >> part_shift[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < 2; p++) begin
      whole[p] <= MAG_W'(wide[p][WIDE_W-1:FRACTION_W]);
      round_up[p] <= wide[p][FRACTION_W-1]
          && (wide[p][FRACTION_W-2:0] != '0 || wide[p][FRACTION_W]);
    end
    sign_1 <= part_sign;
    in_range_1 <= in_range;
    block_shift_1 <= block_shift;
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      rounded[p] = whole[p] + MAG_W'(round_up[p]);
      if (sign_1[p]) begin
        limited[p] = (rounded[p] > MAG_LIMIT) ? MAG_LIMIT : rounded[p];
      end else begin
        limited[p] = (rounded[p] >= MAG_LIMIT) ? MAG_LIMIT - 1'b1 : rounded[p];
      end
    end
  end

  // Report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished <= 1'b0;
      quality_failed <= 1'b0;
      refused <= 1'b0;
      inv_gain_re <= '0;
      inv_gain_im <= '0;
      inv_gain_i <= '0;
      inv_gain_q <= '0;
      inv_gain_shift <= '0;
    end else begin
      finished <= stage[FINISH_AT] && !flush;
      if (stage[FINISH_AT]) begin
        quality_failed <= !quality_met;
        refused <= !quality_met || m_zero || !in_range_1;
        inv_gain_re <= '0;
        inv_gain_im <= '0;
        inv_gain_i <= '0;
        inv_gain_q <= '0;
        inv_gain_shift <= '0;
        if (quality_met && !m_zero) begin
          inv_gain_re <= held_re;
          inv_gain_im <= held_im;
        end
        if (quality_met && !m_zero && in_range_1) begin
          inv_gain_i <= sign_1[0] ? -INV_GAIN_W'(limited[0]) : INV_GAIN_W'(limited[0]);
          inv_gain_q <= sign_1[1] ? -INV_GAIN_W'(limited[1]) : INV_GAIN_W'(limited[1]);
          inv_gain_shift <= block_shift_1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> stage == '0)
  else $error("sdf_align_gain: start while busy");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> x_energy < (ACC_W'(1) << WINDOW_ENERGY_W)
      && y_energy < (ACC_W'(1) << WINDOW_ENERGY_W))
  else $error("sdf_align_gain: energy wider than a 2,048-sample window allows");
  assert property (@(posedge clk) disable iff (!rst_n) stage[FACTOR_AT] && !m_zero |-> recip_valid)
  else $error("sdf_align_gain: reciprocal out of step");
`endif

endmodule
