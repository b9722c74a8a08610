// Engine registers

module sdf_ctrl_engine #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     access,
    input  logic                                                     write,
    input  logic                                                     branch_block,
    input  logic                      [                      NB-1:0] branch_select,
    input  sdf_ctrl_pkg::eng_word_t                                  word,
    input  logic                      [         sdf_pkg::DATA_W-1:0] wdata,
    input  logic                      [    sdf_ctrl_pkg::STRB_W-1:0] strb,
    output logic                      [         sdf_pkg::DATA_W-1:0] rdata,
    output logic                                                     error,
    output sdf_pkg::eng_cfg_t                                        eng_cfg,
    output sdf_pkg::sched_cfg_t                                      sched_cfg,
    output sdf_pkg::cap_cfg_t                                        cap_cfg,
    output logic                      [sdf_ctrl_pkg::CAP_PAGE_W+1:0] cap_page,
    output logic                      [                      NB-1:0] build_request,
    input  sdf_pkg::cap_ctrl_t                                       sequencer_cap_ctrl,
    output sdf_pkg::cap_ctrl_t                                       cap_ctrl,
    input  sdf_pkg::cap_stat_t                                       cap_stat,
    input  sdf_pkg::eng_slot_stat_t                                  slot_stat,
    input  sdf_pkg::eng_branch_stat_t [                      NB-1:0] readback,
    input  sdf_pkg::coef_state_t      [                      NB-1:0] coef_state,
    input  logic                      [                      NB-1:0] engine_own,
    input  logic                      [                      NB-1:0] swap_busy,
    // Only the outcome record acts on the held delay
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::eng_branch_evt_t  [                      NB-1:0] eng_branch_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [                      NB-1:0] slot_ok,
    input  sdf_pkg::eng_slot_end_t    [                      NB-1:0] slot_end,
    input  logic                      [                      NB-1:0] slot_copy
);

  import sdf_pkg::*;
  import sdf_ctrl_pkg::*;

  localparam logic [CAP_LEN_W-1:0] CAP_LEN_RESET = CAP_LEN_W'(CFG.max_capture);

  localparam logic [BASIS_COUNT_W-1:0] BASIS_COUNT_RESET = BASIS_COUNT_W'(CFG.max_basis);

  basis_term_t [MAX_BASIS_LIMIT-1:0] basis;
  logic [BASIS_COUNT_W-1:0] basis_count;
  logic [LAG_FIRST_W-1:0] lag_first;
  logic [LAG_BLOCKS_W-1:0] lag_blocks;
  logic [QUALITY_W-1:0] quality;
  logic [FLOOR_LOG2_W-1:0] diag_floor_log2;
  fp32_t lambda;
  fp32_t mu;
  fp32_t pivot_fraction;
  fp32_t step_limit;
  fp32_t error_ratio;
  cfp32_t gain_target;
  logic [SLOT_LEN_W-1:0] slot_len;
  logic [SETTLE_W-1:0] settle;
  logic [BOUND_W-1:0] bound;
  logic [CAP_LEN_W-1:0] capture_length;
  logic [SAMPLE_W-1:0] clip_level;
  logic [CLIP_COUNT_W-1:0] clip_limit;
  logic [CAP_FLOOR_W-1:0] ref_floor;
  logic [CAP_FLOOR_W-1:0] obs_floor;
  logic hold;
  logic [NB-1:0] enable;
  logic [NB-1:0][WEIGHT_W-1:0] weight;
  logic [CAP_ADDR_W:0] capture_words;
  held_lag_t [NB-1:0] held_lag;
  logic [NB-1:0] held_probe;
  logic [NB-1:0] held_probed;
  logic [NB-1:0] held_written;

  // The coefficient state comes live from coef_state, so the readback's copy stays unread
  /* verilator lint_off UNUSEDSIGNAL */
  eng_branch_stat_t selected_readback;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_state_t selected_coef;
  logic selected_owned;
  logic selected_swap_busy;
  logic selected_enable;
  logic [WEIGHT_W-1:0] selected_weight;
  held_lag_t selected_lag;
  logic selected_probe;
  logic selected_probed;

  logic [DATA_W-1:0] read_word;
  logic [DATA_W-1:0] merged;
  logic mapped;
  logic basis_word;
  logic [BASIS_INDEX_W-1:0] basis_index;
  logic settings_write;
  logic branch_write;
  logic build_write;
  logic build_error;
  logic [1:0] held;
  logic [1:0] free_pending;
  logic [1:0] free_issued;
  logic free_issue;
  logic free_buffer;

  // Pick the addressed branch
  always_comb begin
    selected_readback = '0;
    selected_coef = '0;
    selected_owned = 1'b0;
    selected_swap_busy = 1'b0;
    selected_enable = 1'b0;
    selected_weight = '0;
    selected_lag = '0;
    selected_probe = 1'b0;
    selected_probed = 1'b0;
    for (int unsigned index = 0; index < NB; index++) begin
      if (branch_select[index]) begin
        selected_readback = readback[index];
        selected_coef = coef_state[index];
        selected_owned = engine_own[index];
        selected_swap_busy = swap_busy[index];
        selected_enable = enable[index];
        selected_weight = weight[index];
        selected_lag = held_lag[index];
        selected_probe = held_probe[index];
        selected_probed = held_probed[index];
      end
    end
  end

  assign basis_word = !branch_block && word >= ENG_BASIS && word < ENG_BASIS + eng_word_t'(CFG.max_basis);
  assign basis_index = BASIS_INDEX_W'(word - ENG_BASIS);

  // Read every engine register
  always_comb begin
    read_word = '0;
    mapped = 1'b1;
    if (branch_block) begin
      unique case (word)
        ENG_BR_CMD: ;
        ENG_BR_STATUS: begin
          read_word[0] = selected_coef.coef_valid;
          read_word[1] = selected_coef.previous_valid;
          read_word[2] = selected_coef.compare_pending;
          read_word[3] = selected_readback.build_busy;
          read_word[4] = selected_coef.current_half;
        end
        ENG_BR_OUTCOME: begin
          read_word[3:0] = selected_readback.outcome;
          read_word[CLAMP_COUNT_W+3:4] = selected_readback.clamped;
          read_word[31:16] = selected_readback.outcome_count;
        end
        ENG_BR_DELAY: begin
          read_word[DELAY_W-1:0] = selected_readback.align.delay_eighths;
          read_word[16+:ENVELOPE_LAG_W] = selected_readback.align.envelope_lag;
          read_word[30] = selected_readback.align.held;
          read_word[31] = selected_readback.align.ambiguous;
        end
        ENG_BR_INV_GAIN_RE: read_word = selected_readback.align.inv_gain_re;
        ENG_BR_INV_GAIN_IM: read_word = selected_readback.align.inv_gain_im;
        ENG_BR_X_ENERGY_LO: read_word = selected_readback.x_energy[31:0];
        ENG_BR_X_ENERGY_HI:
        read_word[ENERGY_ACC_W-33:0] = selected_readback.x_energy[ENERGY_ACC_W-1:32];
        ENG_BR_E_ENERGY_LO: read_word = selected_readback.e_energy[31:0];
        ENG_BR_E_ENERGY_HI:
        read_word[ENERGY_ACC_W-33:0] = selected_readback.e_energy[ENERGY_ACC_W-1:32];
        ENG_BR_NERR: read_word = selected_readback.normalized_error;
        ENG_BR_NERR_REF: read_word = selected_coef.error_ref;
        ENG_BR_CTRL: begin
          read_word[0]   = selected_enable;
          read_word[7:4] = selected_weight;
        end
        ENG_BR_LAG: begin
          read_word[HELD_EIGHTHS_W-1:0] = selected_lag.eighths;
          read_word[16] = selected_lag.valid;
          read_word[17] = selected_probe;
          read_word[18] = selected_probed;
        end
        default: mapped = 1'b0;
      endcase
    end else if (basis_word) begin
      read_word[TERM_INDEX_W-1:0] = basis[basis_index].term;
      read_word[4+:BASIS_POWER_W] = basis[basis_index].power;
    end else begin
      unique case (word)
        ENG_BASIS_COUNT: read_word[BASIS_COUNT_W-1:0] = basis_count;
        ENG_LAG: begin
          read_word[7:0]  = lag_first;
          read_word[11:8] = lag_blocks;
        end
        ENG_QUALITY: read_word[QUALITY_W-1:0] = quality;
        ENG_DIAG_FLOOR: read_word[FLOOR_LOG2_W-1:0] = diag_floor_log2;
        ENG_LAMBDA: read_word = lambda;
        ENG_MU: read_word = mu;
        ENG_PIVOT: read_word = pivot_fraction;
        ENG_STEP_LIMIT: read_word = step_limit;
        ENG_ERR_RATIO: read_word = error_ratio;
        ENG_GAIN_RE: read_word = gain_target.re;
        ENG_GAIN_IM: read_word = gain_target.im;
        ENG_SLOT_LEN: read_word[SLOT_LEN_W-1:0] = slot_len;
        ENG_SETTLE: read_word[SETTLE_W-1:0] = settle;
        ENG_BOUND: read_word[BOUND_W-1:0] = bound;
        ENG_CAP_LEN: read_word[CAP_LEN_W-1:0] = capture_length;
        ENG_CLIP: begin
          read_word[15:0]  = clip_level;
          read_word[31:16] = clip_limit;
        end
        ENG_REF_FLOOR: read_word = ref_floor;
        ENG_OBS_FLOOR: read_word = obs_floor;
        ENG_CAP_HOLD: read_word[0] = hold;
        ENG_CAP_PAGE: read_word[CAP_PAGE_W+1:0] = cap_page;
        ENG_CAP_CMD: ;
        ENG_CAP_STATUS: begin
          read_word[2:0]   = cap_stat.state[0];
          read_word[6:4]   = cap_stat.state[1];
          read_word[9:8]   = cap_stat.branch[0];
          read_word[13:12] = cap_stat.branch[1];
        end
        ENG_SLOT_STATUS: begin
          read_word[0] = slot_stat.busy;
          read_word[4+:BRANCH_INDEX_W] = slot_stat.branch;
          read_word[31:16] = slot_stat.slot_count;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Merge the strobed bytes into the addressed register
  assign merged = merge_bytes(read_word, wdata, strb);

  // Refuse a build that cannot start
  assign build_write = access && write && branch_block && word == ENG_BR_CMD && strb[0] && wdata[0];
  assign build_error = build_write && (selected_owned || !selected_coef.coef_valid ||
      selected_readback.build_busy || selected_swap_busy);

  assign settings_write = access && write && mapped && !branch_block;
  assign branch_write = access && write && mapped && branch_block;

  // Write the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < MAX_BASIS_LIMIT; index++) begin
        basis[index] <= index < CFG.max_basis ? basis_reset(index) : '0;
      end
      basis_count <= BASIS_COUNT_RESET;
      lag_first <= LAG_FIRST_RESET;
      lag_blocks <= LAG_BLOCKS_RESET;
      quality <= QUALITY_RESET;
      diag_floor_log2 <= DIAG_FLOOR_RESET;
      lambda <= LAMBDA_RESET;
      mu <= MU_RESET;
      pivot_fraction <= PIVOT_RESET;
      step_limit <= STEP_LIMIT_RESET;
      error_ratio <= ERR_RATIO_RESET;
      gain_target.re <= GAIN_RE_RESET;
      gain_target.im <= GAIN_IM_RESET;
      slot_len <= SLOT_LEN_RESET;
      settle <= SETTLE_RESET;
      bound <= BOUND_RESET;
      capture_length <= CAP_LEN_RESET;
      clip_level <= CLIP_LEVEL_RESET;
      clip_limit <= CLIP_LIMIT_RESET;
      ref_floor <= FLOOR_RESET;
      obs_floor <= FLOOR_RESET;
      hold <= 1'b0;
      cap_page <= '0;
    end else if (settings_write && basis_word) begin
      basis[basis_index].term  <= merged[TERM_INDEX_W-1:0];
      basis[basis_index].power <= merged[4+:BASIS_POWER_W];
    end else if (settings_write) begin
      unique case (word)
        ENG_BASIS_COUNT: basis_count <= merged[BASIS_COUNT_W-1:0];
        ENG_LAG: begin
          lag_first  <= merged[7:0];
          lag_blocks <= merged[11:8];
        end
        ENG_QUALITY: quality <= merged[QUALITY_W-1:0];
        ENG_DIAG_FLOOR: diag_floor_log2 <= merged[FLOOR_LOG2_W-1:0];
        ENG_LAMBDA: lambda <= merged;
        ENG_MU: mu <= merged;
        ENG_PIVOT: pivot_fraction <= merged;
        ENG_STEP_LIMIT: step_limit <= merged;
        ENG_ERR_RATIO: error_ratio <= merged;
        ENG_GAIN_RE: gain_target.re <= merged;
        ENG_GAIN_IM: gain_target.im <= merged;
        ENG_SLOT_LEN: slot_len <= merged[SLOT_LEN_W-1:0];
        ENG_SETTLE: settle <= merged[SETTLE_W-1:0];
        ENG_BOUND: bound <= merged[BOUND_W-1:0];
        ENG_CAP_LEN: capture_length <= merged[CAP_LEN_W-1:0];
        ENG_CLIP: begin
          clip_level <= merged[15:0];
          clip_limit <= merged[31:16];
        end
        ENG_REF_FLOOR: ref_floor <= merged;
        ENG_OBS_FLOOR: obs_floor <= merged;
        ENG_CAP_HOLD: hold <= merged[0];
        ENG_CAP_PAGE: cap_page <= merged[CAP_PAGE_W+1:0];
        default: ;
      endcase
    end
  end

  // Write the branch controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
      for (int unsigned index = 0; index < NB; index++) begin
        weight[index] <= WEIGHT_RESET;
      end
    end else if (branch_write && word == ENG_BR_CTRL) begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (branch_select[index]) begin
          enable[index] <= merged[0];
          weight[index] <= merged[7:4];
        end
      end
    end
  end

  // Hold the delay of each branch
  localparam int unsigned LAG_END_W = LAG_FIRST_W + 2;

  logic lag_range_write;
  logic [NB-1:0] held_write;
  logic [NB-1:0] probe_end;
  logic [NB-1:0] held_learn;
  logic [NB-1:0] probe_start;
  logic [LAG_END_W-1:0] lag_end;
  logic [NB-1:0][LAG_END_W-1:0] probe_reach;

  // A write without a strobe is no write
  assign lag_range_write = settings_write && word == ENG_LAG && strb != '0;
  assign lag_end = LAG_END_W'(lag_first) + LAG_END_W'({lag_blocks, 4'b0000});

  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      held_write[index] = branch_write && word == ENG_BR_LAG && branch_select[index] && strb != '0;
      probe_reach[index] = LAG_END_W'(readback[index].align.delay_eighths[DELAY_W-1:3]) + LAG_END_W'(2);
      probe_end[index] = slot_end[index].probe && !held_written[index];
      held_learn[index] = slot_ok[index] && !readback[index].align.held &&
          !held_lag[index].valid && !held_written[index];
      probe_start[index] = slot_end[index].solver_diverging && !readback[index].align.held &&
          !held_lag[index].valid && !held_written[index] &&
          readback[index].align.delay_eighths[2:0] == 3'd3 && probe_reach[index] < lag_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_lag <= '0;
      held_probe <= '0;
      held_probed <= '0;
      held_written <= '0;
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (lag_range_write) begin
          held_lag[index].valid <= 1'b0;
          held_probe[index] <= 1'b0;
          held_probed[index] <= 1'b0;
        end else if (held_write[index]) begin
          held_lag[index].eighths <= merged[HELD_EIGHTHS_W-1:0];
          held_lag[index].valid <= strb[2] ? merged[16] : held_lag[index].valid && !held_probe[index];
          held_probe[index] <= 1'b0;
          held_probed[index] <= 1'b0;
        end else if (probe_end[index]) begin
          if (slot_ok[index]) begin
            held_lag[index].eighths <= readback[index].align.delay_eighths;
            held_probed[index] <= 1'b1;
          end else begin
            held_lag[index].valid <= 1'b0;
          end
          held_probe[index] <= 1'b0;
        end else if (held_learn[index]) begin
          held_lag[index].eighths <= readback[index].align.delay_eighths;
          held_lag[index].valid   <= 1'b1;
        end else if (probe_start[index]) begin
          held_lag[index].eighths <= readback[index].align.delay_eighths + 1'b1;
          held_lag[index].valid <= 1'b1;
          held_probe[index] <= 1'b1;
        end

        // Block the record of a slot that may have taken its copy before a write
        if (lag_range_write || held_write[index]) begin
          held_written[index] <= 1'b1;
        end else if (slot_copy[index] || eng_branch_evt[index].outcome) begin
          held_written[index] <= 1'b0;
        end
      end
    end
  end

  // Send an accepted build to the sequencer for one clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_request <= '0;
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        build_request[index] <= build_write && !build_error && branch_select[index];
      end
    end
  end

  // Queue frees of held buffers
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_held
    assign held[buffer] = cap_stat.state[buffer] == CAP_HELD;
  end

  assign free_issue  = free_pending != '0 && !sequencer_cap_ctrl.consume && !sequencer_cap_ctrl.retire;
  assign free_buffer = !free_pending[0];
  assign free_issued = free_issue ? 2'(1 << free_buffer) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending <= '0;
    end else if (settings_write && word == ENG_CAP_CMD) begin
      free_pending <= (free_pending & ~free_issued) | (merged[1:0] & held);
    end else begin
      free_pending <= free_pending & ~free_issued;
    end
  end

  // A free travels to the capture unit as a retire of the held buffer, in a clock the sequencer leaves idle
  always_comb begin
    cap_ctrl = sequencer_cap_ctrl;
    if (free_issue) begin
      cap_ctrl.consume = 1'b0;
      cap_ctrl.retire  = 1'b1;
      cap_ctrl.buffer  = free_buffer;
    end
  end

  // Answer the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata <= '0;
      error <= 1'b0;
    end else if (access) begin
      rdata <= write ? '0 : read_word;
      error <= !mapped || build_error;
    end
  end

  // Drive the unit settings
  always_comb begin
    eng_cfg = '0;
    for (int unsigned index = 0; index < NB; index++) begin
      eng_cfg.held_lag[index]   = held_lag[index];
      eng_cfg.held_probe[index] = held_probe[index];
    end
    eng_cfg.basis = basis;
    eng_cfg.basis_count = basis_count;
    eng_cfg.lag_first = lag_first;
    eng_cfg.lag_blocks = lag_blocks;
    eng_cfg.quality = quality;
    eng_cfg.diag_floor_log2 = diag_floor_log2;
    eng_cfg.lambda = lambda;
    eng_cfg.mu = mu;
    eng_cfg.pivot_fraction = pivot_fraction;
    eng_cfg.step_limit = step_limit;
    eng_cfg.error_ratio = error_ratio;
    eng_cfg.gain_target = gain_target;

    sched_cfg = '0;
    for (int unsigned index = 0; index < NB; index++) begin
      sched_cfg.enable[index] = enable[index];
      sched_cfg.weight[index] = weight[index];
    end
    sched_cfg.bound = bound;
    sched_cfg.slot_len = slot_len;
    sched_cfg.settle = settle;

    cap_cfg = '0;
    cap_cfg.capture_words = capture_words;
    cap_cfg.clip_level = clip_level;
    cap_cfg.clip_limit = clip_limit;
    cap_cfg.ref_floor = ref_floor;
    cap_cfg.obs_floor = obs_floor;
    cap_cfg.hold = hold;
  end

  // Pass a length that the capture cannot take as zero words, which every slot refuses as bad settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_words <= CAP_LEN_RESET[CAP_LEN_W-1:1];
    end else if (!capture_length[0] && capture_length >= CAP_LEN_W'(CAP_LEN_MIN) &&
                 capture_length <= CAP_LEN_W'(CFG.max_capture)) begin
      capture_words <= capture_length[CAP_LEN_W-1:1];
    end else begin
      capture_words <= '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(build_request))
  else $error("sdf_ctrl_engine: builds on two branches at once");
  assert property (@(posedge clk) disable iff (!rst_n) build_request != '0 |=> build_request == '0)
  else $error("sdf_ctrl_engine: build request longer than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) free_issue |-> held[free_buffer])
  else $error("sdf_ctrl_engine: free of a buffer that is not held");
  assert property (@(posedge clk) disable iff (!rst_n) free_issue |->
      !sequencer_cap_ctrl.consume && !sequencer_cap_ctrl.retire)
  else $error("sdf_ctrl_engine: free sent over a sequencer command");

  // A probe delay is always valid, and a probed one is no longer a probe
  for (genvar index = 0; index < NB; index++) begin : g_probe_check
    assert property (@(posedge clk) disable iff (!rst_n) held_probe[index] |-> held_lag[index].valid)
    else $error("sdf_ctrl_engine: probe without a valid held delay");
    assert property (@(posedge clk) disable iff (!rst_n) held_probed[index] |->
        held_lag[index].valid && !held_probe[index])
    else $error("sdf_ctrl_engine: probed delay not valid or still a probe");
  end

  for (genvar index = 0; index < NB; index++) begin : g_build_check
    assert property (@(posedge clk) disable iff (!rst_n) build_request[index] |-> $past(
        !engine_own[index] && coef_state[index].coef_valid &&
        !readback[index].build_busy && !swap_busy[index]
    ))
    else $error("sdf_ctrl_engine: build sent while it had to be refused");
  end

  // Refused accesses change nothing
  eng_cfg_t settings_check;

  always_comb begin
    settings_check = eng_cfg;
    settings_check.held_lag = '0;
    settings_check.held_probe = '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) access && (!mapped || build_error) |=>
      build_request == '0 && $stable(
      settings_check
  ) && $stable(
      sched_cfg
  ) && $stable(
      cap_page
  ) && (free_pending & ~$past(
      free_pending
  )) == '0)
  else $error("sdf_ctrl_engine: refused access wrote a register or issued a command");
`endif

endmodule
