// CFR error-vector budget gate of one carrier

module sdf_cfr_budget #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter int unsigned CARRIER = 0,
    localparam int unsigned INDEX_W = sdf_cfr_stage_pkg::CPG_INDEX_W,
    localparam int unsigned NC = sdf_pkg::NUM_CARRIERS,
    localparam int unsigned TRIES = sdf_cfr_stage_pkg::PART_TRIES
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [4:0] leak_shift,
    input logic [15:0] budget,
    input logic [sdf_cfr_stage_pkg::SHARE_W-1:0] share,
    input logic [15:0] pulse_energy,
    input logic [NC-1:0][sdf_pkg::SPILL_W:0] spill_factor,
    input logic [NC-1:0][sdf_pkg::SPILL_W-1:0] cross_factor,
    input logic [NC-1:0] cross_stale,
    input logic [NC-1:0] weak_pair,
    input sdf_cfr_stage_pkg::total_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total,
    input logic feed,
    input logic feed_ahead,
    input sdf_pkg::energy_t energy,
    input sdf_pkg::charge_t spill_next,
    input sdf_pkg::cancel_iq_t gamma,
    input logic [NC-1:0] pulse_before,
    input logic [NC-1:0][sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_in,
    output logic [sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_out,
    input logic [INDEX_W-1:0] decide_index,
    output logic [TRIES-1:0] fits,
    output logic [TRIES-1:0] room_fits,
    output logic [TRIES-1:0] weak_fits,
    input logic [NC-1:0] admit_all,
    input logic peak_admit,
    input logic [TRIES-1:1] peak_at_least,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_in_next,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_out_next,
    input logic admit,
    output logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] admitted,
    output sdf_pkg::charge_t spill_charge
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned HALF_W = 16;
  localparam int unsigned SQUARE_W = 2 * TOTAL_W - 1;
  localparam int unsigned GAMMA_SQUARE_W = 2 * GAMMA_W - 1;
  localparam int unsigned SPLIT = MAGNITUDE_W / 2;
  localparam int unsigned PARTIAL_W = SPLIT + 16;
  localparam int unsigned SPILL_PARTIAL_W = SPLIT + SPILL_W + 1;
  localparam int unsigned ALLOW_FULL_W = BUCKET_W + SCALE_W + 2;
  localparam int unsigned SCALED_FAST_W = BUCKET_W + FAST_STEP;
  localparam int unsigned MARGIN_W = SCALED_FAST_W + 1;
  localparam int unsigned SUM_W = FLIGHT_W + 1;
  localparam int unsigned RECEIVED_W = CHARGE_W + 4;
  localparam int unsigned SETTLE_CLOCKS = 2;
  localparam int unsigned REMAINDER_W = 31;
  localparam logic [BUCKET_W-1:0] BUCKET_MAX = '1;
  localparam logic [4:0] QUIET_LEAK = 5'(HOLD_SHIFT + QUIET_CLOCKS_SHIFT);
  localparam logic [4:0] CAPPED_LEAK = 5'(QUIET_SHIFT_CAP + QUIET_CLOCKS_SHIFT);
  localparam logic [4:0] LONG_LEAK = 5'(QUIET_SHIFT_CAP + LONG_CLOCKS_SHIFT);

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [BUCKET_W:0] kept_t;
  typedef logic [REMAINDER_W-1:0] remainder_t;
  typedef logic [REMAINDER_W:0] dropped_t;
  typedef logic [ALLOW_FULL_W-1:0] product_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [SUM_W:0] slack_t;
  typedef logic [PREDICT_W-1:0] predict_t;
  typedef logic [2*HALF_W-1:0] partial_t;
  typedef logic [SPILL_PARTIAL_W-1:0] spill_partial_t;

  logic feed_next;
  sdf_pkg::charge_t spill_sample;
  predict_t carry_in;
  predict_t carry_out;
  logic [SAMPLES_PER_CLK-1:0][1:0][SQUARE_W-1:0] square;
  logic [FEED_W-1:0] measured;
  logic [FEED_W-1:0] squares_sum;
  logic [FEED_W-1:0] squares_spill;
  bucket_t carrier_bucket;
  bucket_t carrier_held;
  bucket_t injected_bucket;
  bucket_t injected_base;
  kept_t carrier_kept;
  kept_t injected_kept;
  kept_t carrier_next;
  kept_t injected_next;
  kept_t hold_gap;
  logic below_hold;
  logic capped;

  logic [4:0] leak;
  logic [4:0] fast_shift;
  logic [4:0] fast_step;
  remainder_t leak_mask;
  remainder_t fast_mask;
  remainder_t carrier_remainder;
  remainder_t fast_remainder;
  remainder_t spend_remainder;
  remainder_t injected_remainder;
  logic carrier_carry;
  logic fast_carry;
  logic spend_carry;
  logic injected_carry;
  dropped_t carrier_dropped;
  dropped_t fast_dropped;
  dropped_t spend_dropped;
  dropped_t injected_dropped;
  bucket_t carrier_fast;
  kept_t fast_kept;
  kept_t fast_next;
  logic [SCALED_FAST_W-1:0] fast_scaled;
  logic [SCALED_FAST_W-1:0] fast_quarter;
  logic [MARGIN_W-1:0] fast_margin;
  logic [MARGIN_W:0] compare_slow;
  logic [MARGIN_W:0] compare_scaled;
  logic [MARGIN_W:0] compare_quarter;
  logic [MARGIN_W:0] margin_save_sum;
  logic [MARGIN_W-1:0] margin_save_carry;
  logic [MARGIN_W:0] margin_slack;
  logic margin_below;
  bucket_t lower;
  bucket_t spend;
  kept_t spend_kept;
  kept_t spend_next;
  bucket_t room;
  bucket_t room_quiet;
  bucket_t room_active;
  bucket_t hold;
  logic [4:0] hold_shift;
  logic [SETTLE_CLOCKS-1:0] settle;

  logic [2*HALF_W-1:0] budget_square;
  logic [SHARE_W-1:0] share_held;
  logic [1:0][2*HALF_W:0] scale_partial;
  logic [SCALE_W-1:0] scale;
  bucket_t [1:0] product_level;
  partial_t [1:0][2:0][1:0] product_partial;
  logic [1:0][BUCKET_W+1:0] product_low;
  logic [1:0][BUCKET_W+1:0] product_high;
  product_t [1:0] product_full;
  bucket_t allow;
  bucket_t allow_next;
  bucket_t allow_load;
  logic [BUCKET_W:0] allow_margin;
  bucket_t cap;
  bucket_t room_floor;

  logic [1:0][GAMMA_SQUARE_W-1:0] gamma_square;
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [1:0][PARTIAL_W-1:0] predict_partial;
  predict_t predict;
  predict_t predict_held;
  logic [NC-1:0][SPILL_W:0] spill_own_factor;
  logic [NC-1:0][SPILL_W-1:0] cross_own_factor;
  logic [NC-1:0] cross_own_stale;
  spill_partial_t [1:0] cross_full;
  spill_partial_t [NC-1:0][1:0] spill_partial;
  spill_partial_t [NC-1:0][1:0] cross_partial;
  predict_t [NC-1:0] cross_own;
  predict_t [NC-1:0] spill_value;
  predict_t [NC-1:0] spill_weak;
  predict_t [NC-1:0] spill_masked;
  predict_t [NC-1:0] cross_masked;
  sum_t [TRIES-1:0] own_sum;
  sum_t [TRIES-1:0] room_sum;
  sum_t [TRIES-1:0] weak_sum;
  sum_t [TRIES-1:0] spill_own;
  sum_t [TRIES-1:0] spill_take;
  bucket_t carried;
  bucket_t carry_plus;
  bucket_t carry_minus;
  bucket_t carry_save_sum;
  logic [BUCKET_W-2:0] carry_save_carry;
  slack_t headroom;
  slack_t [TRIES-1:0] own_slack;
  slack_t [TRIES-1:0] room_slack;
  slack_t [TRIES-1:0] weak_slack;
  logic [TRIES-1:0] peak_select;
  logic [PART_SHIFT_W-1:0] peak_shift;
  predict_t charge;
  sum_t pending;

  predict_t [NUM_CPG-1:0][1:0] bank;
  logic [NUM_CPG-1:0] bank_select;
  logic bank_write;
  logic [INDEX_W-1:0] write_index;
  logic write_bank;
  predict_t write_value;
  logic [RETIRE_DELAY-1:0] retire_valid;
  logic [RETIRE_DELAY-1:0][INDEX_W-1:0] retire_index;
  logic [RETIRE_DELAY-1:0] retire_bank;
  predict_t retire_value;
  sum_t [SPILL_PENDING-1:0] pending_line;
  slack_t headroom_keep;
  slack_t [TRIES-1:0] headroom_spill;
  slack_t [TRIES-1:0] headroom_take;
  slack_t headroom_spill_pick;
  slack_t headroom_take_pick;

  predict_t [NC-1:0] spill_held;
  predict_t [NC-1:0] cross_held;
  predict_t [NC-1:0] spill_late;
  predict_t [NC-1:0] cross_late;
  logic [NC-1:0] admit_late;
  logic [PART_SHIFT_W-1:0] shift_late;
  logic [NC-1:0][RECEIVED_W-1:0] spill_term;
  logic [NC-1:0][RECEIVED_W-1:0] cross_term;
  logic [RECEIVED_W-1:0] spill_received;
  sdf_pkg::charge_t spill_feed;

  // Take the feed flag, the earlier stages' spill and the carried charges a clock early and
  // register them here, because a path from these ports into the adders behind them would be
  // stretched up to the period by the mapping. Soft reset zeroes what the stage would have gated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_next <= '0;
      carry_in  <= '0;
      carry_out <= '0;
    end else if (clear) begin
      feed_next <= '0;
      carry_in  <= '0;
      carry_out <= '0;
    end else begin
      feed_next <= feed_ahead;
      carry_in  <= carry_in_next;
      carry_out <= carry_out_next;
    end
  end

  always_ff @(posedge clk) begin
    spill_sample <= spill_next;
  end

  // Measure the cancellation energy
  always_ff @(posedge clk) begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      square[sample][0] <= SQUARE_W'(total[sample].i * total[sample].i);
      square[sample][1] <= SQUARE_W'(total[sample].q * total[sample].q);
    end
  end

  assign squares_sum = FEED_W'(square[0][0]) + FEED_W'(square[0][1])
                     + FEED_W'(square[1][0]) + FEED_W'(square[1][1]);
  assign squares_spill = squares_sum + FEED_W'(spill_feed);

  // Add the earlier stages' spill with the sample and this stage's own spill a clock ahead of
  // the bucket, so that the bucket adder keeps two operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured <= '0;
    end else if (clear) begin
      measured <= '0;
    end else begin
      measured <= feed_next ? squares_spill + FEED_W'(spill_sample) : FEED_W'(spill_feed);
    end
  end

  // Subtract the shifted leak base and the carry in one adder, the carry entering below the lowest
  // bit. The difference is signed, because a capped leak base can exceed the bucket.
  function automatic kept_t leak_kept(bucket_t level, bucket_t shifted, logic carry);
    return (BUCKET_W + 1)'(({1'b0, level, 1'b1} + {1'b1, ~shifted, !carry}) >> 1);
  endfunction

  // Add the bits that the shift drops to the remainder. Ones above the shift make a sum of 2^s or
  // more carry out of the top bit, so the carry needs no select by the shift.
  function automatic dropped_t drop_sum(remainder_t remainder, remainder_t base, remainder_t mask);
    dropped_t sum;
    sum = {1'b0, remainder | ~mask} + {1'b0, base & mask};
    return {sum[REMAINDER_W], sum[REMAINDER_W-1:0] & mask};
  endfunction

  // Scale a product down to the width of a bucket, saturated
  function automatic bucket_t scale_down(product_t full);
    if ((full >> SCALE_FRAC) > product_t'(BUCKET_MAX)) begin
      return BUCKET_MAX;
    end
    return BUCKET_W'(full >> SCALE_FRAC);
  endfunction

  // Take the leak shift and the shifts and masks derived from it a clock late, so that the path
  // from the register file does not reach the hold and room compares
  always_ff @(posedge clk) begin
    leak <= leak_shift;
    fast_shift <= leak_shift >= 5'(FAST_STEP) ? leak_shift - 5'(FAST_STEP) : '0;
    fast_step <= leak_shift >= 5'(FAST_STEP) ? 5'(FAST_STEP) : leak_shift;
    leak_mask <= ~(remainder_t'('1) << leak_shift);
    fast_mask <= ~(remainder_t'('1) << leak_shift) >> FAST_STEP;
    if (leak_shift > LONG_LEAK) begin
      hold_shift <= leak_shift - 5'(LONG_CLOCKS_SHIFT);
    end else if (leak_shift > CAPPED_LEAK) begin
      hold_shift <= 5'(QUIET_SHIFT_CAP);
    end else if (leak_shift > QUIET_LEAK) begin
      hold_shift <= leak_shift - 5'(QUIET_CLOCKS_SHIFT);
    end else begin
      hold_shift <= 5'(HOLD_SHIFT);
    end
  end

  // Leak both buckets at the same rate, the bucket from the leak cap while the cap flag is set.
  // A meter that is zero drops its carry. The meters also drop it at a shift of zero, where a carry
  // left from a longer shift would take them below zero, so that only the bucket's sum is signed.
  assign carrier_kept = leak_kept(
      carrier_bucket, carrier_bucket >> leak, carrier_carry && carrier_bucket != '0 && leak_mask[0]
  );
  assign carrier_next = kept_t'(carrier_kept[BUCKET_W-1:0]) + (BUCKET_W + 1)'(feed ? energy : '0);
  assign injected_base = capped ? cap : injected_bucket;
  assign injected_kept = leak_kept(
      injected_bucket, injected_base >> leak, injected_carry && injected_bucket != '0
  );
  assign injected_next = injected_kept + kept_t'(measured);

  // Compare with the hold level beside the sum to keep the compare off the adder. The compare is
  // signed, so a leak above the bucket selects the hold level.
  assign hold_gap = kept_t'(hold) - kept_t'(measured);
  assign below_hold = $signed(injected_kept) < $signed(hold_gap);

  // Leak the fast meter and the spend meter by a shift FAST_STEP shorter
  assign fast_kept = leak_kept(
      carrier_fast, carrier_fast >> fast_shift, fast_carry && carrier_fast != '0 && fast_mask[0]
  );
  assign fast_next = kept_t'(fast_kept[BUCKET_W-1:0]) + (BUCKET_W + 1)'(feed ? energy : '0);
  assign spend_kept = leak_kept(
      spend, spend >> fast_shift, spend_carry && spend != '0 && fast_mask[0]
  );
  assign spend_next = kept_t'(spend_kept[BUCKET_W-1:0]) + kept_t'(measured);

  // Sum the dropped bits of each meter into its remainder
  assign carrier_dropped = drop_sum(carrier_remainder, carrier_bucket[REMAINDER_W-1:0], leak_mask);
  assign injected_dropped = drop_sum(injected_remainder, injected_base[REMAINDER_W-1:0], leak_mask);
  assign fast_dropped = drop_sum(fast_remainder, carrier_fast[REMAINDER_W-1:0], fast_mask);
  assign spend_dropped = drop_sum(spend_remainder, spend[REMAINDER_W-1:0], fast_mask);

  // Add a quarter to the scaled fast meter, the quarter shifted from the meter itself
  assign fast_scaled = SCALED_FAST_W'(carrier_fast) << fast_step;
  assign fast_quarter = SCALED_FAST_W'(carrier_fast >> (5'(FAST_STEP) - fast_step));
  assign fast_margin = MARGIN_W'(fast_scaled) + MARGIN_W'(fast_quarter);

  // Compare the margin with the slow meter as the sign of one three-operand sum beside the adder,
  // so that the select waits for a single carry chain. The free low carry bit completes the
  // negation, so the sum is fast_margin - carrier_bucket, negative when the margin is below.
  assign compare_slow = ~(MARGIN_W + 1)'(carrier_bucket);
  assign compare_scaled = (MARGIN_W + 1)'(fast_scaled);
  assign compare_quarter = (MARGIN_W + 1)'(fast_quarter);
  assign margin_save_sum = compare_slow ^ compare_scaled ^ compare_quarter;
  assign margin_save_carry = (compare_slow[MARGIN_W-1:0] & compare_scaled[MARGIN_W-1:0])
                           | (compare_slow[MARGIN_W-1:0] & compare_quarter[MARGIN_W-1:0])
                           | (compare_scaled[MARGIN_W-1:0] & compare_quarter[MARGIN_W-1:0]);
  assign margin_slack = margin_save_sum + {margin_save_carry, 1'b1};
  assign margin_below = margin_slack[MARGIN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_bucket     <= '0;
      carrier_held       <= '0;
      injected_bucket    <= '0;
      carrier_fast       <= '0;
      lower              <= '0;
      spend              <= '0;
      carrier_remainder  <= '0;
      injected_remainder <= '0;
      fast_remainder     <= '0;
      spend_remainder    <= '0;
      carrier_carry      <= '0;
      injected_carry     <= '0;
      fast_carry         <= '0;
      spend_carry        <= '0;
      capped             <= '0;
    end else if (clear) begin
      carrier_bucket     <= '0;
      carrier_held       <= '0;
      injected_bucket    <= '0;
      carrier_fast       <= '0;
      lower              <= '0;
      spend              <= '0;
      carrier_remainder  <= '0;
      injected_remainder <= '0;
      fast_remainder     <= '0;
      spend_remainder    <= '0;
      carrier_carry      <= '0;
      injected_carry     <= '0;
      fast_carry         <= '0;
      spend_carry        <= '0;
      capped             <= '0;
    end else begin
      carrier_bucket <= carrier_next[BUCKET_W] ? BUCKET_MAX : carrier_next[BUCKET_W-1:0];
      carrier_held   <= carrier_bucket;
      if (below_hold) begin
        injected_bucket <= hold;
      end else begin
        injected_bucket <= injected_next[BUCKET_W] ? BUCKET_MAX : injected_next[BUCKET_W-1:0];
      end
      carrier_fast <= fast_next[BUCKET_W] ? BUCKET_MAX : fast_next[BUCKET_W-1:0];
      lower <= margin_below ? BUCKET_W'(fast_margin) : carrier_bucket;
      spend <= spend_next[BUCKET_W] ? BUCKET_MAX : spend_next[BUCKET_W-1:0];
      {carrier_carry, carrier_remainder} <= carrier_dropped;
      {injected_carry, injected_remainder} <= injected_dropped;
      {fast_carry, fast_remainder} <= fast_dropped;
      {spend_carry, spend_remainder} <= spend_dropped;

      // Cap the bucket's leak where the cap lies below the bucket and the bucket at most an eighth
      // above the allowance. The flag is a register, so that the compares stay off the bucket's
      // path, and the margin has its own register to keep these loads off the room tests.
      capped <= cap < injected_bucket && (BUCKET_W + 1)'(injected_bucket) <= allow_margin;
    end
  end

  // Form the scale share * budget^2
  always_ff @(posedge clk) begin
    budget_square <= budget * budget;
    share_held <= share;
    scale_partial[1] <= budget_square[2*HALF_W-1:HALF_W] * share_held;
    scale_partial[0] <= budget_square[HALF_W-1:0] * share_held;
    scale <= SCALE_W'(((49'(scale_partial[1]) << HALF_W) + 49'(scale_partial[0])) >> HALF_W);
  end

  // Multiply the held slow meter and the lower meter by the scale in 16-bit pieces, for the
  // allowance and the leak cap
  assign product_level = {lower, carrier_held};

  always_ff @(posedge clk) begin
    for (int unsigned level = 0; level < 2; level++) begin
      for (int unsigned row = 0; row < 3; row++) begin
        for (int unsigned column = 0; column < 2; column++) begin
          product_partial[level][row][column] <= product_level[level][HALF_W*row+:HALF_W]
              * scale[HALF_W*column+:HALF_W];
        end
      end
      product_low[level] <= (BUCKET_W + 2)'(product_partial[level][0][0])
                          + ((BUCKET_W + 2)'(product_partial[level][0][1]) << HALF_W)
                          + ((BUCKET_W + 2)'(product_partial[level][1][0]) << HALF_W);
      product_high[level] <= (BUCKET_W + 2)'(product_partial[level][1][1])
                           + (BUCKET_W + 2)'(product_partial[level][2][0])
                           + ((BUCKET_W + 2)'(product_partial[level][2][1]) << HALF_W);
    end
  end

  for (genvar level = 0; level < 2; level++) begin : g_product
    assign product_full[level] = product_t'(product_low[level])
                               + (product_t'(product_high[level]) << (2 * HALF_W));
  end

  // Save at most an eighth of the allowance, and no more than the spend meter once above the
  // quiet room
  assign room_quiet  = allow >> hold_shift;

  // Cap the spend meter first, because the quiet room never exceeds the cap, so the leak shift
  // only meets the last compare
  assign room_active = spend < (allow >> HOLD_SHIFT) ? spend : allow >> HOLD_SHIFT;

  // Leave at least one unit of room under the hold level, also where the saved room rounds to zero
  assign room_floor  = room == '0 ? bucket_t'(1) : room;

  assign allow_next  = scale_down(product_full[0]);
  assign allow_load  = settle != '0 ? '0 : allow_next;

  // Hold the allowance and the leak cap at zero until their pipeline holds values from after reset
  // or soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '1;
      allow  <= '0;
      allow_margin <= '0;
      cap    <= '0;
      room   <= '0;
      hold   <= '0;
    end else if (clear) begin
      settle <= '1;
      allow  <= '0;
      allow_margin <= '0;
      cap    <= '0;
      room   <= '0;
      hold   <= '0;
    end else begin
      settle <= settle << 1;
      allow  <= allow_load;
      if (settle != '0) begin
        allow_margin <= '0;
        cap <= '0;
      end else begin
        allow_margin <= (BUCKET_W + 1)'(allow_next) + (BUCKET_W + 1)'(allow_next >> HOLD_SHIFT);
        cap <= scale_down(product_full[1]);
      end
      room <= room_active > room_quiet ? room_active : room_quiet;
      hold <= allow > room_floor ? allow - room_floor : '0;
    end
  end

  // Predict the pulse energy |gamma|^2 * eps, the spill into each other carrier and this
  // carrier's half of each cross term
  always_ff @(posedge clk) begin
    gamma_square[0] <= GAMMA_SQUARE_W'(gamma.i * gamma.i);
    gamma_square[1] <= GAMMA_SQUARE_W'(gamma.q * gamma.q);
    magnitude <= MAGNITUDE_W'(gamma_square[0]) + MAGNITUDE_W'(gamma_square[1]);
    predict_partial[1] <= magnitude[MAGNITUDE_W-1:SPLIT] * pulse_energy;
    predict_partial[0] <= magnitude[SPLIT-1:0] * pulse_energy;
    predict <= PREDICT_W'(((58'(predict_partial[1]) << SPLIT) + 58'(predict_partial[0]))
                          >> EPSILON_FRAC);
    predict_held <= predict;
  end

  // Leave the own carrier's factors at zero so that its multipliers drop out
  always_comb begin
    for (int unsigned other = 0; other < NC; other++) begin
      spill_own_factor[other] = other == CARRIER ? '0 : spill_factor[other];
      cross_own_factor[other] = other == CARRIER ? '0 : cross_factor[other];
      cross_own_stale[other]  = other != CARRIER && cross_stale[other];
    end
  end

  // Form the cross term at the full scale of a stale entry beside the product, so that the late
  // stale mark only selects between the two
  assign cross_full[1] = (spill_partial_t'(magnitude[MAGNITUDE_W-1:SPLIT]) << SPILL_W)
                       - spill_partial_t'(magnitude[MAGNITUDE_W-1:SPLIT]);
  assign cross_full[0] = (spill_partial_t'(magnitude[SPLIT-1:0]) << SPILL_W)
                       - spill_partial_t'(magnitude[SPLIT-1:0]);

  // Form the other parts' spill into this carrier here, from their |gamma|^2, so that the path
  // from the other gates ends in a multiplier rather than in the adder trees below
  assign magnitude_out = magnitude;

  always_ff @(posedge clk) begin
    for (int unsigned other = 0; other < NC; other++) begin
      spill_partial[other][1] <= magnitude_in[other][MAGNITUDE_W-1:SPLIT] * spill_own_factor[other];
      spill_partial[other][0] <= magnitude_in[other][SPLIT-1:0] * spill_own_factor[other];
      cross_partial[other][1] <= cross_own_stale[other] ? cross_full[1]
          : magnitude[MAGNITUDE_W-1:SPLIT] * cross_own_factor[other];
      cross_partial[other][0] <= cross_own_stale[other] ? cross_full[0]
          : magnitude[SPLIT-1:0] * cross_own_factor[other];
      spill_value[other] <= !pulse_before[other] ? '0 : PREDICT_W'(((64'(spill_partial[other][1]) << SPLIT)
          + 64'(spill_partial[other][0])) >> EPSILON_FRAC);
      spill_weak[other] <= !(pulse_before[other] && weak_pair[other]) ? '0
          : PREDICT_W'(((64'(spill_partial[other][1]) << SPLIT)
                       + 64'(spill_partial[other][0])) >> EPSILON_FRAC);
      cross_own[other] <= !(pulse_before[other] && pulse_before[CARRIER]) ? '0
          : PREDICT_W'(((64'(cross_partial[other][1]) << SPLIT)
                       + 64'(cross_partial[other][0])) >> EPSILON_FRAC);
    end
  end

  // Count only the parts of the peak that carry a pulse, and this carrier's cross-term halves only
  // when both parts carry one. The flags come a clock ahead of the sums so that no mask sits in
  // front of their adders.
  always_comb begin
    for (int unsigned other = 0; other < NC; other++) begin
      spill_masked[other] = other != CARRIER ? spill_value[other] : '0;
      cross_masked[other] = cross_own[other];
    end
  end

  // Sum the bucket, the carried charge and the spill at every shift a clock ahead. Every term is
  // shifted on its own, as the rule rounds each of them down.
  always_ff @(posedge clk) begin
    for (int unsigned part = 0; part < TRIES; part++) begin
      own_sum[part] <= sum_t'(injected_bucket) + sum_t'(carried)
          + (sum_t'(predict) >> (2 * part))
          + (sum_t'(spill_masked[0]) >> (2 * part)) + (sum_t'(spill_masked[1]) >> (2 * part))
          + (sum_t'(spill_masked[2]) >> (2 * part)) + (sum_t'(spill_masked[3]) >> (2 * part))
          + (sum_t'(cross_masked[0]) >> (2 * part)) + (sum_t'(cross_masked[1]) >> (2 * part))
          + (sum_t'(cross_masked[2]) >> (2 * part)) + (sum_t'(cross_masked[3]) >> (2 * part));
      room_sum[part] <= sum_t'(injected_bucket) + sum_t'(carried)
          + (sum_t'(spill_masked[0]) >> (2 * part)) + (sum_t'(spill_masked[1]) >> (2 * part))
          + (sum_t'(spill_masked[2]) >> (2 * part)) + (sum_t'(spill_masked[3]) >> (2 * part))
          + (sum_t'(cross_masked[0]) >> (2 * part)) + (sum_t'(cross_masked[1]) >> (2 * part))
          + (sum_t'(cross_masked[2]) >> (2 * part)) + (sum_t'(cross_masked[3]) >> (2 * part));
      weak_sum[part] <= sum_t'(injected_bucket) + sum_t'(carried)
          + (sum_t'(spill_weak[0]) >> (2 * part)) + (sum_t'(spill_weak[1]) >> (2 * part))
          + (sum_t'(spill_weak[2]) >> (2 * part)) + (sum_t'(spill_weak[3]) >> (2 * part));
      spill_own[part] <= (sum_t'(spill_masked[0]) >> (2 * part))
          + (sum_t'(spill_masked[1]) >> (2 * part))
          + (sum_t'(spill_masked[2]) >> (2 * part)) + (sum_t'(spill_masked[3]) >> (2 * part))
          + (sum_t'(cross_masked[0]) >> (2 * part)) + (sum_t'(cross_masked[1]) >> (2 * part))
          + (sum_t'(cross_masked[2]) >> (2 * part)) + (sum_t'(cross_masked[3]) >> (2 * part));
      spill_take[part] <= (sum_t'(predict) >> (2 * part))
          + (sum_t'(spill_masked[0]) >> (2 * part)) + (sum_t'(spill_masked[1]) >> (2 * part))
          + (sum_t'(spill_masked[2]) >> (2 * part)) + (sum_t'(spill_masked[3]) >> (2 * part))
          + (sum_t'(cross_masked[0]) >> (2 * part)) + (sum_t'(cross_masked[1]) >> (2 * part))
          + (sum_t'(cross_masked[2]) >> (2 * part)) + (sum_t'(cross_masked[3]) >> (2 * part));
    end
  end

  // Reduce the carried charge and both charges to two operands in one carry-save row. The one of
  // the subtraction fills the free low carry bit.
  assign carry_plus = BUCKET_W'(carry_in);
  assign carry_minus = ~BUCKET_W'(carry_out);
  assign carry_save_sum = carried ^ carry_plus ^ carry_minus;
  assign carry_save_carry = (carried[BUCKET_W-2:0] & carry_plus[BUCKET_W-2:0])
                          | (carried[BUCKET_W-2:0] & carry_minus[BUCKET_W-2:0])
                          | (carry_plus[BUCKET_W-2:0] & carry_minus[BUCKET_W-2:0]);

  // Count the earlier stages' charges a clock ahead, since they reach the test through the sum above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried <= '0;
    end else if (clear) begin
      carried <= '0;
    end else begin
      carried <= carry_save_sum + {carry_save_carry, 1'b1};
    end
  end

  // Try the part at each shift against the allowance, and this carrier's room for the other parts
  // and for the weak parts alone. The headroom register holds the allowance less the energy in
  // flight, so each test is the sign of a two-operand difference on the loop through the stage's
  // decision. The stage decides the peak from these tests.
  for (genvar part = 0; part < TRIES; part++) begin : g_try
    assign own_slack[part] = headroom - slack_t'(own_sum[part]);
    assign room_slack[part] = headroom - slack_t'(room_sum[part]);
    assign weak_slack[part] = headroom - slack_t'(weak_sum[part]);
    assign fits[part] = !own_slack[part][SUM_W];
    assign room_fits[part] = !room_slack[part][SUM_W];
    assign weak_fits[part] = !weak_slack[part][SUM_W];
  end

  // Decode the peak's shift from the stage's thermometer code
  always_comb begin
    peak_shift = '0;
    for (int unsigned part = 1; part < TRIES; part++) begin
      if (peak_at_least[part]) begin
        peak_shift = PART_SHIFT_W'(part);
      end
    end
    for (int unsigned part = 0; part < TRIES; part++) begin
      peak_select[part] = (part == 0 || peak_at_least[part])
                       && (part == TRIES - 1 || !peak_at_least[part+1]);
    end
  end

  assign charge = predict_held >> (2 * peak_shift);

  // Register the admitted charge for the stage here, so that the peak's shift ends in a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= '0;
    end else if (clear) begin
      admitted <= '0;
    end else begin
      admitted <= admit ? charge : '0;
    end
  end

  // Hold each admitted prediction until the pulse has been measured
  assign retire_value = retire_valid[RETIRE_DELAY-1]
                      ? bank[retire_index[RETIRE_DELAY-1]][retire_bank[RETIRE_DELAY-1]] : '0;

  // Form every outcome of the headroom ahead of the decision, each as one sum, to keep it off the
  // adder path. The headroom follows the next allowance, gains what retires and loses what the
  // peak puts in flight. The other parts' spill of a peak with an admitted part stays in flight at
  // the peak's shift until the bucket holds what was admitted of it.
  assign headroom_keep = headroom + slack_t'(allow_load) - slack_t'(allow) + slack_t'(retire_value)
                       + slack_t'(pending_line[SPILL_PENDING-1]);

  for (genvar part = 0; part < TRIES; part++) begin : g_take
    assign headroom_spill[part] = headroom + slack_t'(allow_load) - slack_t'(allow)
        + slack_t'(retire_value) + slack_t'(pending_line[SPILL_PENDING-1])
        - slack_t'(spill_own[part]);
    assign headroom_take[part] = headroom + slack_t'(allow_load) - slack_t'(allow)
        + slack_t'(retire_value) + slack_t'(pending_line[SPILL_PENDING-1])
        - slack_t'(spill_take[part]);
  end

  // Select with the one-hot shift, which is a few gates behind the other gates' tests
  always_comb begin
    headroom_spill_pick = '0;
    headroom_take_pick = '0;
    pending = '0;
    for (int unsigned part = 0; part < TRIES; part++) begin
      headroom_spill_pick |= peak_select[part] ? headroom_spill[part] : '0;
      headroom_take_pick |= peak_select[part] ? headroom_take[part] : '0;
      pending |= peak_select[part] ? spill_own[part] : '0;
    end
  end

  // Write the bank a clock after the decision to keep its enables off the neighbours' test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write <= '0;
    end else begin
      bank_write <= admit;
    end
  end

  always_ff @(posedge clk) begin
    write_index <= decide_index;
    write_bank  <= bank_select[decide_index];
    write_value <= charge;
    if (bank_write) begin
      bank[write_index][write_bank] <= write_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom <= '0;
      bank_select <= '0;
      retire_valid <= '0;
      retire_index <= '0;
      retire_bank <= '0;
      pending_line <= '0;
    end else if (clear) begin
      headroom <= '0;
      bank_select <= '0;
      retire_valid <= '0;
      retire_index <= '0;
      retire_bank <= '0;
      pending_line <= '0;
    end else begin
      if (admit) begin
        headroom <= headroom_take_pick;
      end else if (peak_admit) begin
        headroom <= headroom_spill_pick;
      end else begin
        headroom <= headroom_keep;
      end
      if (admit) begin
        bank_select[decide_index] <= !bank_select[decide_index];
      end
      retire_valid <= {retire_valid[RETIRE_DELAY-2:0], admit};
      retire_index <= {retire_index[RETIRE_DELAY-2:0], decide_index};
      retire_bank  <= {retire_bank[RETIRE_DELAY-2:0], bank_select[decide_index]};
      pending_line <= {pending_line[SPILL_PENDING-2:0], peak_admit ? pending : '0};
    end
  end

  // Keep the other parts' spill and this carrier's cross-term halves until the decisions are known
  always_ff @(posedge clk) begin
    spill_held <= spill_masked;
    cross_held <= cross_own;
    spill_late <= spill_held;
    cross_late <= cross_held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_late <= '0;
      shift_late <= '0;
    end else begin
      admit_late <= clear ? '0 : admit_all;
      shift_late <= peak_shift;
    end
  end

  // Add up what the admitted parts put into this carrier, as one sum so that the terms meet in
  // a single adder tree
  always_comb begin
    for (int unsigned other = 0; other < NC; other++) begin
      spill_term[other] = other != CARRIER && admit_late[other]
                        ? RECEIVED_W'(spill_late[other] >> (2 * shift_late)) : '0;
      cross_term[other] = other != CARRIER && admit_late[other] && admit_late[CARRIER]
                        ? RECEIVED_W'(cross_late[other] >> (2 * shift_late)) : '0;
    end
  end

  assign spill_received = spill_term[0] + spill_term[1] + spill_term[2] + spill_term[3]
                        + cross_term[0] + cross_term[1] + cross_term[2] + cross_term[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_feed <= '0;
    end else if (clear) begin
      spill_feed <= '0;
    end else begin
      spill_feed <= spill_received[RECEIVED_W-1:CHARGE_W] != '0 ? '1 : CHARGE_W'(spill_received);
    end
  end

  assign spill_charge = spill_feed;

`ifndef SYNTHESIS
  slack_t in_flight;
  logic [MARGIN_W-1:0] margin_rule;
  bucket_t lower_rule;
  remainder_t leak_mask_before;
  remainder_t fast_mask_before;
  logic remainder_outside;
  logic meter_overdrawn;

  // Recover the energy in flight from the headroom
  assign in_flight = slack_t'(allow) - headroom;

  // Form the rule again from the scaled meter, apart from the carry-save compare
  assign margin_rule = MARGIN_W'(fast_scaled) + MARGIN_W'(fast_scaled >> 2);
  assign lower_rule = margin_rule < MARGIN_W'(carrier_bucket) ? BUCKET_W'(margin_rule)
                                                               : carrier_bucket;

  // Keep the masks of the clock before, which loaded the remainders
  always_ff @(posedge clk) begin
    leak_mask_before <= leak_mask;
    fast_mask_before <= fast_mask;
  end

  assign remainder_outside = ((carrier_remainder | injected_remainder) & ~leak_mask_before) != '0
                          || ((fast_remainder | spend_remainder) & ~fast_mask_before) != '0;
  assign meter_overdrawn = carrier_kept[BUCKET_W] || fast_kept[BUCKET_W] || spend_kept[BUCKET_W];

  initial begin
    assert (CFG.num_cpg == NUM_CPG);
    assert (CARRIER < NC);
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_flight < slack_t'(1) << FLIGHT_W)
  else $error("sdf_cfr_budget: in-flight energy negative or past its width");
  assert property (@(posedge clk) disable iff (!rst_n)
    in_flight >= slack_t'(retire_value) + slack_t'(pending_line[SPILL_PENDING-1]))
  else $error("sdf_cfr_budget: in-flight energy below its release");
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (BUCKET_W + 1)'(carried) + (BUCKET_W + 1)'(carry_in) >= (BUCKET_W + 1)'(carry_out))
  else $error("sdf_cfr_budget: carried charge released before it entered");
  assert property (@(posedge clk) disable iff (!rst_n)
    admit |-> own_sum[peak_shift] + sum_t'(in_flight) <= sum_t'(allow))
  else $error("sdf_cfr_budget: pulse admitted past the allowance at the peak's shift");
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> peak_admit)
  else $error("sdf_cfr_budget: part admitted outside an admitted peak");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(peak_select))
  else $error("sdf_cfr_budget: peak's shift not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> carrier_held == $past(
      carrier_bucket
  ))
  else $error("sdf_cfr_budget: held slow meter differs from the slow meter a clock earlier");
  assert property (@(posedge clk) disable iff (!rst_n) lower <= carrier_held)
  else $error("sdf_cfr_budget: lower meter above the held slow meter");
  assert property (@(posedge clk) disable iff (!rst_n) cap <= allow)
  else $error("sdf_cfr_budget: leak cap above the allowance");
  assert property (@(posedge clk) disable iff (!rst_n) fast_margin == margin_rule)
  else $error("sdf_cfr_budget: fast margin differs from the scaled meter plus its quarter");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> lower == $past(lower_rule))
  else $error("sdf_cfr_budget: lower meter not the least of the slow meter and the fast margin");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> injected_bucket >= $past(hold))
  else $error("sdf_cfr_budget: bucket below its hold level");
  assert property (@(posedge clk) disable iff (!rst_n) capped |-> injected_base == cap)
  else $error("sdf_cfr_budget: capped bucket leaks from a base other than the leak cap");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> !remainder_outside)
  else $error("sdf_cfr_budget: remainder at or above two to the leak shift");
  assert property (@(posedge clk) disable iff (!rst_n) !meter_overdrawn)
  else $error("sdf_cfr_budget: meter leaks more than it holds");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> room <= $past(
      allow
  ) >> HOLD_SHIFT)
  else $error("sdf_cfr_budget: saved room above an eighth of the allowance");
  assert property (@(posedge clk) disable iff (!rst_n)
    room_fits[0] |-> weak_fits[0] && room_fits == '1)
  else $error("sdf_cfr_budget: room test not monotonic in the shift");
  assert property (@(posedge clk) disable iff (!rst_n) (fits & ~room_fits) == '0)
  else $error("sdf_cfr_budget: own test passed where the room test failed");
`endif

endmodule
