// Observation alignment

module sdf_align #(
    parameter sdf_pkg::cfg_t CFG        = sdf_pkg::CFG_DEFAULT,
    parameter type           start_t    = sdf_pkg::eng_start_t,
    parameter type           done_t     = sdf_pkg::eng_done_t,
    parameter type           settings_t = sdf_pkg::eng_cfg_t,
    parameter type           cap_req_t  = sdf_pkg::cap_rd_req_t,
    parameter type           cap_rsp_t  = sdf_pkg::cap_rd_rsp_t,
    parameter type           stream_t   = sdf_pkg::aligned_t,
    parameter type           result_t   = sdf_pkg::align_result_t
) (
    input  logic      clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that alignment uses are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_t    start,
    input  settings_t settings,
    /* verilator lint_on UNUSEDSIGNAL */
    output done_t     done,
    output cap_req_t  cap_req,
    input  cap_rsp_t  cap_rsp,
    input  logic      pass_request,
    output stream_t   stream,
    output result_t   result
);

  import sdf_pkg::*;

  localparam int unsigned LANES = ALIGN_LANES;
  localparam int unsigned PHASES = ALIGN_PHASES;
  localparam int unsigned TAPS = ALIGN_TAPS;
  localparam int unsigned LINE = LANES;
  localparam int unsigned INDEX_W = CAP_ADDR_W + 1;
  localparam int unsigned SIGNED_W = INDEX_W + 2;
  localparam int unsigned SEARCH_LAG_W = 9;
  localparam int unsigned BLOCK_W = 3;
  localparam int unsigned POWER_W = 49;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned COUNT_W = $clog2(LANES + 1);

  // First usable sample and the samples that fill the lines ahead of it
  localparam int unsigned FIRST_SAMPLE = 3;
  localparam int unsigned FRACTION_FILL = TAPS - 1;
  localparam int unsigned INTEGER_FILL = LINE - 1;
  localparam int unsigned ENVELOPE_BEFORE = 3;
  localparam int unsigned ENVELOPE_FILL = 7;
  localparam int unsigned SIDE_REACH = 7;
  localparam int unsigned HELD_WINDOW = 4;
  localparam int unsigned EIGHTHS_W = DELAY_W + 2;
  localparam int unsigned WINDOW = ALIGN_WINDOW;
  localparam int unsigned MIN_USABLE = 512;
  localparam int unsigned MAX_BLOCKS = 8;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [SIGNED_W-1:0] signed_index_t;
  typedef logic [SEARCH_LAG_W-1:0] lag_t;
  typedef logic signed [EIGHTHS_W-1:0] eighths_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CHECK,
    ST_LAUNCH,
    ST_PASS,
    ST_WALK,
    ST_GAIN,
    ST_PRIME,
    ST_SERVE
  } state_e;

  typedef enum logic [1:0] {
    MODE_ENVELOPE,
    MODE_INTEGER,
    MODE_FRACTION,
    MODE_SERVE
  } mode_e;

  state_e state;
  mode_e  mode;
  logic   idle;
  logic   accept;
  logic   flush;

  assign idle   = state == ST_IDLE || state == ST_SERVE;
  assign accept = start.start && idle;
  assign flush  = accept || (start.cancel && state != ST_IDLE);

  // Take the settings at start
  logic [LAG_FIRST_W-1:0] lag_first;
  logic [LAG_BLOCKS_W-1:0] lag_blocks;
  logic [QUALITY_W-1:0] quality;
  logic [BASIS_COUNT_W-1:0] basis_count;
  logic [CAP_ADDR_W:0] capture_words;
  logic buffer;
  logic held_valid;
  logic [HELD_EIGHTHS_W-1:0] held_eighths;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_first <= '0;
      lag_blocks <= '0;
      quality <= '0;
      basis_count <= '0;
      capture_words <= '0;
      buffer <= 1'b0;
      held_valid <= 1'b0;
      held_eighths <= '0;
    end else if (accept) begin
      lag_first <= settings.lag_first;
      lag_blocks <= settings.lag_blocks;
      quality <= settings.quality;
      basis_count <= settings.basis_count;
      capture_words <= start.capture_words;
      buffer <= start.buffer;
      held_valid <= settings.held_lag[start.branch].valid;
      held_eighths <= settings.held_lag[start.branch].eighths;
    end
  end

  // Size the windows
  lag_t lag_last;
  signed_index_t usable_signed;
  logic settings_bad;
  index_t usable;
  index_t window;

  assign lag_last = lag_t'(lag_first) + (lag_t'(lag_blocks) << 4) - 1'b1;
  assign usable_signed = signed_index_t'({capture_words, 1'b0}) - signed_index_t'(lag_last)
      - signed_index_t'(8);
  assign settings_bad = lag_blocks == '0 || 32'(lag_blocks) > MAX_BLOCKS
      || usable_signed < signed_index_t'(MIN_USABLE)
      || basis_count == '0 || 32'(basis_count) > CFG.max_basis
      || 32'({capture_words, 1'b0}) > CFG.max_capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable <= '0;
      window <= '0;
    end else if (state == ST_CHECK) begin
      usable <= index_t'(usable_signed);
      window <= (usable_signed > signed_index_t'(WINDOW)) ? index_t'(WINDOW) : index_t'(usable_signed);
    end
  end

  // Read the capture
  logic reader_start;
  logic reader_ready;
  logic pop;
  index_t reader_x_first;
  index_t reader_y_first;
  index_t reader_count;
  index_t line_count;
  iq_t reader_x;
  iq_t reader_y;
  logic [BLOCK_W-1:0] block;
  lag_t block_base;
  lag_t envelope_lag;
  lag_t search_lag;
  lag_t integer_base;
  lag_t best_lag;
  logic [PHASE_W-1:0] best_phase;

  assign block_base = lag_t'(lag_first) + (lag_t'(block) << 4);

  always_comb begin
    reader_x_first = index_t'(FIRST_SAMPLE);
    unique case (mode)
      MODE_ENVELOPE: begin
        reader_x_first = index_t'(FIRST_SAMPLE - ENVELOPE_BEFORE);
        reader_y_first = index_t'(FIRST_SAMPLE - ENVELOPE_BEFORE) + index_t'(block_base);
        line_count = window + index_t'(INTEGER_FILL);
        reader_count = line_count + index_t'(ENVELOPE_FILL);
      end
      MODE_INTEGER: begin
        reader_y_first = index_t'(FIRST_SAMPLE) + index_t'(integer_base);
        line_count = window + index_t'(INTEGER_FILL);
        reader_count = line_count;
      end
      MODE_FRACTION: begin
        reader_y_first = index_t'(best_lag);
        line_count = window + index_t'(FRACTION_FILL);
        reader_count = line_count;
      end
      default: begin
        reader_y_first = index_t'(best_lag);
        line_count = usable + index_t'(FRACTION_FILL);
        reader_count = line_count;
      end
    endcase
  end

  sdf_align_reader #(
      .req_t(cap_req_t),
      .rsp_t(cap_rsp_t)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (reader_start),
      .repeat_period(mode == MODE_SERVE),
      .buffer       (buffer),
      .x_first      (reader_x_first),
      .y_first      (reader_y_first),
      .count        (reader_count),
      .pop          (pop),
      .ready        (reader_ready),
      .x_sample     (reader_x),
      .y_sample     (reader_y),
      .cap_req      (cap_req),
      .cap_rsp      (cap_rsp)
  );

  // Feed the lanes, sum the energies and stream the error
  logic signed [LANES-1:0][ALIGN_ACC_W-1:0] sum_re;
  logic signed [LANES-1:0][ALIGN_ACC_W-1:0] sum_im;
  logic pass_end;
  logic [ALIGN_ACC_W-1:0] x_energy;
  logic [ALIGN_ACC_W-1:0] y_energy;
  logic primed;
  logic lane_clear;
  logic signed [INV_GAIN_W-1:0] inv_gain_i;
  logic signed [INV_GAIN_W-1:0] inv_gain_q;
  logic [INV_GAIN_SHIFT_W-1:0] inv_gain_shift;

  sdf_align_datapath #(
      .stream_t(stream_t)
  ) u_datapath (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .restart       (reader_start),
      .envelope      (mode == MODE_ENVELOPE),
      .lags          (mode == MODE_ENVELOPE || mode == MODE_INTEGER),
      .fraction      (mode == MODE_FRACTION),
      .serve         (mode == MODE_SERVE),
      .pass          (state == ST_PASS),
      .correct       (state == ST_PRIME || state == ST_SERVE),
      .line_count    (line_count),
      .reader_ready  (reader_ready),
      .reader_x      (reader_x),
      .reader_y      (reader_y),
      .pop           (pop),
      .lane_clear    (lane_clear),
      .sum_re        (sum_re),
      .sum_im        (sum_im),
      .pass_end      (pass_end),
      .x_energy      (x_energy),
      .y_energy      (y_energy),
      .phase         (best_phase),
      .inv_gain_i    (inv_gain_i),
      .inv_gain_q    (inv_gain_q),
      .inv_gain_shift(inv_gain_shift),
      .pass_request  (pass_request),
      .primed        (primed),
      .stream        (stream)
  );

  // Search the peak, lag by lag or phase by phase
  logic peak_finished;
  logic peak_power_valid;
  logic [$clog2(LANES)-1:0] peak_power_lane;
  logic [POWER_W-1:0] peak_power_value;
  logic [$clog2(LANES)-1:0] peak_lane;
  lag_t peak_index;
  logic [POWER_W-1:0] peak_power;
  logic signed [ALIGN_ACC_W-1:0] peak_re;
  logic signed [ALIGN_ACC_W-1:0] peak_im;
  logic [COUNT_W-1:0] peak_count;
  logic [$clog2(LANES)-1:0] peak_first;
  logic [$clog2(LANES)-1:0] peak_pick_low;
  logic [$clog2(LANES)-1:0] peak_pick_high;
  lag_t peak_base;
  lag_t side_low;
  lag_t side_high;

  // Walk De - 7 to De + 7 inside the integer pass, and pick D* within one lag of De or at Dh
  assign side_low  = (search_lag - integer_base > lag_t'(SIDE_REACH)) ? search_lag - lag_t'(SIDE_REACH)
      : integer_base;
  assign side_high = (integer_base + lag_t'(LANES - 1) - search_lag > lag_t'(SIDE_REACH))
      ? search_lag + lag_t'(SIDE_REACH) : integer_base + lag_t'(LANES - 1);

  always_comb begin
    unique case (mode)
      MODE_ENVELOPE: begin
        peak_count = COUNT_W'(LANES);
        peak_first = '0;
        peak_pick_low = '0;
        peak_pick_high = $bits(peak_pick_high)'(LANES - 1);
        peak_base = block_base;
      end
      MODE_INTEGER: begin
        peak_count = COUNT_W'(side_high - side_low + 1'b1);
        peak_first = $bits(peak_first)'(side_low - integer_base);
        peak_pick_low = $bits(peak_pick_low)'(search_lag - integer_base - lag_t'(!held_valid));
        peak_pick_high = $bits(peak_pick_high)'(search_lag - integer_base + lag_t'(!held_valid));
        peak_base = integer_base;
      end
      default: begin
        peak_count = COUNT_W'(PHASES);
        peak_first = '0;
        peak_pick_low = '0;
        peak_pick_high = $bits(peak_pick_high)'(PHASES - 1);
        peak_base = '0;
      end
    endcase
  end

  sdf_align_peak u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .load       (pass_end),
      .restart    (mode != MODE_ENVELOPE || block == '0),
      .envelope   (mode == MODE_ENVELOPE),
      .first      (peak_first),
      .count      (peak_count),
      .pick_low   (peak_pick_low),
      .pick_high  (peak_pick_high),
      .base       (peak_base),
      .sum_re     (sum_re),
      .sum_im     (sum_im),
      .finished   (peak_finished),
      .power_valid(peak_power_valid),
      .power_lane (peak_power_lane),
      .power_value(peak_power_value),
      .best_lane  (peak_lane),
      .best_index (peak_index),
      .best_power (peak_power),
      .best_re    (peak_re),
      .best_im    (peak_im)
  );

  // Look for a side peak next to D*
  logic side_ambiguous;

  sdf_align_side u_side (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .collect    (state == ST_WALK && mode == MODE_INTEGER),
      .power_valid(peak_power_valid),
      .power_lane (peak_power_lane),
      .power_value(peak_power_value),
      .check      (state == ST_WALK && mode == MODE_INTEGER && peak_finished),
      .best_lane  (peak_lane),
      .best_power (peak_power),
      .ambiguous  (side_ambiguous)
  );

  // Check the quality and form the inverse gain
  logic  gain_start;
  logic  gain_finished;
  logic  gain_quality_failed;
  logic  gain_refused;
  fp32_t inv_gain_re;
  fp32_t inv_gain_im;

  sdf_align_gain u_gain (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (gain_start),
      .peak_re       (peak_re),
      .peak_im       (peak_im),
      .x_energy      (x_energy),
      .y_energy      (y_energy),
      .peak_power    (peak_power),
      .quality       (quality),
      .finished      (gain_finished),
      .quality_failed(gain_quality_failed),
      .refused       (gain_refused),
      .inv_gain_re   (inv_gain_re),
      .inv_gain_im   (inv_gain_im),
      .inv_gain_i    (inv_gain_i),
      .inv_gain_q    (inv_gain_q),
      .inv_gain_shift(inv_gain_shift)
  );

  // Place the integer pass at De - 7 or Dh - 7, inside the range
  logic [SEARCH_LAG_W:0] held_wide;
  lag_t held_lag;
  lag_t integer_centre;
  lag_t integer_top;
  lag_t integer_start;
  logic held_outside;

  assign held_wide = (SEARCH_LAG_W + 1)'(({1'b0, held_eighths} + (HELD_EIGHTHS_W + 1)'(PHASES / 2)) >> 3);
  assign held_lag = held_wide[SEARCH_LAG_W-1:0];
  assign integer_centre = held_valid ? held_lag : peak_index;
  assign integer_top = lag_last - lag_t'(LANES - 1);
  assign integer_start = (integer_centre - lag_t'(lag_first) < lag_t'(SIDE_REACH)) ? lag_t'(lag_first)
      : (integer_centre - lag_t'(SIDE_REACH) < integer_top) ? integer_centre - lag_t'(SIDE_REACH)
      : integer_top;
  assign held_outside = held_wide <= (SEARCH_LAG_W + 1)'(lag_first) || held_wide >= {1'b0, lag_last};

  // Compare the delay found with the envelope lag, or with the held delay
  eighths_t envelope_offset;
  eighths_t offset_limit;
  logic envelope_far;
  logic envelope_far_held;

  assign envelope_offset = eighths_t'({best_lag, PHASE_W'(peak_index)}) - eighths_t'(PHASES / 2)
      - (held_valid ? eighths_t'(held_eighths) : eighths_t'({envelope_lag, 3'b000}));
  assign offset_limit = held_valid ? eighths_t'(HELD_WINDOW) : eighths_t'(PHASES);
  assign envelope_far = envelope_offset > offset_limit || envelope_offset < -offset_limit;

  // Sequence the passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      mode <= MODE_ENVELOPE;
      block <= '0;
      envelope_lag <= '0;
      search_lag <= '0;
      integer_base <= '0;
      best_lag <= '0;
      best_phase <= '0;
      envelope_far_held <= 1'b0;
      reader_start <= 1'b0;
      lane_clear <= 1'b0;
      gain_start <= 1'b0;
      done <= '0;
      result <= '0;
    end else begin
      reader_start <= 1'b0;
      lane_clear <= 1'b0;
      gain_start <= 1'b0;
      done <= '0;
      if (accept) begin
        state <= ST_CHECK;
        mode  <= MODE_ENVELOPE;
        block <= '0;
      end else if (flush) begin
        state <= ST_IDLE;
      end else begin
        unique case (state)
          ST_CHECK: begin
            if (settings_bad) begin
              state <= ST_IDLE;
              done.done <= 1'b1;
              done.outcome <= OUTCOME_BAD_SETTINGS;
              result <= '0;
            end else begin
              state <= ST_LAUNCH;
            end
          end
          ST_LAUNCH: begin
            state <= ST_PASS;
            reader_start <= 1'b1;
            lane_clear <= 1'b1;
          end
          ST_PASS: begin
            if (pass_end) begin
              if (mode == MODE_ENVELOPE && 32'(block) + 1 < 32'(lag_blocks)) begin
                state <= ST_LAUNCH;
                block <= block + 1'b1;
              end else begin
                state <= ST_WALK;
              end
            end
          end
          ST_WALK: begin
            if (peak_finished && mode != MODE_FRACTION) begin
              if (mode == MODE_ENVELOPE) begin
                envelope_lag <= peak_index;
                search_lag   <= integer_centre;
                integer_base <= integer_start;
              end else begin
                best_lag <= peak_index;
              end
              if (mode == MODE_ENVELOPE && held_valid && held_outside) begin
                state <= ST_IDLE;
                done.done <= 1'b1;
                done.outcome <= OUTCOME_ALIGN_EDGE;
                result <= '0;
                result.held <= 1'b1;
                result.envelope_lag <= peak_index;
                result.delay_eighths <= {held_lag, 3'b000};
              end else if ((mode != MODE_ENVELOPE || !held_valid)
                           && (peak_index == lag_t'(lag_first) || peak_index == lag_last)) begin
                state <= ST_IDLE;
                done.done <= 1'b1;
                done.outcome <= OUTCOME_ALIGN_EDGE;
                result <= '0;
                result.held <= held_valid;
                result.envelope_lag <= (mode == MODE_ENVELOPE) ? peak_index : envelope_lag;
                result.delay_eighths <= {peak_index, 3'b000};
              end else begin
                state <= ST_LAUNCH;
                mode  <= (mode == MODE_ENVELOPE) ? MODE_INTEGER : MODE_FRACTION;
              end
            end else if (peak_finished) begin
              best_phase <= PHASE_W'(peak_index);
              envelope_far_held <= envelope_far;
              state <= ST_GAIN;
              gain_start <= 1'b1;
            end
          end
          ST_GAIN: begin
            // Let a failed quality check win over an ambiguous delay, so that a diverging table still counts.
            if (gain_finished && !gain_quality_failed && (side_ambiguous && !held_valid || envelope_far_held))
            begin
              state <= ST_IDLE;
              done.done <= 1'b1;
              done.outcome <= OUTCOME_ALIGN_WEAK;
              result <= '0;
              result.delay_eighths <= {best_lag, best_phase} - DELAY_W'(PHASES / 2);
              result.ambiguous <= 1'b1;
              result.held <= held_valid;
              result.envelope_lag <= envelope_lag;
            end else if (gain_finished && gain_refused) begin
              state <= ST_IDLE;
              done.done <= 1'b1;
              done.outcome <= OUTCOME_ALIGN_WEAK;
              result.ambiguous <= 1'b0;
              result.held <= held_valid;
              result.envelope_lag <= envelope_lag;
              result.delay_eighths <= {best_lag, best_phase} - DELAY_W'(PHASES / 2);
              result.inv_gain_re <= inv_gain_re;
              result.inv_gain_im <= inv_gain_im;
              result.inv_gain_i <= '0;
              result.inv_gain_q <= '0;
              result.inv_gain_shift <= '0;
            end else if (gain_finished) begin
              state <= ST_PRIME;
              mode <= MODE_SERVE;
              reader_start <= 1'b1;
            end
          end
          ST_PRIME: begin
            // Report done once the first aligned sample waits at the output,
            // so that the first pass request is answered in one clock.
            if (primed) begin
              state <= ST_SERVE;
              done.done <= 1'b1;
              done.outcome <= OUTCOME_OK;
              result.ambiguous <= 1'b0;
              result.held <= held_valid;
              result.envelope_lag <= envelope_lag;
              result.delay_eighths <= {best_lag, best_phase} - DELAY_W'(PHASES / 2);
              result.inv_gain_re <= inv_gain_re;
              result.inv_gain_im <= inv_gain_im;
              result.inv_gain_i <= inv_gain_i;
              result.inv_gain_q <= inv_gain_q;
              result.inv_gain_shift <= inv_gain_shift;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // Count the clocks from a pass request to its first sample
  int request_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_wait <= 0;
    end else if (flush || stream.first) begin
      request_wait <= 0;
    end else if (pass_request || request_wait != 0) begin
      request_wait <= request_wait + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req.valid |-> {1'b0, cap_req.ref_addr} < capture_words
      && {1'b0, cap_req.obs_addr} < capture_words)
  else $error("sdf_align: capture read at or beyond N / 2");
  assert property (@(posedge clk) disable iff (!rst_n) start.start |-> idle)
  else $error("sdf_align: start while busy");
  assert property (@(posedge clk) disable iff (!rst_n) pass_request |-> state == ST_SERVE)
  else $error("sdf_align: pass request outside the aligned stream");
  assert property (@(posedge clk) disable iff (!rst_n) stream.valid && !stream.last && !flush
      |=> stream.valid)
  else $error("sdf_align: gap in the aligned stream");
  assert property (@(posedge clk) disable iff (!rst_n) request_wait <= 16)
  else $error("sdf_align: first sample more than 16 clocks after the pass request");
  assert property (@(posedge clk) disable iff (!rst_n) pass_request |-> !stream.valid)
  else $error("sdf_align: first sample in the clock of its pass request");
  assert property (@(posedge clk) disable iff (!rst_n) done.done |=> !done.done)
  else $error("sdf_align: done held for two clocks");
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> state == ST_PASS)
  else $error("sdf_align: pass ended outside a pass");
`endif

endmodule
