// Adaptation job sequencer

module sdf_job_seq #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type sched_cfg_t = sdf_pkg::sched_cfg_t,
    parameter type cap_cfg_t = sdf_pkg::cap_cfg_t,
    parameter type eng_cfg_t = sdf_pkg::eng_cfg_t,
    parameter type cmd_t = sdf_pkg::eng_cmd_t,
    parameter type evt_t = sdf_pkg::eng_evt_t,
    parameter type coef_state_t = sdf_pkg::coef_state_t,
    parameter type align_result_t = sdf_pkg::align_result_t,
    parameter type accum_result_t = sdf_pkg::accum_result_t,
    parameter type bank_cmd_t = sdf_pkg::eng_bank_cmd_t,
    parameter type readback_t = sdf_pkg::eng_branch_stat_t,
    parameter type branch_evt_t = sdf_pkg::eng_branch_evt_t,
    parameter type slot_stat_t = sdf_pkg::eng_slot_stat_t,
    parameter type slot_end_t = sdf_pkg::eng_slot_end_t,
    localparam int unsigned NB = CFG.num_branches,
    localparam int unsigned SW = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
    input  logic                    clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Weights and bound belong to the scheduler, the capture limits to the
    // capture unit and the rest of the settings to the engine units
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t              sched_cfg,
    input  cap_cfg_t                cap_cfg,
    input  eng_cfg_t                eng_cfg,
    output eng_cfg_t                slot_cfg,
    output cmd_t                    cmd,
    input  evt_t                    evt,
    input  logic           [NB-1:0] build_request,
    input  logic           [NB-1:0] swap_busy,
    input  logic           [NB-1:0] tripped,
    input  logic           [NB-1:0] soft_reset,
    input  coef_state_t    [NB-1:0] coef_state,
    input  align_result_t           align_result,
    input  accum_result_t           accum_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sdf_pkg::fp32_t          normalized_error,
    output logic           [NB-1:0] engine_own,
    output bank_cmd_t      [NB-1:0] bank_cmd,
    output readback_t      [NB-1:0] readback,
    output branch_evt_t    [NB-1:0] branch_evt,
    output logic           [NB-1:0] slot_ok,
    output slot_end_t      [NB-1:0] slot_end,
    output logic           [NB-1:0] slot_copy,
    output slot_stat_t              slot_stat,
    output logic           [SW-1:0] obs_sw_sel,
    output logic                    obs_sw_strobe
);

  import sdf_pkg::*;

  localparam int unsigned MIN_CAPTURE_WORDS = 512;
  localparam int unsigned MAX_CAPTURE_WORDS = CFG.max_capture / SAMPLES_PER_CLK;
  localparam int unsigned AGE_W = 2;
  localparam int unsigned WORDS_W = CAP_ADDR_W + 1;
  localparam logic [MAX_BRANCHES-1:0] BRANCH_MASK = MAX_BRANCHES'((1 << NB) - 1);

  typedef logic [BRANCH_INDEX_W-1:0] branch_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT_BANK,
    ST_SETTLE,
    ST_CAPTURE,
    ST_ALIGN,
    ST_ACCUM,
    ST_SOLVE_WAIT,
    ST_SOLVE,
    ST_BUILD,
    ST_READY,
    ST_LOAD_WAIT,
    ST_LOAD,
    ST_ROLLBACK_WAIT,
    ST_STOP
  } state_e;

  typedef enum logic [1:0] {
    ROLLBACK_NEVER,
    ROLLBACK_IF_PENDING,
    ROLLBACK_ALWAYS
  } rollback_e;

  // Units in the order of a slot
  typedef enum logic [2:0] {
    UNIT_CAPTURE,
    UNIT_ALIGN,
    UNIT_ACCUM,
    UNIT_SOLVER,
    UNIT_BUILD
  } unit_e;

  localparam int unsigned NUM_UNITS = 5;

  typedef logic [NUM_UNITS-1:0] unit_mask_t;

  // Outcomes that roll back a table still on trial
  function automatic rollback_e rollback_rule(outcome_e code);
    unique case (code)
      OUTCOME_ERROR_GREW: return ROLLBACK_ALWAYS;
      OUTCOME_ALIGN_WEAK, OUTCOME_ALIGN_EDGE, OUTCOME_CLIPPED, OUTCOME_TRIPPED:
      return ROLLBACK_IF_PENDING;
      default: return ROLLBACK_NEVER;
    endcase
  endfunction

  state_e state;
  branch_t branch;
  logic build_mode;

  // Slot grid and builds
  logic [MAX_BRANCHES-1:0] requests;
  logic grant_now;
  logic slot_waiting;
  logic pickup_adapt;
  logic pickup_build;
  branch_t pickup_branch;
  logic decide_next;
  logic slot_last;
  logic slot_second_last;
  logic [15:0] slot_count;
  logic swap_issue;
  logic [NB-1:0] build_drop;
  logic [NB-1:0] build_busy;
  logic [NB-1:0] swap_complete;

  assign requests  = sched_cfg.enable & BRANCH_MASK;
  assign grant_now = evt.sched.valid && evt.sched.grant && 32'(evt.sched.branch) < NB;

  // Ownership and its age
  logic [NB-1:0] slot_own;
  age_t [NB-1:0] own_age;

  assign engine_own = slot_own | build_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_age <= '0;
    end else begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (!engine_own[index]) begin
          own_age[index] <= '0;
        end else if (own_age[index] != '1) begin
          own_age[index] <= own_age[index] + 1'b1;
        end
      end
    end
  end

  // Units in use
  unit_mask_t unit_busy;
  unit_mask_t unit_done;
  unit_mask_t unit_start;
  unit_mask_t unit_cancel;

  assign unit_done = {
    evt.build.done, evt.solver.done, evt.accum.done, evt.align.done, evt.capture.done
  };
  assign unit_start = {
    cmd.build.start, cmd.solver.start, cmd.accum.start, cmd.align.start, cmd.capture.start
  };
  assign unit_cancel = {
    cmd.build.cancel, cmd.solver.cancel, cmd.accum.cancel, cmd.align.cancel, cmd.capture.cancel
  };

  // Slot state
  logic buffer;
  words_t words;
  logic [SETTLE_W-1:0] settle_left;
  logic align_seen;
  logic accum_seen;
  logic solve_seen;
  logic build_seen;
  logic captured;
  logic consumed;
  logic release_wait;
  logic release_check;
  outcome_e stop_outcome;
  rollback_e stop_rule;

  // Step of the running state
  logic step_done;
  outcome_e step_outcome;
  unit_mask_t step_units;
  unit_mask_t step_done_unit;
  logic working;

  always_comb begin
    step_done = 1'b0;
    step_outcome = OUTCOME_OK;
    step_units = '0;
    step_done_unit = '0;
    unique case (state)
      ST_CAPTURE: begin
        step_done = evt.capture.done;
        step_outcome = evt.capture.outcome;
        step_units[UNIT_CAPTURE] = 1'b1;
        step_done_unit[UNIT_CAPTURE] = 1'b1;
      end
      ST_ALIGN: begin
        step_done = evt.align.done;
        step_outcome = evt.align.outcome;
        step_units[UNIT_ALIGN] = 1'b1;
        step_done_unit[UNIT_ALIGN] = 1'b1;
      end
      ST_ACCUM: begin
        step_done = evt.accum.done;
        step_outcome = evt.accum.outcome;
        step_units[UNIT_ALIGN] = 1'b1;
        step_units[UNIT_ACCUM] = 1'b1;
        step_done_unit[UNIT_ACCUM] = 1'b1;
      end
      ST_SOLVE, ST_LOAD: begin
        step_done = evt.solver.done;
        step_outcome = evt.solver.outcome;
        step_units[UNIT_SOLVER] = 1'b1;
        step_done_unit[UNIT_SOLVER] = 1'b1;
      end
      ST_BUILD: begin
        step_done = evt.build.done;
        step_outcome = evt.build.outcome;
        step_units[UNIT_BUILD] = 1'b1;
        step_done_unit[UNIT_BUILD] = 1'b1;
      end
      default: ;
    endcase
  end

  assign working = !(state inside {ST_IDLE, ST_ROLLBACK_WAIT, ST_STOP});

  // Slot's branch
  logic [NB-1:0] branch_hot;
  logic [NB-1:0] pickup_hot;
  logic [SW-1:0] switch_select;
  logic trip_event;
  logic disable_event;
  logic bank_free;
  logic coef_invalid;
  logic pending_selected;

  // Conditions of the slot
  logic solver_idle;
  logic settings_bad;
  logic [1:0] buffer_free;

  assign solver_idle = !unit_busy[UNIT_SOLVER];
  assign settings_bad = cap_cfg.capture_words < WORDS_W'(MIN_CAPTURE_WORDS) ||
      cap_cfg.capture_words > WORDS_W'(MAX_CAPTURE_WORDS) || eng_cfg.basis_count == '0 ||
      32'(eng_cfg.basis_count) > CFG.max_basis;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      buffer_free[index] = evt.cap_stat.state[index] == CAP_FREE;
    end
  end

  // Decide the next step
  state_e state_next;
  logic go_switch;
  logic go_capture;
  logic go_align;
  logic go_accum;
  logic go_solve;
  logic go_load;
  logic go_build;
  logic go_stop;
  logic go_wait;
  logic end_now;
  outcome_e end_outcome;
  rollback_e end_rule;
  unit_mask_t cancel_units;
  logic stop_rollback;
  logic stop_swap;
  logic finished;

  always_comb begin
    state_next = state;
    go_switch = 1'b0;
    go_capture = 1'b0;
    go_align = 1'b0;
    go_accum = 1'b0;
    go_solve = 1'b0;
    go_load = 1'b0;
    go_build = 1'b0;
    end_now = 1'b0;
    end_outcome = OUTCOME_OK;
    finished = 1'b0;

    // Find the first event of the clock
    if (working) begin
      if (trip_event) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_TRIPPED;
      end else if (disable_event) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_CANCELLED;
      end else if (step_done && step_outcome != OUTCOME_OK) begin
        end_now = 1'b1;
        end_outcome = step_outcome;
      end else if (state == ST_WAIT_BANK && bank_free && !build_mode && settings_bad) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_BAD_SETTINGS;
      end else if (state == ST_WAIT_BANK && bank_free && coef_invalid) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_COEF_INVALID;
      end else if (state == ST_SETTLE && settle_left == '0 && buffer_free == '0) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_NO_BUFFER;
      end else if (state == ST_BUILD && step_done && (build_mode || slot_second_last)) begin
        finished = 1'b1;
      end else if (state == ST_READY && slot_second_last) begin
        finished = 1'b1;
      end else if (slot_second_last) begin
        end_now = 1'b1;
        end_outcome = OUTCOME_TIMEOUT;
      end
    end

    // Advance through the steps
    if (working && !end_now && !finished) begin
      unique case (state)
        ST_WAIT_BANK: begin
          if (bank_free && build_mode) begin
            go_load = solver_idle;
            state_next = solver_idle ? ST_LOAD : ST_LOAD_WAIT;
          end else if (bank_free) begin
            go_switch  = 1'b1;
            state_next = ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          if (settle_left == '0) begin
            go_capture = 1'b1;
            state_next = ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (step_done) begin
            go_align   = 1'b1;
            state_next = ST_ALIGN;
          end
        end
        ST_ALIGN: begin
          if (step_done) begin
            go_accum   = 1'b1;
            state_next = ST_ACCUM;
          end
        end
        ST_ACCUM, ST_SOLVE_WAIT: begin
          if (state == ST_SOLVE_WAIT || step_done) begin
            go_solve   = solver_idle;
            state_next = solver_idle ? ST_SOLVE : ST_SOLVE_WAIT;
          end
        end
        ST_LOAD_WAIT: begin
          go_load = solver_idle;
          state_next = solver_idle ? ST_LOAD : ST_LOAD_WAIT;
        end
        ST_SOLVE, ST_LOAD: begin
          if (step_done) begin
            go_build   = 1'b1;
            state_next = ST_BUILD;
          end
        end
        ST_BUILD: begin
          if (step_done) begin
            state_next = ST_READY;
          end
        end
        default: ;
      endcase
    end
  end

  // Settle the stop and its rollback
  always_comb begin
    end_rule = rollback_rule(end_outcome);
    cancel_units = end_now ? step_units & ~(step_done ? step_done_unit : '0) : '0;
    go_stop = 1'b0;
    go_wait = 1'b0;
    stop_rollback = 1'b0;
    stop_swap = 1'b0;

    if (finished) begin
      go_stop   = 1'b1;
      stop_swap = 1'b1;
    end else if (end_now && end_rule == ROLLBACK_NEVER) begin
      go_stop = 1'b1;
    end else if (end_now) begin
      go_wait = 1'b1;
    end

    // Roll back once the bank and the solver are free
    if (end_now && end_rule != ROLLBACK_NEVER || state == ST_ROLLBACK_WAIT) begin
      if (bank_free && solver_idle) begin
        go_wait = 1'b0;
        go_stop = 1'b1;
        stop_rollback = (end_now ? end_rule : stop_rule) == ROLLBACK_ALWAYS || pending_selected;
      end
    end
  end

  // Take the probe bit with the settings in clock W
  logic copy_now;
  logic probe_taken;
  logic record_probe;

  assign copy_now = state == ST_WAIT_BANK && bank_free;
  assign slot_copy = copy_now ? branch_hot : '0;
  assign record_probe = copy_now ? eng_cfg.held_probe[branch] : probe_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_taken <= 1'b0;
    end else if (pickup_build || pickup_adapt) begin
      probe_taken <= 1'b0;
    end else if (copy_now) begin
      probe_taken <= eng_cfg.held_probe[branch];
    end
  end

  // Count slots and track builds
  logic [NB-1:0] bank_swaps;

  assign swap_issue = go_stop && stop_swap;

  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      bank_swaps[index] = bank_cmd[index].swap;
    end
  end

  // Drop a build that stops without a swap
  assign build_drop = (state == ST_STOP && build_mode && (bank_swaps & branch_hot) == '0) ?
      branch_hot : '0;

  sdf_job_seq_grid #(
      .CFG(CFG)
  ) u_grid (
      .clk             (clk),
      .rst_n           (rst_n),
      .requests        (requests),
      .slot_len        (sched_cfg.slot_len),
      .build_request   (build_request),
      .swap_busy       (swap_busy),
      .grant_now       (grant_now),
      .grant_branch_now(evt.sched.branch),
      .idle            (state == ST_IDLE),
      .slot_waiting    (slot_waiting),
      .pickup_adapt    (pickup_adapt),
      .pickup_build    (pickup_build),
      .pickup_branch   (pickup_branch),
      .decide_next     (decide_next),
      .slot_last       (slot_last),
      .slot_second_last(slot_second_last),
      .slot_count      (slot_count),
      .swap_issue      (swap_issue),
      .swap_build      (build_mode),
      .swap_hot        (branch_hot),
      .build_drop      (build_drop),
      .build_busy      (build_busy),
      .swap_complete   (swap_complete)
  );

  // Run the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      branch <= '0;
      build_mode <= 1'b0;
      slot_own <= '0;
      buffer <= 1'b0;
      words <= '0;
      settle_left <= '0;
      align_seen <= 1'b0;
      accum_seen <= 1'b0;
      solve_seen <= 1'b0;
      build_seen <= 1'b0;
      captured <= 1'b0;
      consumed <= 1'b0;
      release_wait <= 1'b0;
      release_check <= 1'b0;
      stop_outcome <= OUTCOME_OK;
      stop_rule <= ROLLBACK_NEVER;
      slot_cfg <= '0;
    end else begin
      // Take up a slot
      if (pickup_build || pickup_adapt) begin
        state <= ST_WAIT_BANK;
        branch <= pickup_branch;
        build_mode <= pickup_build;
        slot_own <= slot_own | pickup_hot;
        align_seen <= 1'b0;
        accum_seen <= 1'b0;
        solve_seen <= 1'b0;
        build_seen <= 1'b0;
        captured <= 1'b0;
        consumed <= 1'b0;
      end else if (state == ST_STOP) begin
        state <= ST_IDLE;
        slot_own <= slot_own & ~branch_hot;
      end else if (go_stop) begin
        state <= ST_STOP;
      end else if (go_wait) begin
        state <= ST_ROLLBACK_WAIT;
      end else begin
        state <= state_next;
      end

      // Keep the stop reason
      if (end_now) begin
        stop_outcome <= end_outcome;
        stop_rule <= end_rule;
      end else if (finished) begin
        stop_outcome <= OUTCOME_OK;
        stop_rule <= ROLLBACK_NEVER;
      end

      // Latch the settings of the slot
      if (state == ST_WAIT_BANK && bank_free) begin
        words <= cap_cfg.capture_words;
        settle_left <= sched_cfg.settle;
        slot_cfg <= eng_cfg;
      end else if (state == ST_SETTLE && settle_left != '0) begin
        settle_left <= settle_left - 1'b1;
      end

      if (go_capture) begin
        buffer   <= !buffer_free[0];
        captured <= 1'b1;
      end

      if (go_align) begin
        consumed <= 1'b1;
      end

      // Look at an unconsumed buffer once the capture's cancel has acted.
      // A done that meets the cancel leaves the buffer full, and the capture
      // unit frees only a buffer that is still filling.
      release_wait  <= go_stop && captured && !consumed;
      release_check <= release_wait;

      // Note the results that the slot reached
      if (state == ST_ALIGN && evt.align.done) begin
        align_seen <= 1'b1;
      end
      if (state == ST_ACCUM && evt.accum.done) begin
        accum_seen <= 1'b1;
      end
      if (state == ST_SOLVE && evt.solver.done) begin
        solve_seen <= 1'b1;
      end
      if (state == ST_BUILD && evt.build.done) begin
        build_seen <= 1'b1;
      end
    end
  end

  // Follow the units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_busy <= '0;
    end else begin
      unit_busy <= (unit_busy & ~unit_done & ~cancel_units) | {
        go_build, go_solve || go_load || go_stop && (stop_swap || stop_rollback),
        go_accum, go_align, go_capture
      };
    end
  end

  // Drive the units
  sdf_job_seq_cmd #(
      .CFG       (CFG),
      .cmd_t     (cmd_t),
      .bank_cmd_t(bank_cmd_t)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .decide_next      (decide_next),
      .requests         (requests),
      .go_switch        (go_switch),
      .switch_select    (switch_select),
      .go_capture       (go_capture),
      .go_align         (go_align),
      .go_accum         (go_accum),
      .go_solve         (go_solve),
      .go_load          (go_load),
      .go_build         (go_build),
      .go_stop          (go_stop),
      .stop_swap        (stop_swap),
      .stop_rollback    (stop_rollback),
      .cancel_capture   (cancel_units[UNIT_CAPTURE]),
      .cancel_align     (cancel_units[UNIT_ALIGN]),
      .cancel_accum     (cancel_units[UNIT_ACCUM]),
      .cancel_solver    (cancel_units[UNIT_SOLVER]),
      .cancel_build     (cancel_units[UNIT_BUILD]),
      .branch           (branch),
      .branch_hot       (branch_hot),
      .build_mode       (build_mode),
      .buffer           (buffer),
      .first_buffer_free(buffer_free[0]),
      .words            (words),
      .consumed         (consumed),
      .release_check    (release_check),
      .buffer_held      (evt.cap_stat.state[buffer] inside {CAP_FULL, CAP_CONSUMING}),
      .cmd              (cmd),
      .bank_cmd         (bank_cmd),
      .obs_sw_sel       (obs_sw_sel),
      .obs_sw_strobe    (obs_sw_strobe)
  );

  // Record outcomes
  outcome_e record_outcome;
  logic align_reached;
  logic accum_reached;
  logic solve_reached;
  logic build_reached;

  assign record_outcome = end_now ? end_outcome : finished ? OUTCOME_OK : stop_outcome;
  assign align_reached  = align_seen || state == ST_ALIGN && evt.align.done;
  assign accum_reached  = accum_seen || state == ST_ACCUM && evt.accum.done;
  assign solve_reached  = solve_seen || state == ST_SOLVE && evt.solver.done;
  assign build_reached  = build_seen || state == ST_BUILD && evt.build.done;

  sdf_job_seq_record #(
      .CFG           (CFG),
      .coef_state_t  (coef_state_t),
      .align_result_t(align_result_t),
      .accum_result_t(accum_result_t),
      .readback_t    (readback_t),
      .branch_evt_t  (branch_evt_t),
      .slot_end_t    (slot_end_t)
  ) u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .record          (go_stop),
      .record_hot      (branch_hot),
      .record_slot     (!build_mode),
      .record_outcome  (record_outcome),
      .record_rollback (stop_rollback),
      .align_reached   (align_reached),
      .accum_reached   (accum_reached),
      .solve_reached   (solve_reached),
      .build_reached   (build_reached),
      .record_probe    (record_probe),
      .align_result    (align_result),
      .accum_result    (accum_result),
      .normalized_error(normalized_error),
      .build_clamped   (evt.build_clamped),
      .swap_complete   (swap_complete),
      .swap_busy       (swap_busy),
      .build_busy      (build_busy),
      .coef_state      (coef_state),
      .readback        (readback),
      .branch_evt      (branch_evt),
      .slot_ok         (slot_ok),
      .slot_end        (slot_end)
  );

  // Follow the trials and select the slot's branch
  sdf_job_seq_branch #(
      .CFG         (CFG),
      .coef_state_t(coef_state_t),
      .AGE_W       (AGE_W)
  ) u_branch (
      .clk             (clk),
      .rst_n           (rst_n),
      .coef_state      (coef_state),
      .tripped         (tripped),
      .soft_reset      (soft_reset),
      .requests        (requests),
      .swap_busy       (swap_busy),
      .own_age         (own_age),
      .branch          (branch),
      .pickup_branch   (pickup_branch),
      .build_mode      (build_mode),
      .go_stop         (go_stop),
      .stop_tripped    (record_outcome == OUTCOME_TRIPPED),
      .stop_swap       (stop_swap),
      .stop_rollback   (stop_rollback),
      .swap_complete   (swap_complete),
      .branch_hot      (branch_hot),
      .pickup_hot      (pickup_hot),
      .switch_select   (switch_select),
      .trip_event      (trip_event),
      .disable_event   (disable_event),
      .bank_free       (bank_free),
      .coef_invalid    (coef_invalid),
      .pending_selected(pending_selected)
  );

  // Show a late slot from the clock after the stop before it
  assign slot_stat.busy = state != ST_IDLE || slot_waiting;
  assign slot_stat.branch = (state == ST_IDLE && slot_waiting) ? pickup_branch : branch;
  assign slot_stat.slot_count = slot_count;

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_branches >= 1 && CFG.num_branches <= MAX_BRANCHES);
    assert (CFG.max_capture <= MAX_CAPTURE_LIMIT && CFG.max_capture >= 2 * MIN_CAPTURE_WORDS);
  end

  // One start per unit until its done or cancel
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit_check
    assert property (@(posedge clk) disable iff (!rst_n) unit_start[unit] |=> !unit_start[unit]
        until (unit_done[unit] || unit_cancel[unit]))
    else $error("sdf_job_seq: unit %0d started while running", unit);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_start))
  else $error("sdf_job_seq: two units started in one clock");

  // Swaps only at a slot end with every step OK, or after a build
  for (genvar index = 0; index < NB; index++) begin : g_branch_check
    assert property (@(posedge clk) disable iff (!rst_n) bank_cmd[index].swap |->
        branch_evt[index].outcome && readback[index].outcome == OUTCOME_OK && (build_mode || slot_last))
    else $error("sdf_job_seq: swap outside a successful slot end");

    assert property (@(posedge clk) disable iff (!rst_n) bank_cmd[index].swap |->
        cmd.solver.start && cmd.solver.op == OP_COMMIT)
    else $error("sdf_job_seq: swap without its commit");

    assert property (@(posedge clk) disable iff (!rst_n) bank_cmd[index].rollback |->
        cmd.solver.start && cmd.solver.op == OP_ROLLBACK && !bank_cmd[index].swap)
    else $error("sdf_job_seq: rollback without its solver rollback");

    assert property (@(posedge clk) disable iff (!rst_n) bank_cmd[index] != '0 |->
        !swap_busy[index] && engine_own[index])
    else $error("sdf_job_seq: bank command while busy or not owned");

    assert property (@(posedge clk) disable iff (!rst_n) build_request[index] |->
        !engine_own[index])
    else $error("sdf_job_seq: build requested while the engine owns the branch");

    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        slot_own[index]
    ) |-> $past(
        state == ST_STOP
    ))
    else $error("sdf_job_seq: ownership dropped before the stop");
  end

  // Settings copy only in clock W
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      slot_cfg
  ) |-> $past(
      state == ST_WAIT_BANK && bank_free
  ))
  else $error("sdf_job_seq: slot settings changed outside clock W");

  // Ownership through the slot
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_IDLE |->
      (engine_own & branch_hot) != '0)
  else $error("sdf_job_seq: slot running without ownership");

  assert property (@(posedge clk) disable iff (!rst_n) cmd.build.start |->
      (engine_own & branch_hot) != '0 && cmd.build.branch == branch)
  else $error("sdf_job_seq: build started on a branch the engine does not own");

  // Switch select through the capture
  assert property (@(posedge clk) disable iff (!rst_n) state inside {ST_SETTLE, ST_CAPTURE} |->
      obs_sw_sel == switch_select)
  else $error("sdf_job_seq: switch select left the branch during capture");

  assert property (@(posedge clk) disable iff (!rst_n) evt.sched.valid && evt.sched.grant |->
      32'(evt.sched.branch) < NB)
  else $error("sdf_job_seq: grant to a branch the build does not have");

  assert property (@(posedge clk) disable iff (!rst_n) slot_last |-> !working)
  else $error("sdf_job_seq: slot work past the slot end");

  // One outcome record for every slot or build taken up
  logic [1:0] slot_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_records <= '0;
    end else if (pickup_adapt || pickup_build) begin
      slot_records <= '0;
    end else if (go_stop && slot_records != '1) begin
      slot_records <= slot_records + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) go_stop |-> state != ST_IDLE && slot_records == '0)
  else $error("sdf_job_seq: second record in one slot");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE && $past(
      state != ST_IDLE
  ) |-> slot_records == 2'd1)
  else $error("sdf_job_seq: slot ended without a record");
  assert property (@(posedge clk) disable iff (!rst_n) cmd.sched.decide |=> !cmd.sched.decide)
  else $error("sdf_job_seq: decides in consecutive clocks");
`endif

endmodule
