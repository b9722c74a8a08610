// DPD actuator

module sdf_dpd_actuator #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            clear,
    input  sdf_pkg::iq2_t                                   x,
    input  sdf_pkg::dpd_term_cfg_t [sdf_pkg::DPD_TERMS-1:0] term_cfg,
    output sdf_pkg::lut_rd_req_t                            lut_req,
    input  sdf_pkg::lut_rd_rsp_t                            lut_rsp,
    output sdf_pkg::iq2_t                                   u,
    output logic                                            saturation
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned NT = DPD_TERMS;
  localparam int unsigned LAST = ACTUATOR_LATENCY - 1;

  // Samples of the current clock and the three before it, newest first
  localparam int unsigned HISTORY = NS + MEM_DEPTH - 1;

  localparam int unsigned RADICAND_W = 2 * SAMPLE_W;
  localparam int unsigned OUT_SHIFT = LUT_FRAC_W;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (OUT_SHIFT - 1);
  localparam logic signed [SUM_W-OUT_SHIFT-1:0] OUT_MAX = (SUM_W - OUT_SHIFT)'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [SUM_W-OUT_SHIFT-1:0] OUT_MIN = -(SUM_W - OUT_SHIFT)'(2 ** (SAMPLE_W - 1));

  typedef logic signed [RADICAND_W-1:0] square_t;
  typedef logic [AMP_CLAMP_W-1:0] amp_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Input, delay line and live flags
  iq2_t [LAST:1] x_pipe;
  logic [LAST:1] live_q;

  // Amplitude
  square_t [NS-1:0] square_i;
  square_t [NS-1:0] square_q;
  logic [NS-1:0][RADICAND_W-1:0] power;
  logic [NS-1:0][AMP_W-1:0] amplitude;
  logic [NS-1:0][AMP_W-1:0] amplitude_prev;
  logic [AMP_W-1:0] amplitude_prev2;
  amp_t [HISTORY-1:0] amp_history;

  // LUT addressing
  lut_index_t [NS-1:0][NT-1:0] index_q;
  frac_t [NS-1:0][NT-1:0] frac_req;
  frac_t [STAGE_RSP:STAGE_REQ+1][NS-1:0][NT-1:0] frac_q;
  logic [STAGE_GAIN-1:STAGE_REQ][NT-1:0][LAG_W-1:0] mem_lag_q;
  iq_t [HISTORY-1:0] x_history;
  iq_t [NS-1:0][NT-1:0] x_term;
  logic [LAST:STAGE_RSP+1] bypass_q;

  // Term outputs and adder tree
  term_t [NS-1:0][NT-1:0] term_i;
  term_t [NS-1:0][NT-1:0] term_q;
  sum_t [NS-1:0][2:0] partial_i;
  sum_t [NS-1:0][2:0] partial_q;
  sum_t [NS-1:0] total_i;
  sum_t [NS-1:0] total_q;
  iq2_t result;
  logic [NS-1:0][1:0] clipped;

  // Take the input and track which stages hold samples taken outside clear
  always_ff @(posedge clk) begin
    x_pipe[1] <= clear ? '0 : x;
    for (int unsigned stage = 2; stage <= LAST; stage++) begin
      x_pipe[stage] <= x_pipe[stage-1];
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
      square_i[slot] <= x_pipe[1][slot].i * x_pipe[1][slot].i;
      square_q[slot] <= x_pipe[1][slot].q * x_pipe[1][slot].q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      power[slot] <= $unsigned(square_i[slot]) + $unsigned(square_q[slot]);
    end
  end

  for (genvar slot = 0; slot < NS; slot++) begin : g_sqrt
    sdf_dpd_sqrt #(
        .IN_W           (RADICAND_W),
        .STEPS_PER_STAGE(2)
    ) u_sqrt (
        .clk     (clk),
        .radicand(power[slot]),
        .root    (amplitude[slot])
    );
  end

  // Keep the amplitudes of the previous two clocks
  always_ff @(posedge clk) begin
    amplitude_prev  <= amplitude;
    amplitude_prev2 <= amplitude_prev[NS-1];
  end

  // Clamp to the table range and zero the samples taken in clear
  function automatic amp_t clamp_amplitude(logic [AMP_W-1:0] value, logic live);
    if (!live) begin
      return '0;
    end
    return value[AMP_W-1] ? '1 : value[AMP_CLAMP_W-1:0];
  endfunction

  always_comb begin
    amp_history[0] = clamp_amplitude(amplitude[1], live_q[STAGE_AMP]);
    amp_history[1] = clamp_amplitude(amplitude[0], live_q[STAGE_AMP]);
    amp_history[2] = clamp_amplitude(amplitude_prev[1], live_q[STAGE_AMP+1]);
    amp_history[3] = clamp_amplitude(amplitude_prev[0], live_q[STAGE_AMP+1]);
    amp_history[4] = clamp_amplitude(amplitude_prev2, live_q[STAGE_AMP+2]);
  end

  // Pick each term's envelope sample and split it into index and fraction
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      for (int unsigned term = 0; term < NT; term++) begin
        amp_t env;
        env = amp_history[NS-1-slot+int'(term_cfg[term].env_lag)];
        index_q[slot][term]  <= env[AMP_CLAMP_W-1-:LUT_ADDR_W];
        frac_req[slot][term] <= env[FRAC_W-1:0];
      end
    end
  end

  always_comb begin
    lut_req.index = index_q;
  end

  // Carry the memory lags and fractions to their stages
  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < NT; term++) begin
      mem_lag_q[STAGE_REQ][term] <= term_cfg[term].mem_lag;
    end
    for (int unsigned stage = STAGE_REQ + 1; stage < STAGE_GAIN; stage++) begin
      mem_lag_q[stage] <= mem_lag_q[stage-1];
    end
    frac_q[STAGE_REQ+1] <= frac_req;
    for (int unsigned stage = STAGE_REQ + 2; stage <= STAGE_RSP; stage++) begin
      frac_q[stage] <= frac_q[stage-1];
    end
  end

  // Pick each term's delayed sample
  always_comb begin
    x_history[0] = live_q[STAGE_GAIN-1] ? x_pipe[STAGE_GAIN-1][1] : '0;
    x_history[1] = live_q[STAGE_GAIN-1] ? x_pipe[STAGE_GAIN-1][0] : '0;
    x_history[2] = live_q[STAGE_GAIN] ? x_pipe[STAGE_GAIN][1] : '0;
    x_history[3] = live_q[STAGE_GAIN] ? x_pipe[STAGE_GAIN][0] : '0;
    x_history[4] = live_q[STAGE_GAIN+1] ? x_pipe[STAGE_GAIN+1][1] : '0;
    for (int unsigned slot = 0; slot < NS; slot++) begin
      for (int unsigned term = 0; term < NT; term++) begin
        x_term[slot][term] = x_history[NS-1-slot+int'(mem_lag_q[STAGE_GAIN-1][term])];
      end
    end
  end

  // Interpolate and multiply, one unit per sample and term
  for (genvar slot = 0; slot < NS; slot++) begin : g_slot
    for (genvar term = 0; term < NT; term++) begin : g_term
      sdf_dpd_term u_term (
          .clk       (clk),
          .entry_low (lut_rsp.entry[slot][term][0]),
          .entry_high(lut_rsp.entry[slot][term][1]),
          .fraction  (frac_q[STAGE_RSP][slot][term]),
          .sample    (x_term[slot][term]),
          .term_i    (term_i[slot][term]),
          .term_q    (term_q[slot][term])
      );
    end
  end

  // Carry the bypass flag of the response
  always_ff @(posedge clk) begin
    bypass_q[STAGE_RSP+1] <= lut_rsp.bypass;
    for (int unsigned stage = STAGE_RSP + 2; stage <= LAST; stage++) begin
      bypass_q[stage] <= bypass_q[stage-1];
    end
  end

  // Sum groups of four terms
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      for (int unsigned group = 0; group < 3; group++) begin
        partial_i[slot][group] <=
            (SUM_W'(term_i[slot][4*group]) + SUM_W'(term_i[slot][4*group+1])) +
            (SUM_W'(term_i[slot][4*group+2]) + SUM_W'(term_i[slot][4*group+3]));
        partial_q[slot][group] <=
            (SUM_W'(term_q[slot][4*group]) + SUM_W'(term_q[slot][4*group+1])) +
            (SUM_W'(term_q[slot][4*group+2]) + SUM_W'(term_q[slot][4*group+3]));
      end
    end
  end

  // Sum the groups with the rounding half
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      total_i[slot] <= (partial_i[slot][0] + partial_i[slot][1]) + (partial_i[slot][2] + ROUND_HALF);
      total_q[slot] <= (partial_q[slot][0] + partial_q[slot][1]) + (partial_q[slot][2] + ROUND_HALF);
    end
  end

  // Scale, saturate and select the bypass
  function automatic logic [SAMPLE_W:0] saturate(logic signed [SUM_W-OUT_SHIFT-1:0] scaled);
    if (scaled > OUT_MAX) begin
      return {1'b1, OUT_MAX[SAMPLE_W-1:0]};
    end
    if (scaled < OUT_MIN) begin
      return {1'b1, OUT_MIN[SAMPLE_W-1:0]};
    end
    return {1'b0, scaled[SAMPLE_W-1:0]};
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      {clipped[slot][0], result[slot].i} = saturate(total_i[slot][SUM_W-1:OUT_SHIFT]);
      {clipped[slot][1], result[slot].q} = saturate(total_q[slot][SUM_W-1:OUT_SHIFT]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u <= '0;
      saturation <= 1'b0;
    end else if (clear || !live_q[LAST]) begin
      u <= '0;
      saturation <= 1'b0;
    end else if (bypass_q[LAST]) begin
      u <= x_pipe[LAST];
      saturation <= 1'b0;
    end else begin
      u <= result;
      saturation <= |clipped;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.dpd_terms == NT);
    assert (CFG.mem_depth == MEM_DEPTH);
    assert (CFG.lut_entries == LUT_ENTRIES);
    assert (NT == 12);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lut_rsp.bypass, lut_rsp.bank}))
  else $error("sdf_dpd_actuator: unknown bank in LUT response");
  assert property (@(posedge clk) disable iff (!rst_n) !live_q[LAST] |=> u == '0)
  else $error("sdf_dpd_actuator: output not flushed");
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> u == '0 && !saturation)
  else $error("sdf_dpd_actuator: output not zero after clear");
`endif

endmodule
