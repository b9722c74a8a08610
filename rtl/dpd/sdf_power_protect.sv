// Power monitor and PA protection

module sdf_power_protect #(
    // The monitor has no build-time option, so the configuration goes unused
    /* verilator lint_off UNUSEDPARAM */
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  sdf_pkg::iq2_t                u,
    input  sdf_pkg::protect_cfg_t        cfg,
    input  logic                         trip_clear,
    output sdf_pkg::iq2_t                dac,
    output logic                         trip,
    output logic                         tripped,
    output logic                         gain_unity,
    output logic                  [31:0] mean_power,
    output logic                  [31:0] peak_power
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned LAST = PROTECT_LATENCY - 1;

  // Register stages, counted from the input register
  localparam int unsigned POWER_STAGE = 3;
  localparam int unsigned PAIR_STAGE = 4;
  localparam int unsigned WINDOW_STAGE = 5;
  localparam int unsigned SCALE_STAGE = 7;

  localparam int unsigned PAIR_W = POWER_W + 1;
  localparam int unsigned LOG2_W = $bits(cfg.window_log2);
  localparam int unsigned RAMP_W = RAMP_LEN_W + 2;
  localparam int unsigned SCALED_W = SAMPLE_W + GAIN_W + 1;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC_W;
  localparam logic signed [SCALED_W-1:0] ROUND_HALF = SCALED_W'(1) << (GAIN_FRAC_W - 1);

  typedef logic [POWER_W-1:0] power_t;
  typedef logic [POWER_SUM_W-1:0] power_sum_t;
  typedef logic signed [SCALED_W-1:0] product_t;
  typedef logic signed [2*SAMPLE_W-1:0] square_t;
  typedef logic signed [GAIN_W+1:0] ramp_t;

  // Input, delay line and live flags
  iq2_t [SCALE_STAGE:1] u_pipe;
  logic [LAST:1] live_q;

  // Power
  square_t [NS-1:0] square_i;
  square_t [NS-1:0] square_q;
  power_t [NS-1:0] power;
  logic [PAIR_W-1:0] pair_sum;
  power_t pair_max;
  logic peak_hit_pair;
  logic peak_hit_window;

  // Window
  logic [LOG2_W-1:0] window_log2;
  logic [LOG2_W-1:0] window_log2_q;
  logic [WINDOW_COUNT_W-1:0] window_count;
  logic [WINDOW_COUNT_W-1:0] window_last;
  logic window_first;
  power_sum_t window_sum;
  power_sum_t mean_threshold;
  logic mean_enable;
  power_t window_max;
  logic window_end;
  logic window_over;
  logic mean_hit;

  // Trip and ramp
  logic over_limit;
  logic take_trip;
  logic refuse_clear;
  logic [RAMP_W-1:0] ramp_sample;
  ramp_t ramp_gain;
  ramp_t ramp_less;
  logic ramp_done;
  logic [GAIN_W-1:0] step;
  logic [RAMP_LEN_W-1:0] step_ramp_len;
  logic [GAIN_W-1:0] trip_step;
  logic [RAMP_LEN_W-1:0] trip_ramp_len;
  logic [NS-1:0][GAIN_W-1:0] gain;
  ramp_t [NS-1:0] ramp_next;
  logic [NS-1:0] ramp_zero;
  product_t [NS-1:0] product_i;
  product_t [NS-1:0] product_q;

  // The gain never exceeds unity, so the bits above the sample are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  product_t [NS-1:0] rounded_i;
  product_t [NS-1:0] rounded_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the input and track which stages hold samples taken outside clear
  always_ff @(posedge clk) begin
    u_pipe[1] <= clear ? '0 : u;
    for (int unsigned stage = 2; stage <= SCALE_STAGE; stage++) begin
      u_pipe[stage] <= u_pipe[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (clear) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[LAST-1:1], 1'b1};
    end
  end

  // Square and sum
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      square_i[slot] <= u_pipe[1][slot].i * u_pipe[1][slot].i;
      square_q[slot] <= u_pipe[1][slot].q * u_pipe[1][slot].q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      power[slot] <= $unsigned(square_i[slot]) + $unsigned(square_q[slot]);
    end
  end

  // Combine the pair and check the peak limit
  always_ff @(posedge clk) begin
    pair_sum <= PAIR_W'(power[0]) + PAIR_W'(power[1]);
    pair_max <= (power[1] > power[0]) ? power[1] : power[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_hit_pair   <= 1'b0;
      peak_hit_window <= 1'b0;
    end else begin
      peak_hit_pair <= !clear && live_q[POWER_STAGE] && cfg.peak_limit != '0 &&
          (power[0] > cfg.peak_limit || power[1] > cfg.peak_limit);
      peak_hit_window <= !clear && peak_hit_pair;
    end
  end

  // Clamp the window to its range
  always_comb begin
    if (cfg.window_log2 < LOG2_W'(WINDOW_LOG2_MIN)) begin
      window_log2 = LOG2_W'(WINDOW_LOG2_MIN);
    end else if (cfg.window_log2 > LOG2_W'(WINDOW_LOG2_MAX)) begin
      window_log2 = LOG2_W'(WINDOW_LOG2_MAX);
    end else begin
      window_log2 = cfg.window_log2;
    end
  end

  // Accumulate the window, which starts with the first sample after reset or clear
  assign window_first = window_count == '0;
  assign window_last = window_first ?
      WINDOW_COUNT_W'((1 << (window_log2 - 1)) - 1) : WINDOW_COUNT_W'((1 << (window_log2_q - 1)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      window_log2_q <= LOG2_W'(WINDOW_LOG2_MIN);
      window_sum <= '0;
      window_max <= '0;
      window_end <= 1'b0;
      mean_threshold <= '0;
      mean_enable <= 1'b0;
    end else if (clear) begin
      window_count <= '0;
      window_log2_q <= LOG2_W'(WINDOW_LOG2_MIN);
      window_sum <= '0;
      window_max <= '0;
      window_end <= 1'b0;
      mean_threshold <= '0;
      mean_enable <= 1'b0;
    end else begin
      window_end <= 1'b0;
      if (live_q[PAIR_STAGE]) begin
        if (window_first) begin
          window_log2_q <= window_log2;
          mean_threshold <= POWER_SUM_W'(cfg.mean_limit) << window_log2;
          mean_enable <= cfg.mean_limit != '0;
          window_sum <= POWER_SUM_W'(pair_sum);
          window_max <= pair_max;
        end else begin
          window_sum <= window_sum + POWER_SUM_W'(pair_sum);
          window_max <= (pair_max > window_max) ? pair_max : window_max;
        end
        if (window_count == window_last) begin
          window_count <= '0;
          window_end   <= 1'b1;
        end else begin
          window_count <= window_count + 1'b1;
        end
      end
    end
  end

  // Hold the results of each finished window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_power  <= '0;
      peak_power  <= '0;
      window_over <= 1'b0;
    end else if (clear) begin
      mean_power  <= '0;
      peak_power  <= '0;
      window_over <= 1'b0;
    end else if (window_end) begin
      mean_power  <= POWER_W'(window_sum >> window_log2_q);
      peak_power  <= window_max;
      window_over <= mean_hit;
    end
  end

  // Trip on the running window sum or on one sample's power
  assign mean_hit = live_q[WINDOW_STAGE] && mean_enable && window_sum > mean_threshold;
  assign over_limit = peak_hit_window || mean_hit;
  assign take_trip = over_limit && !tripped;

  // Refuse a clear while the pair or the last finished window is still over the limit
  assign refuse_clear = tripped && trip_clear && (over_limit || window_over);

  sdf_protect_step u_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .ramp_len     (cfg.ramp_len),
      .step         (step),
      .step_ramp_len(step_ramp_len)
  );

  // Step the ramp on the length and step latched at the trip
  assign ramp_done = ramp_sample + 1'b1 >= RAMP_W'(trip_ramp_len);
  assign ramp_less = ramp_gain - (GAIN_W + 2)'({trip_step, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip <= 1'b0;
      tripped <= 1'b0;
      ramp_sample <= '0;
      ramp_gain <= '0;
      trip_step <= '0;
      trip_ramp_len <= '0;
    end else if (clear) begin
      trip <= 1'b0;
      tripped <= 1'b0;
      ramp_sample <= '0;
      ramp_gain <= '0;
      trip_step <= '0;
      trip_ramp_len <= '0;
    end else begin
      trip <= take_trip || refuse_clear;
      if (take_trip) begin
        tripped <= 1'b1;
        ramp_sample <= '0;
        ramp_gain <= (GAIN_W + 2)'(GAIN_ONE);
        trip_step <= step;
        trip_ramp_len <= step_ramp_len;
      end else if (refuse_clear) begin
        // A zero length ends the ramp, so the gain drops to zero and stays there
        ramp_sample <= '0;
        ramp_gain <= '0;
        trip_ramp_len <= '0;
      end else if (trip_clear) begin
        tripped <= 1'b0;
      end else if (tripped && !ramp_done) begin
        ramp_sample <= ramp_sample + RAMP_W'(2);
        ramp_gain   <= ramp_less[GAIN_W+1] ? '0 : ramp_less;
      end
    end
  end

  // Gain of both samples of the clock, sample k of the ramp at 1 - (k + 1) * step
  always_comb begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      ramp_next[slot] = ramp_gain - (GAIN_W + 2)'({trip_step, 1'b0} >> (NS - 1 - slot));
      ramp_zero[slot] = ramp_sample + RAMP_W'(slot + 1) >= RAMP_W'(trip_ramp_len) ||
          ramp_next[slot][GAIN_W+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NS; slot++) begin
        if (!tripped) begin
          gain[slot] <= GAIN_ONE;
        end else if (ramp_zero[slot]) begin
          gain[slot] <= '0;
        end else begin
          gain[slot] <= ramp_next[slot][GAIN_W-1:0];
        end
      end
    end
  end

  // Flag a gain at unity on both samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_unity <= 1'b0;
    end else begin
      gain_unity <= gain[0] == GAIN_ONE && gain[1] == GAIN_ONE;
    end
  end

  // Apply the gain
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      product_i[slot] <= u_pipe[SCALE_STAGE][slot].i * $signed({1'b0, gain[slot]});
      product_q[slot] <= u_pipe[SCALE_STAGE][slot].q * $signed({1'b0, gain[slot]});
    end
  end

  // Round and register the DAC output
  always_comb begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      rounded_i[slot] = product_i[slot] + ROUND_HALF;
      rounded_q[slot] = product_q[slot] + ROUND_HALF;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac <= '0;
    end else if (clear || !live_q[LAST]) begin
      dac <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NS; slot++) begin
        dac[slot].i <= rounded_i[slot][GAIN_FRAC_W+:SAMPLE_W];
        dac[slot].q <= rounded_q[slot][GAIN_FRAC_W+:SAMPLE_W];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (SCALE_STAGE == LAST - 1);
  end

  assert property (@(posedge clk) disable iff (!rst_n) trip |-> tripped)
  else $error("sdf_power_protect: trip without tripped");
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> dac == '0 && !tripped)
  else $error("sdf_power_protect: soft reset left output or trip");
  assert property (@(posedge clk) disable iff (!rst_n) tripped && !trip_clear && !clear |=> tripped)
  else $error("sdf_power_protect: trip released without trip_clear");
  assert property (@(posedge clk) disable iff (!rst_n) !tripped |=> gain[0] == GAIN_ONE && gain[1] == GAIN_ONE)
  else $error("sdf_power_protect: gain below unity without a trip");
  assert property (@(posedge clk) disable iff (!rst_n) gain[0] <= GAIN_ONE && gain[1] <= GAIN_ONE)
  else $error("sdf_power_protect: gain above unity");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tripped, 2
  ) && $past(
      tripped
  ) |-> gain[0] <= $past(
      gain[1]
  ) && gain[1] <= gain[0])
  else $error("sdf_power_protect: gain of a tripped branch rose before trip_clear");
  assert property (@(posedge clk) disable iff (!rst_n) refuse_clear |=> tripped)
  else $error("sdf_power_protect: clear taken while over the limit");
`endif

endmodule
