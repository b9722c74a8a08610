// CFR stage widths and timing

package sdf_cfr_stage_pkg;

  import sdf_pkg::*;

  // Arithmetic widths
  localparam int unsigned GAMMA_W = CANCEL_W;
  localparam int unsigned WEIGHT_FRAC = 15;
  localparam int unsigned SINCOS_FRAC = 15;
  localparam int unsigned PULSE_FRAC = 14;
  localparam int unsigned PRODUCT_W = GAMMA_W + PULSE_W;
  localparam int unsigned QUAD_SUM_W = PRODUCT_W + 2;
  localparam int unsigned TOTAL_W = CANCEL_W + 1;
  localparam int unsigned MEASURE_W = 2 * TOTAL_W + 1;
  localparam int unsigned MAGNITUDE_W = 2 * GAMMA_W;
  localparam int unsigned EPSILON_FRAC = 10;
  localparam int unsigned PREDICT_W = CHARGE_W;
  localparam int unsigned BUCKET_W = 48;
  localparam int unsigned FLIGHT_W = BUCKET_W + 2;
  localparam int unsigned FEED_W = CHARGE_W + 2;
  localparam int unsigned SCALE_W = 32;
  localparam int unsigned SCALE_FRAC = 30;
  localparam int unsigned SHARE_W = 17;
  localparam int unsigned FULL_SHARE = 65536;
  localparam int unsigned UPCONVERT_W = 24;

  // Fast meter and spend meter leak 2^FAST_STEP times faster. A carrier saves at most an eighth
  // of its allowance. A quiet one saves 2^QUIET_CLOCKS_SHIFT clocks of budget, more as the leak
  // grows while its shift stays at QUIET_SHIFT_CAP, and 2^LONG_CLOCKS_SHIFT clocks beyond.
  localparam int unsigned FAST_STEP = 2;
  localparam int unsigned HOLD_SHIFT = 3;
  localparam int unsigned QUIET_CLOCKS_SHIFT = 5;
  localparam int unsigned QUIET_SHIFT_CAP = 6;
  localparam int unsigned LONG_CLOCKS_SHIFT = 8;

  // Budget gate tries the full part and a half, a quarter and an eighth
  localparam int unsigned PART_TRIES = 4;
  localparam int unsigned PART_SHIFT_W = $clog2(PART_TRIES);

  // A pair whose spill and cross bound add up to less than a quarter is weak
  localparam int unsigned WEAK_PAIR_LIMIT = 256;

  // Pulse span in clocks and generator hold after a grant
  localparam int unsigned SPAN_CLOCKS = PULSE_SPAN / SAMPLES_PER_CLK;
  localparam int unsigned HOLD_CLOCKS = SPAN_CLOCKS - 1;
  localparam int unsigned COUNT_W = $clog2(SPAN_CLOCKS + 1);
  localparam int unsigned CPG_INDEX_W = $clog2(NUM_CPG);

  // Pipeline depths in clocks: peak record to grant, record to gamma, gamma
  // to the budget decision, and grant to the release of its predicted energy
  localparam int unsigned GRANT_DELAY = 12;
  localparam int unsigned GAMMA_LATENCY = 7;
  localparam int unsigned PREDICT_LATENCY = 5;
  localparam int unsigned RETIRE_DELAY = 42;

  // Spill of a peak: pending in flight for SPILL_PENDING clocks, fed SPILL_FEED_DELAY clocks after
  // the grant into the measured energy, which reaches the bucket a clock later
  localparam int unsigned SPILL_PENDING = 4;
  localparam int unsigned SPILL_FEED_DELAY = 2;

  // Taps of the earlier stages' charge, one clock ahead of its entry into and release from the
  // in-flight energy, because the gate adds it a clock early. The charge enters a whole pulse span
  // before the grant of a peak on the same sample, so that every later peak whose pulse overlaps
  // the earlier pulse is decided with it, and leaves once the earlier pulse has been measured.
  localparam int unsigned TAP_CARRY = sdf_cfr_pkg::PEAK_LATENCY + GRANT_DELAY - SPAN_CLOCKS - 2;
  localparam int unsigned CARRY_HOLD = RETIRE_DELAY + SPAN_CLOCKS + 1;

  // Taps of the main path, in clocks after the stage input
  localparam int unsigned TAP_PEAK = sdf_cfr_pkg::PEAK_LATENCY;
  localparam int unsigned CPG_LATENCY = 4;
  localparam int unsigned SUM_LATENCY = 2;
  localparam int unsigned TAP_CANCEL = TAP_PEAK + GRANT_DELAY + CPG_LATENCY + SUM_LATENCY
                                      + SPAN_CLOCKS / 2;
  localparam int unsigned OUTPUT_LATENCY = 4;
  localparam int unsigned STAGE_LATENCY = TAP_CANCEL + OUTPUT_LATENCY;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] q;
    logic signed [PRODUCT_W-1:0] i;
  } product_iq_t;

  typedef product_iq_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] cpg_product_t;

  typedef struct packed {
    logic signed [TOTAL_W-1:0] q;
    logic signed [TOTAL_W-1:0] i;
  } total_iq_t;

  typedef struct packed {
    logic signed [UPCONVERT_W-1:0] q;
    logic signed [UPCONVERT_W-1:0] i;
  } upconvert_iq_t;

  // Saturate a wide signed value to the cancellation width
  function automatic logic signed [CANCEL_W-1:0] saturate_cancel(input logic signed [63:0] value);
    if (value > 64'(2 ** (CANCEL_W - 1) - 1)) begin
      return CANCEL_W'(2 ** (CANCEL_W - 1) - 1);
    end else if (value < -64'(2 ** (CANCEL_W - 1))) begin
      return CANCEL_W'(-(2 ** (CANCEL_W - 1)));
    end
    return CANCEL_W'(value);
  endfunction

  // Shift a coefficient toward zero, so its energy falls by at least 4 ** shift
  function automatic logic signed [CANCEL_W-1:0] shift_toward_zero(
      input logic signed [CANCEL_W-1:0] value, input logic [PART_SHIFT_W-1:0] shift);
    logic signed [CANCEL_W:0] biased;
    biased = (CANCEL_W + 1)'(value);
    if (value < 0) begin
      biased = biased + (CANCEL_W + 1)'((1 << shift) - 1);
    end
    return CANCEL_W'(biased >>> shift);
  endfunction

  // Tell whether a coefficient is at most one LSB in both components
  function automatic logic faint(input cancel_iq_t value);
    logic [CANCEL_W-1:0] real_part;
    logic [CANCEL_W-1:0] imaginary_part;
    real_part = value.i;
    imaginary_part = value.q;
    return (real_part[CANCEL_W-1:1] == '0 || real_part == '1)
        && (imaginary_part[CANCEL_W-1:1] == '0 || imaginary_part == '1);
  endfunction

  // Add two charges, saturating at the charge width
  function automatic charge_t saturate_charge(input charge_t first, input charge_t second);
    logic [CHARGE_W:0] sum;
    sum = (CHARGE_W + 1)'(first) + (CHARGE_W + 1)'(second);
    return sum[CHARGE_W] ? '1 : sum[CHARGE_W-1:0];
  endfunction

  // Saturate a wide signed value to the sample width
  function automatic logic signed [SAMPLE_W-1:0] saturate_sample(input logic signed [63:0] value);
    if (value > 64'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end else if (value < -64'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(value);
  endfunction

endpackage
