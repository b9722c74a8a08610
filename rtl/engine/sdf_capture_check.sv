// Capture checks

module sdf_capture_check (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic              clear,
    // Capture length and hold are used by the buffer control
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::cap_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              valid,
    input  logic              last,
    input  sdf_pkg::iq2_t     ref_word,
    input  sdf_pkg::iq2_t     obs_word,
    input  logic              obs_bad,
    input  logic              gain_bad,
    output logic              finish,
    output sdf_pkg::outcome_e outcome
);

  import sdf_pkg::*;

  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned WORD_ENERGY_W = SQUARE_W + 2;
  localparam int unsigned ENERGY_SUM_W = 46;
  localparam int unsigned LEVEL_W = SAMPLE_W + 1;
  localparam int unsigned PARTS = 2 * SAMPLES_PER_CLK;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [WORD_ENERGY_W-1:0] word_energy_t;
  typedef logic [ENERGY_SUM_W-1:0] energy_sum_t;
  typedef logic signed [LEVEL_W-1:0] level_t;

  function automatic square_t square(sample_t value);
    logic signed [SQUARE_W-1:0] product;
    product = value * value;
    return product;
  endfunction

  // Take the settings at start
  level_t clip_high;
  level_t clip_low;
  logic [CLIP_COUNT_W-1:0] clip_limit;
  word_energy_t ref_step;
  word_energy_t obs_step;

  always_ff @(posedge clk) begin
    if (load) begin
      clip_high  <= level_t'({1'b0, cfg.clip_level});
      clip_low   <= -level_t'({1'b0, cfg.clip_level});
      clip_limit <= cfg.clip_limit;
      ref_step   <= word_energy_t'({cfg.ref_floor, 1'b0});
      obs_step   <= word_energy_t'({cfg.obs_floor, 1'b0});
    end
  end

  // Split both words into their parts
  sample_t [PARTS-1:0] ref_parts;
  sample_t [PARTS-1:0] obs_parts;

  for (genvar sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin : g_parts
    assign ref_parts[2*sample]   = ref_word[sample].i;
    assign ref_parts[2*sample+1] = ref_word[sample].q;
    assign obs_parts[2*sample]   = obs_word[sample].i;
    assign obs_parts[2*sample+1] = obs_word[sample].q;
  end

  // Square every part and flag clipped observation samples
  logic square_valid;
  logic square_last;
  logic square_obs_bad;
  logic square_gain_bad;
  square_t [PARTS-1:0] ref_squares;
  square_t [PARTS-1:0] obs_squares;
  logic [SAMPLES_PER_CLK-1:0] clipped;
  logic [PARTS-1:0] part_clipped;

  for (genvar part = 0; part < PARTS; part++) begin : g_clip
    assign part_clipped[part] = level_t'(obs_parts[part]) >= clip_high ||
        level_t'(obs_parts[part]) <= clip_low;
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      ref_squares[part] <= square(ref_parts[part]);
      obs_squares[part] <= square(obs_parts[part]);
    end
    for (int sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      clipped[sample] <= part_clipped[2*sample] || part_clipped[2*sample+1];
    end
    square_last <= last;
    square_obs_bad <= obs_bad;
    square_gain_bad <= gain_bad;
  end

  // Add the four squares of each stream
  logic word_valid;
  logic word_last;
  logic word_obs_bad;
  logic word_gain_bad;
  word_energy_t ref_energy;
  word_energy_t obs_energy;
  logic [1:0] word_clips;

  always_ff @(posedge clk) begin
    ref_energy <= (word_energy_t'(ref_squares[0]) + word_energy_t'(ref_squares[1])) +
        (word_energy_t'(ref_squares[2]) + word_energy_t'(ref_squares[3]));
    obs_energy <= (word_energy_t'(obs_squares[0]) + word_energy_t'(obs_squares[1])) +
        (word_energy_t'(obs_squares[2]) + word_energy_t'(obs_squares[3]));
    word_clips <= 2'(clipped[0]) + 2'(clipped[1]);
    word_last <= square_last;
    word_obs_bad <= square_obs_bad;
    word_gain_bad <= square_gain_bad;
  end

  // Accumulate the energies, their floors and the clip count
  logic sum_last;
  logic obs_invalid;
  logic gain_changed;
  energy_sum_t ref_sum;
  energy_sum_t obs_sum;
  energy_sum_t ref_floor_sum;
  energy_sum_t obs_floor_sum;
  logic [CLIP_COUNT_W-1:0] clip_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      word_valid <= 1'b0;
      sum_last <= 1'b0;
    end else if (clear) begin
      square_valid <= 1'b0;
      word_valid <= 1'b0;
      sum_last <= 1'b0;
    end else begin
      square_valid <= valid;
      word_valid <= square_valid;
      sum_last <= word_valid && word_last;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      obs_invalid <= 1'b0;
      gain_changed <= 1'b0;
      ref_sum <= '0;
      obs_sum <= '0;
      ref_floor_sum <= '0;
      obs_floor_sum <= '0;
      clip_count <= '0;
    end else if (word_valid) begin
      obs_invalid <= obs_invalid || word_obs_bad;
      gain_changed <= gain_changed || word_gain_bad;
      ref_sum <= ref_sum + ENERGY_SUM_W'(ref_energy);
      obs_sum <= obs_sum + ENERGY_SUM_W'(obs_energy);
      ref_floor_sum <= ref_floor_sum + ENERGY_SUM_W'(ref_step);
      obs_floor_sum <= obs_floor_sum + ENERGY_SUM_W'(obs_step);
      clip_count <= clip_count + CLIP_COUNT_W'(word_clips);
    end
  end

  // Pick the outcome by precedence
  always_comb begin
    if (obs_invalid) begin
      outcome = OUTCOME_OBS_INVALID;
    end else if (gain_changed) begin
      outcome = OUTCOME_GAIN_CHANGED;
    end else if (clip_count > clip_limit) begin
      outcome = OUTCOME_CLIPPED;
    end else if (ref_sum < ref_floor_sum || obs_sum < obs_floor_sum) begin
      outcome = OUTCOME_LOW_POWER;
    end else begin
      outcome = OUTCOME_OK;
    end
  end

  assign finish = sum_last;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !square_valid && !word_valid && !sum_last)
  else $error("sdf_capture_check: new capture loaded over a running one");
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> clip_count < CLIP_COUNT_W'(MAX_CAPTURE_LIMIT + 1))
  else $error("sdf_capture_check: clip count beyond the longest capture");
`endif

endmodule
