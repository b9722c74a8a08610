// CFR error-vector budget gate of one carrier

module sdf_cfr_budget #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned INDEX_W = sdf_cfr_stage_pkg::CPG_INDEX_W
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               clear,
    input  logic                         [                                4:0] leak_shift,
    input  logic                         [                               15:0] budget,
    input  logic                         [     sdf_cfr_stage_pkg::SHARE_W-1:0] share,
    input  logic                         [                               15:0] pulse_energy,
    input  sdf_cfr_stage_pkg::total_iq_t [       sdf_pkg::SAMPLES_PER_CLK-1:0] total,
    input  logic                                                               feed,
    input  sdf_pkg::energy_t                                                   energy,
    input  sdf_pkg::cancel_iq_t                                                gamma,
    input  logic                                                               decide,
    input  logic                         [                        INDEX_W-1:0] decide_index,
    input  logic                         [   sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_in,
    input  logic                         [   sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_out,
    output logic                                                               admit,
    output logic                                                               refuse,
    output logic                         [sdf_cfr_stage_pkg::PART_SHIFT_W-1:0] part_shift,
    output logic                         [   sdf_cfr_stage_pkg::PREDICT_W-1:0] admitted
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned HALF_W = 16;
  localparam int unsigned SQUARE_W = 2 * TOTAL_W - 1;
  localparam int unsigned GAMMA_SQUARE_W = 2 * GAMMA_W - 1;
  localparam int unsigned SPLIT = MAGNITUDE_W / 2;
  localparam int unsigned PARTIAL_W = SPLIT + 16;
  localparam int unsigned ALLOW_FULL_W = BUCKET_W + SCALE_W + 2;
  localparam int unsigned SCALED_FAST_W = BUCKET_W + FAST_STEP;
  localparam int unsigned SETTLE_CLOCKS = 2;
  localparam logic [BUCKET_W-1:0] BUCKET_MAX = '1;
  localparam logic [4:0] HOLD_LEAK = 5'(HOLD_SHIFT + HOLD_CLOCKS_SHIFT);

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [PREDICT_W-1:0] predict_t;
  typedef logic [2*HALF_W-1:0] partial_t;

  logic [SAMPLES_PER_CLK-1:0][1:0][SQUARE_W-1:0] square;
  logic [MEASURE_W-1:0] measured;
  bucket_t carrier_bucket;
  bucket_t injected_bucket;
  bucket_t carrier_kept;
  bucket_t injected_kept;
  logic [BUCKET_W:0] carrier_next;
  logic [BUCKET_W:0] injected_next;
  logic [MEASURE_W-1:0] injected_feed;
  logic [BUCKET_W:0] hold_gap;
  logic below_hold;

  logic [4:0] fast_shift;
  logic [4:0] fast_step;
  bucket_t carrier_fast;
  bucket_t fast_kept;
  logic [BUCKET_W:0] fast_next;
  logic [SCALED_FAST_W-1:0] fast_scaled;
  bucket_t lower;
  bucket_t hold;
  logic [4:0] hold_shift;
  logic [SETTLE_CLOCKS-1:0] settle;

  logic [2*HALF_W-1:0] budget_square;
  logic [SHARE_W-1:0] share_held;
  logic [1:0][2*HALF_W:0] scale_partial;
  logic [SCALE_W-1:0] scale;
  partial_t [2:0][1:0] allow_partial;
  logic [BUCKET_W+1:0] allow_low;
  logic [BUCKET_W+1:0] allow_high;
  logic [ALLOW_FULL_W-1:0] allow_full;
  bucket_t allow;

  logic [1:0][GAMMA_SQUARE_W-1:0] gamma_square;
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [1:0][PARTIAL_W-1:0] predict_partial;
  predict_t predict;
  predict_t predict_held;
  logic [PART_TRIES-1:0][BUCKET_W+1:0] measured_plus_predict;
  bucket_t carried;
  bucket_t in_flight;
  logic [PART_TRIES-1:0][BUCKET_W+1:0] demand;
  logic [PART_TRIES-1:0] fits;
  predict_t charge;

  predict_t [NUM_CPG-1:0][1:0] bank;
  logic [NUM_CPG-1:0] bank_select;
  logic [RETIRE_DELAY-1:0] retire_valid;
  logic [RETIRE_DELAY-1:0][INDEX_W-1:0] retire_index;
  logic [RETIRE_DELAY-1:0] retire_bank;
  predict_t retire_value;
  bucket_t flight_keep;
  bucket_t [PART_TRIES-1:0] flight_take;

  // Measure the cancellation energy
  always_ff @(posedge clk) begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      square[sample][0] <= SQUARE_W'(total[sample].i * total[sample].i);
      square[sample][1] <= SQUARE_W'(total[sample].q * total[sample].q);
    end
    measured <= MEASURE_W'(square[0][0]) + MEASURE_W'(square[0][1])
              + MEASURE_W'(square[1][0]) + MEASURE_W'(square[1][1]);
  end

  // Leak both buckets at the same rate
  assign carrier_kept = carrier_bucket - (carrier_bucket >> leak_shift);
  assign injected_kept = injected_bucket - (injected_bucket >> leak_shift);
  assign injected_feed = feed ? measured : '0;
  assign carrier_next = (BUCKET_W + 1)'(carrier_kept) + (BUCKET_W + 1)'(feed ? energy : '0);
  assign injected_next = (BUCKET_W + 1)'(injected_kept) + (BUCKET_W + 1)'(injected_feed);

  // Compare with the hold level beside the sum to keep the compare off the adder
  assign hold_gap = (BUCKET_W + 1)'(hold) - (BUCKET_W + 1)'(injected_feed);
  assign below_hold = !hold_gap[BUCKET_W] && (BUCKET_W + 1)'(injected_kept) < hold_gap;

  // Leak the fast meter by a shift FAST_STEP shorter
  assign fast_shift = leak_shift >= 5'(FAST_STEP) ? leak_shift - 5'(FAST_STEP) : '0;
  assign fast_step = leak_shift - fast_shift;
  assign fast_kept = carrier_fast - (carrier_fast >> fast_shift);
  assign fast_next = (BUCKET_W + 1)'(fast_kept) + (BUCKET_W + 1)'(feed ? energy : '0);
  assign fast_scaled = SCALED_FAST_W'(carrier_fast) << fast_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_bucket  <= '0;
      injected_bucket <= '0;
      carrier_fast    <= '0;
      lower           <= '0;
    end else if (clear) begin
      carrier_bucket  <= '0;
      injected_bucket <= '0;
      carrier_fast    <= '0;
      lower           <= '0;
    end else begin
      carrier_bucket <= carrier_next[BUCKET_W] ? BUCKET_MAX : carrier_next[BUCKET_W-1:0];
      if (below_hold) begin
        injected_bucket <= hold;
      end else begin
        injected_bucket <= injected_next[BUCKET_W] ? BUCKET_MAX : injected_next[BUCKET_W-1:0];
      end
      carrier_fast <= fast_next[BUCKET_W] ? BUCKET_MAX : fast_next[BUCKET_W-1:0];
      lower <= fast_scaled < SCALED_FAST_W'(carrier_bucket) ? BUCKET_W'(fast_scaled)
                                                             : carrier_bucket;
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

  // Multiply the carrier bucket by the scale in 16-bit pieces
  always_ff @(posedge clk) begin
    for (int unsigned row = 0; row < 3; row++) begin
      for (int unsigned column = 0; column < 2; column++) begin
        allow_partial[row][column] <= lower[HALF_W*row+:HALF_W] * scale[HALF_W*column+:HALF_W];
      end
    end
    allow_low <= (BUCKET_W + 2)'(allow_partial[0][0])
               + ((BUCKET_W + 2)'(allow_partial[0][1]) << HALF_W)
               + ((BUCKET_W + 2)'(allow_partial[1][0]) << HALF_W);
    allow_high <= (BUCKET_W + 2)'(allow_partial[1][1])
                + (BUCKET_W + 2)'(allow_partial[2][0])
                + ((BUCKET_W + 2)'(allow_partial[2][1]) << HALF_W);
  end

  assign allow_full = ALLOW_FULL_W'(allow_low) + (ALLOW_FULL_W'(allow_high) << (2 * HALF_W));

  // Keep at most an eighth of the allowance and at most 2^HOLD_CLOCKS_SHIFT clocks of budget
  assign hold_shift = leak_shift > HOLD_LEAK ? leak_shift - 5'(HOLD_CLOCKS_SHIFT) : 5'(HOLD_SHIFT);

  // Hold the allowance at zero until its pipeline holds values from after reset or soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '1;
      allow  <= '0;
      hold   <= '0;
    end else if (clear) begin
      settle <= '1;
      allow  <= '0;
      hold   <= '0;
    end else begin
      settle <= settle << 1;
      if (settle != '0) begin
        allow <= '0;
      end else if ((allow_full >> SCALE_FRAC) > ALLOW_FULL_W'(BUCKET_MAX)) begin
        allow <= BUCKET_MAX;
      end else begin
        allow <= BUCKET_W'(allow_full >> SCALE_FRAC);
      end
      hold <= allow - (allow >> hold_shift);
    end
  end

  // Predict the pulse energy |gamma|^2 * eps
  always_ff @(posedge clk) begin
    gamma_square[0] <= GAMMA_SQUARE_W'(gamma.i * gamma.i);
    gamma_square[1] <= GAMMA_SQUARE_W'(gamma.q * gamma.q);
    magnitude <= MAGNITUDE_W'(gamma_square[0]) + MAGNITUDE_W'(gamma_square[1]);
    predict_partial[1] <= magnitude[MAGNITUDE_W-1:SPLIT] * pulse_energy;
    predict_partial[0] <= magnitude[SPLIT-1:0] * pulse_energy;
    predict <= PREDICT_W'(((58'(predict_partial[1]) << SPLIT) + 58'(predict_partial[0]))
                          >> EPSILON_FRAC);
    predict_held <= predict;
    for (int unsigned part = 0; part < PART_TRIES; part++) begin
      measured_plus_predict[part] <= (BUCKET_W + 2)'(injected_bucket)
                                   + (BUCKET_W + 2)'(predict >> (2 * part))
                                   + (BUCKET_W + 2)'(carried);
    end
  end

  // Count the earlier stages' charges a clock ahead, since they reach the test through the sum above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried <= '0;
    end else if (clear) begin
      carried <= '0;
    end else begin
      carried <= carried + BUCKET_W'(carry_in) - BUCKET_W'(carry_out);
    end
  end

  // Try the full part and each smaller fraction against the allowance
  for (genvar part = 0; part < PART_TRIES; part++) begin : g_try
    assign demand[part] = measured_plus_predict[part] + (BUCKET_W + 2)'(in_flight);
    assign fits[part]   = demand[part] <= (BUCKET_W + 2)'(allow);
  end

  // Pick the largest fraction that fits
  always_comb begin
    part_shift = '0;
    for (int part = PART_TRIES - 1; part >= 0; part--) begin
      if (fits[part]) begin
        part_shift = PART_SHIFT_W'(part);
      end
    end
  end

  assign admit = decide && fits != '0;
  assign refuse = decide && !fits[0];
  assign charge = predict_held >> (2 * part_shift);
  assign admitted = admit ? charge : '0;

  // Hold each admitted prediction until the pulse has been measured
  assign retire_value = retire_valid[RETIRE_DELAY-1]
                      ? bank[retire_index[RETIRE_DELAY-1]][retire_bank[RETIRE_DELAY-1]] : '0;

  // Form every outcome ahead of the decision to keep it off the adder path
  assign flight_keep = in_flight - BUCKET_W'(retire_value);

  for (genvar part = 0; part < PART_TRIES; part++) begin : g_take
    assign flight_take[part] = flight_keep + BUCKET_W'(predict_held >> (2 * part));
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      bank[decide_index][bank_select[decide_index]] <= charge;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      bank_select <= '0;
      retire_valid <= '0;
      retire_index <= '0;
      retire_bank <= '0;
    end else if (clear) begin
      in_flight <= '0;
      bank_select <= '0;
      retire_valid <= '0;
      retire_index <= '0;
      retire_bank <= '0;
    end else begin
      in_flight <= admit ? flight_take[part_shift] : flight_keep;
      if (admit) begin
        bank_select[decide_index] <= !bank_select[decide_index];
      end
      retire_valid <= {retire_valid[RETIRE_DELAY-2:0], admit};
      retire_index <= {retire_index[RETIRE_DELAY-2:0], decide_index};
      retire_bank  <= {retire_bank[RETIRE_DELAY-2:0], bank_select[decide_index]};
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cpg == NUM_CPG);
  end

  assert property (@(posedge clk) disable iff (!rst_n) admit && refuse |-> part_shift != '0)
  else $error("sdf_cfr_budget: full part counted as refused");
  assert property (@(posedge clk) disable iff (!rst_n) in_flight >= BUCKET_W'(retire_value))
  else $error("sdf_cfr_budget: in-flight energy below its release");
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (BUCKET_W + 1)'(carried) + (BUCKET_W + 1)'(carry_in) >= (BUCKET_W + 1)'(carry_out))
  else $error("sdf_cfr_budget: carried charge released before it entered");
  assert property (@(posedge clk) disable iff (!rst_n)
    admit |-> demand[part_shift] <= (BUCKET_W + 2)'(allow))
  else $error("sdf_cfr_budget: pulse admitted past the allowance");
  assert property (@(posedge clk) disable iff (!rst_n) admit && part_shift != '0 |-> refuse)
  else $error("sdf_cfr_budget: fraction admitted without a refusal");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> lower <= $past(carrier_bucket))
  else $error("sdf_cfr_budget: lower meter above the slow meter");
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> injected_bucket >= $past(hold))
  else $error("sdf_cfr_budget: bucket below its hold level");
`endif

endmodule
