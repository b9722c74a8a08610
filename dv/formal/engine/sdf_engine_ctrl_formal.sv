// Sequencer and capture proof harness

module sdf_engine_ctrl_formal #(
    parameter  int unsigned BRANCHES = 2,
    localparam int unsigned NB       = BRANCHES
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input sdf_pkg::sched_cfg_t                                        sched_cfg,
    input sdf_pkg::cap_cfg_t                                          cap_cfg,
    input sdf_pkg::eng_cfg_t                                          eng_cfg,
    input logic                   [                     NB-1:0]       build_request,
    input logic                   [                     NB-1:0]       swap_busy,
    input logic                   [sdf_pkg::BRANCH_INDEX_W-1:0]       sched_branch,
    input logic                   [                     NB-1:0]       tripped,
    input logic                   [                     NB-1:0]       soft_reset,
    input sdf_pkg::coef_state_t   [                     NB-1:0]       coef_state,
    input sdf_pkg::align_result_t                                     align_result,
    input sdf_pkg::accum_result_t                                     accum_result,
    input sdf_pkg::fp32_t                                             normalized_error,
    input sdf_pkg::eng_done_t                                         align_done,
    input sdf_pkg::eng_done_t                                         accum_done,
    input sdf_pkg::eng_done_t                                         solver_done,
    input sdf_pkg::eng_done_t                                         build_done,
    input sdf_pkg::iq2_t          [                     NB-1:0]       reference,
    input logic                   [                     NB-1:0]       gain_unity,
    input logic                   [                        1:0][31:0] obs_data,
    input logic                                                       obs_valid,
    input sdf_pkg::cap_rd_req_t                                       rd_req,
    input sdf_pkg::mem_req_t                                          cap_host_req,
    input logic                                                       host_free,
    input logic                                                       host_free_buffer,
    input logic                                                       slot_shorten
);

  import sdf_pkg::*;

  localparam cfg_t CFG = '{
      num_branches: NB,
      num_carriers: NUM_CARRIERS,
      num_cfr_stages: NUM_CFR_STAGES,
      num_cpg: NUM_CPG,
      pulse_span: PULSE_SPAN,
      dpd_terms: DPD_TERMS,
      mem_depth: MEM_DEPTH,
      lut_entries: LUT_ENTRIES,
      max_basis: 24,
      max_capture: 1024,
      mac_lanes: 32,
      apb_addr_w: 18
  };
  localparam int unsigned SW = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned LATENCY = 3;

  eng_cmd_t cmd;
  eng_evt_t evt;
  eng_cfg_t slot_cfg;
  logic [NB-1:0] engine_own;
  eng_bank_cmd_t [NB-1:0] bank_cmd;
  eng_branch_stat_t [NB-1:0] readback;
  eng_branch_evt_t [NB-1:0] branch_evt;
  eng_slot_stat_t slot_stat;
  logic [SW-1:0] obs_sw_sel;
  logic obs_sw_strobe;
  cap_ctrl_t cap_ctrl;
  cap_rd_rsp_t rd_rsp;
  mem_rsp_t cap_host_rsp;
  logic started = 1'b0;

  // Sequencer
  sdf_job_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_cfg       (sched_cfg),
      .cap_cfg         (cap_cfg),
      .eng_cfg         (eng_cfg),
      .slot_cfg        (slot_cfg),
      .cmd             (cmd),
      .evt             (evt),
      .build_request   (build_request),
      .swap_busy       (swap_busy),
      .tripped         (tripped),
      .soft_reset      (soft_reset),
      .coef_state      (coef_state),
      .align_result    (align_result),
      .accum_result    (accum_result),
      .normalized_error(normalized_error),
      .engine_own      (engine_own),
      .bank_cmd        (bank_cmd),
      .readback        (readback),
      .branch_evt      (branch_evt),
      .slot_stat       (slot_stat),
      .obs_sw_sel      (obs_sw_sel),
      .obs_sw_strobe   (obs_sw_strobe)
  );

  // Capture unit
  sdf_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .reference (reference),
      .gain_unity(gain_unity),
      .obs_data  (obs_data),
      .obs_valid (obs_valid),
      .cfg       (cap_cfg),
      .start     (cmd.capture),
      .done      (evt.capture),
      .ctrl      (cap_ctrl),
      .stat      (evt.cap_stat),
      .rd_req    (rd_req),
      .rd_rsp    (rd_rsp),
      .host_req  (cap_host_req),
      .host_rsp  (cap_host_rsp)
  );

  // Answer every decide three clocks later, as the scheduler proof shows
  logic [LATENCY-1:0] decide_delay;
  logic [LATENCY-1:0][NB-1:0] request_delay;
  logic [NB-1:0] answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_delay  <= '0;
      request_delay <= '0;
    end else begin
      decide_delay  <= {decide_delay[LATENCY-2:0], cmd.sched.decide};
      request_delay <= {request_delay[LATENCY-2:0], cmd.sched.request[NB-1:0]};
    end
  end

  assign answered = request_delay[LATENCY-1];

  always_comb begin
    evt.sched.valid  = decide_delay[LATENCY-1];
    evt.sched.grant  = decide_delay[LATENCY-1] && answered != '0;
    evt.sched.branch = sched_branch;
  end

  always_comb begin
    assume (32'(sched_branch) < NB);
    if (evt.sched.grant) assume (answered[sched_branch]);
  end

  // Take the other unit answers from the inputs
  assign evt.align  = align_done;
  assign evt.accum  = accum_done;
  assign evt.solver = solver_done;
  assign evt.build  = build_done;

  // Send a host free as a retire of a held buffer in a clock the sequencer leaves idle
  always_comb begin
    cap_ctrl = cmd.cap_ctrl;
    if (host_free && !cmd.cap_ctrl.consume && !cmd.cap_ctrl.retire &&
        evt.cap_stat.state[host_free_buffer] == CAP_HELD) begin
      cap_ctrl.consume = 1'b0;
      cap_ctrl.retire  = 1'b1;
      cap_ctrl.buffer  = host_free_buffer;
    end
  end

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Follow the ownership of the last clock
  logic [NB-1:0] own_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_last <= '0;
    end else begin
      own_last <= engine_own;
    end
  end

  // Let software build only a branch the engine does not own
  always_comb begin
    for (int unsigned index = 0; index < NB; index++) begin
      if (build_request[index]) assume (!own_last[index] && !readback[index].build_busy);
    end
  end

`ifdef PROVE_CAPTURE
  // Keep every buffer that ended its capture until it is released
  logic [1:0] kept;
  logic [1:0] released_once;
  logic [1:0] kept_now;
  logic [1:0] released_now;
  cap_state_e [1:0] state_last;

  // Take a capture end first, because a retire can meet it in the same clock
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      kept_now[index] = kept[index];
      released_now[index] = released_once[index];
      if (state_last[index] == CAP_FILLING && evt.cap_stat.state[index] != CAP_FILLING) begin
        kept_now[index] = evt.cap_stat.state[index] != CAP_FREE;
        released_now[index] = evt.cap_stat.state[index] == CAP_HELD;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
      released_once <= '0;
      state_last <= '{default: CAP_FREE};
    end else begin
      state_last <= evt.cap_stat.state;
      for (int unsigned index = 0; index < 2; index++) begin
        kept[index] <= kept_now[index];
        released_once[index] <= released_now[index];
        if (kept_now[index] && cap_ctrl.retire && cap_ctrl.buffer == index) begin
          if (released_now[index] || !cap_cfg.hold) begin
            kept[index] <= 1'b0;
            released_once[index] <= 1'b0;
          end else begin
            released_once[index] <= 1'b1;
          end
        end
      end
    end
  end

  // Check the writes and the sequencer commands
  always_comb begin
    if (rst_n && started) begin
      for (int unsigned index = 0; index < 2; index++) begin
        if (u_capture.ram_write[index] && u_capture.ram_enable[index] != '0) assert (!kept[index]);
      end
      if (cmd.capture.start && !cmd.capture.cancel) begin
        assert (!u_capture.busy && evt.cap_stat.state[cmd.capture.buffer] == CAP_FREE);
      end
      if (cmd.cap_ctrl.consume) begin
        assert (evt.cap_stat.state[cmd.cap_ctrl.buffer] == CAP_FULL);
        assert (!cmd.cap_ctrl.retire);
      end
      if (cmd.cap_ctrl.retire) begin
        assert (evt.cap_stat.state[cmd.cap_ctrl.buffer] inside {CAP_FULL, CAP_CONSUMING});
      end
    end
  end

  // Reach a capture into one buffer while the other is kept, a held buffer
  // freed, and a host free in the clock where a capture ends held
  always_comb begin
    if (rst_n && started) begin
      cover (kept[0] && evt.cap_stat.state[1] == CAP_FILLING);
      cover (kept[1] && released_once[1] && cap_ctrl.retire && cap_ctrl.buffer);
      cover (state_last[0] == CAP_FILLING && evt.cap_stat.state[0] == CAP_HELD &&
             cap_ctrl.retire && !cap_ctrl.buffer);
    end
  end
`endif

`ifdef PROVE_RECORD
  // Count the slot clocks with four abstract values
  typedef enum logic [1:0] {
    LEFT_NONE,
    LEFT_ONE,
    LEFT_TWO,
    LEFT_MANY
  } slot_left_e;

  slot_left_e slot_left_abstract;

  // The proof script cuts slot_left, and these assumptions let it count down
  // from any length of three clocks or more, which holds every slot length
  // that the register accepts.
  always_comb begin
    if (rst_n && started) begin
      unique case (slot_left_abstract)
        LEFT_NONE: assume (u_seq.u_grid.slot_left == '0);
        LEFT_ONE:  assume (u_seq.u_grid.slot_left == SLOT_LEN_W'(1));
        LEFT_TWO:  assume (u_seq.u_grid.slot_left == SLOT_LEN_W'(2));
        default:   assume (u_seq.u_grid.slot_left > SLOT_LEN_W'(2));
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_left_abstract <= LEFT_NONE;
    end else if (u_seq.u_grid.boundary_next) begin
      slot_left_abstract <= LEFT_MANY;
    end else if (u_seq.u_grid.grid_on && !u_seq.u_grid.slot_last) begin
      unique case (slot_left_abstract)
        LEFT_MANY: slot_left_abstract <= slot_shorten ? LEFT_TWO : LEFT_MANY;
        LEFT_TWO:  slot_left_abstract <= LEFT_ONE;
        default:   slot_left_abstract <= LEFT_NONE;
      endcase
    end
  end

  // Follow every grant to its slot and every slot to its record
  logic waiting;
  logic [BRANCH_INDEX_W-1:0] waiting_branch;
  logic [NB-1:0] slot_open;
  logic [NB-1:0] build_open;
  logic [NB-1:0] build_asked;
  logic decide_last;
  logic stopping;
  logic stop_last;
  logic grant;
  logic slot_start;
  logic start_build;
  logic [BRANCH_INDEX_W-1:0] start_branch;
  logic build_slot;

  // Take the slot starts from the sequencer, because a slot can follow the one before it
  // with busy held high
  assign grant        = evt.sched.valid && evt.sched.grant;
  assign slot_start   = u_seq.pickup_adapt || u_seq.pickup_build;
  assign start_build  = u_seq.pickup_build;
  assign start_branch = u_seq.pickup_branch;
  assign build_slot   = u_seq.build_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      waiting_branch <= '0;
      slot_open <= '0;
      build_open <= '0;
      build_asked <= '0;
      decide_last <= 1'b0;
      stopping <= 1'b0;
      stop_last <= 1'b0;
    end else begin
      decide_last <= cmd.sched.decide;
      stopping    <= u_seq.go_stop;
      stop_last   <= stopping;
      if (slot_start && !start_build) begin
        waiting <= 1'b0;
      end else if (grant) begin
        waiting <= 1'b1;
        waiting_branch <= evt.sched.branch;
      end
      for (int unsigned index = 0; index < NB; index++) begin
        if (build_request[index]) build_asked[index] <= 1'b1;
        if (slot_start && 32'(start_branch) == index) begin
          if (start_build) begin
            build_open[index]  <= 1'b1;
            build_asked[index] <= 1'b0;
          end else begin
            slot_open[index] <= 1'b1;
          end
        end
        if (branch_evt[index].outcome) begin
          slot_open[index]  <= 1'b0;
          build_open[index] <= 1'b0;
        end
      end
    end
  end

  // Check the decide spacing that the scheduler needs, and that every slot leaves one record
  always_comb begin
    if (rst_n && started) begin
      if (cmd.sched.decide) assert (!decide_last);
      if (slot_start && !start_build) begin
        assert (waiting ? start_branch == waiting_branch : grant && start_branch == evt.sched.branch);
      end
      if (slot_start && start_build) assert (build_asked[start_branch]);
      for (int unsigned index = 0; index < NB; index++) begin
        if (slot_start && 32'(start_branch) == index) begin
          assert (!slot_open[index] && !build_open[index]);
        end
        if (branch_evt[index].outcome) begin
          assert (slot_stat.busy && 32'(slot_stat.branch) == index);
          assert (build_slot ? build_open[index] : slot_open[index]);
        end
        if (stop_last) assert (!slot_open[index] && !build_open[index]);
      end
    end
  end

  // Tie the harness to the slot grid and the sequencer state, which makes the checks inductive

  // Compare with code 0 of the sequencer state, ST_IDLE, because read_slang
  // does not take an enum member through a hierarchical name.
  localparam logic [3:0] STATE_IDLE = 4'd0;

  always_comb begin
    if (rst_n && started) begin
      assert (32'(u_seq.branch) < NB && 32'(u_seq.u_grid.build_slot_branch) < NB);
      assert (32'(u_seq.u_grid.grant_branch) < NB);
      assert (waiting == u_seq.u_grid.grant_ready);
      if (waiting) assert (waiting_branch == u_seq.u_grid.grant_branch);
      if (u_seq.u_grid.build_slot_ready) begin
        assert (build_asked[u_seq.u_grid.build_slot_branch]);
        assert (u_seq.u_grid.build_busy[u_seq.u_grid.build_slot_branch]);
      end
      for (int unsigned index = 0; index < NB; index++) begin
        if (u_seq.u_grid.build_waiting[index]) begin
          assert (build_asked[index] && u_seq.u_grid.build_busy[index]);
        end
        if (build_open[index]) begin
          assert (u_seq.u_grid.build_busy[index] && !u_seq.u_grid.build_waiting[index]);
          assert (!(u_seq.u_grid.build_slot_ready && 32'(u_seq.u_grid.build_slot_branch) == index));
        end
        if (u_seq.u_grid.build_slot_ready && 32'(u_seq.u_grid.build_slot_branch) == index) begin
          assert (!u_seq.u_grid.build_waiting[index]);
        end
        if (u_seq.u_grid.swap_watch_build[index]) begin
          assert (u_seq.u_grid.swap_watch[index] && u_seq.u_grid.build_busy[index]);
          assert (!u_seq.u_grid.build_waiting[index] && !(build_open[index] && !stopping));
          assert (!(u_seq.u_grid.build_slot_ready && 32'(u_seq.u_grid.build_slot_branch) == index));
        end
        if (slot_open[index] || build_open[index]) begin
          assert (u_seq.state != STATE_IDLE && 32'(u_seq.branch) == index);
          assert (build_open[index] == u_seq.build_mode && slot_open[index] == !u_seq.build_mode);
        end
        if (u_seq.state != STATE_IDLE && !stopping && 32'(u_seq.branch) == index) begin
          assert (slot_open[index] || build_open[index]);
        end
        assert (branch_evt[index].outcome == (stopping && 32'(u_seq.branch) == index));
      end
    end
  end

  // Reach a record after a rollback wait and a build beside a granted slot
  always_comb begin
    if (rst_n && started) begin
      cover (branch_evt[0].outcome && branch_evt[0].rollback);
      cover (slot_start && start_build && waiting);
    end
  end
`endif

`ifdef PROVE_GRANT
  // Bank and solver limits of the specification, and the slot counter after a boundary
  localparam int unsigned SWAP_CLOCKS = 65;
  localparam int unsigned STORE_CLOCKS = 100;
  localparam int unsigned MIN_SLOT_LEFT = 255;

  // The stopping wait ends within this many clocks, set by the store time
  localparam int unsigned WAIT_CLOCKS = STORE_CLOCKS + 1;
  localparam int unsigned PENDING_LEFT = MIN_SLOT_LEFT - WAIT_CLOCKS - 4;

  // A slot is taken up within four clocks of its boundary, and a stop that
  // starts this late finds the bank and the store free
  localparam int unsigned PICKUP_LEFT = MIN_SLOT_LEFT - 5;
  localparam int unsigned BLOCKED_AGE = STORE_CLOCKS + 4;
  localparam int unsigned LATE_WAIT = 3;

  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_SOLVE = 4'd7;
  localparam logic [3:0] STATE_LOAD = 4'd11;
  localparam logic [3:0] STATE_ROLLBACK_WAIT = 4'd12;
  localparam logic [3:0] STATE_STOP = 4'd13;
  localparam int unsigned UNIT_SOLVER = 3;

  logic [NB-1:0] busy_last;
  logic [NB-1:0] own_before;
  logic [NB-1:0] bank_cmd_last;
  logic [NB-1:0][6:0] busy_run;
  logic store_job;
  logic store_open;
  logic store_pending;
  logic [7:0] store_count;
  logic [7:0] store_age;
  logic stopping_wait;
  logic [7:0] stop_wait;
  logic late;
  logic [BRANCH_INDEX_W-1:0] branch;
  logic waiting_slot;
  logic [SLOT_LEN_W:0] late_sum;
  logic [LATENCY:0] in_flight;
  logic [8:0] slot_age;
  logic [SLOT_LEN_W:0] pickup_left;

  assign branch = u_seq.branch;
  assign in_flight = {decide_delay, cmd.sched.decide};
  assign stopping_wait = u_seq.state == STATE_ROLLBACK_WAIT || u_seq.state == STATE_STOP;
  assign waiting_slot = u_seq.u_grid.grant_ready || u_seq.u_grid.build_slot_ready;
  assign late_sum = (SLOT_LEN_W + 1)'(u_seq.u_grid.slot_left) + (SLOT_LEN_W + 1)'(stop_wait);
  assign pickup_left = (SLOT_LEN_W + 1)'(u_seq.u_grid.slot_left) + (SLOT_LEN_W + 1)'(slot_age);

  // Count the busy clocks of each bank and the age of a commit or rollback
  assign store_job = cmd.solver.start && cmd.solver.op inside {OP_COMMIT, OP_ROLLBACK};
  assign store_open = store_pending || store_job;
  assign store_age = cmd.solver.start ? '0 : store_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_last <= '0;
      own_before <= '0;
      bank_cmd_last <= '0;
      busy_run <= '0;
      slot_age <= '0;
      store_pending <= 1'b0;
      store_count <= '0;
      stop_wait <= '0;
      late <= 1'b0;
    end else begin
      busy_last  <= swap_busy;
      own_before <= own_last;
      for (int unsigned index = 0; index < NB; index++) begin
        bank_cmd_last[index] <= bank_cmd[index] != '0;
        if (!swap_busy[index]) begin
          busy_run[index] <= '0;
        end else if (busy_run[index] != '1) begin
          busy_run[index] <= busy_run[index] + 1'b1;
        end
      end
      if (u_seq.pickup_adapt || u_seq.pickup_build) begin
        slot_age <= '0;
      end else if (slot_age != '1) begin
        slot_age <= slot_age + 1'b1;
      end
      store_pending <= store_open && !evt.solver.done;
      if (cmd.solver.start) begin
        store_count <= 8'd1;
      end else if (store_count != '1) begin
        store_count <= store_count + 1'b1;
      end
      stop_wait <= (stopping_wait && stop_wait != '1) ? stop_wait + 1'b1 : '0;
      late <= stopping_wait && (late || u_seq.u_grid.boundary_next);
    end
  end

  // Hold the bank and the store to their times. The bank turns busy only
  // after its own command or, for a host command, before the engine has held
  // the branch for two clocks.
  always_comb begin
    if (rst_n && started) begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (swap_busy[index]) assume (32'(busy_run[index]) < SWAP_CLOCKS);
        if (swap_busy[index] && !busy_last[index]) begin
          assume (bank_cmd_last[index] || !own_last[index] || !own_before[index]);
        end
      end
      if (store_open) assume (32'(store_age) <= STORE_CLOCKS);
    end
  end

  // Check that a grant or a build slot never meets one still waiting
  always_comb begin
    if (rst_n && started) begin
      if (evt.sched.valid && evt.sched.grant) assert (!u_seq.u_grid.grant_ready);
      if (u_seq.u_grid.boundary_next) assert (!waiting_slot);
    end
  end

  // Bound the stopping wait by the bank, the ownership age and the store
  always_comb begin
    if (rst_n && started) begin
      assert (32'(branch) < NB && 32'(u_seq.u_grid.grant_branch) < NB);
      assert (32'(u_seq.u_grid.build_slot_branch) < NB);
      assert (u_seq.slot_own == (u_seq.state != STATE_IDLE ? u_seq.branch_hot : '0));
      for (int unsigned index = 0; index < NB; index++) begin
        if (bank_cmd[index] != '0) assert (u_seq.state == STATE_STOP);
      end
      if (cmd.solver.start) assert (!stopping_wait || u_seq.state == STATE_STOP);
      assert ((u_seq.unit_busy[UNIT_SOLVER] && cmd.solver.op inside {OP_COMMIT, OP_ROLLBACK}) ==
              store_open);
      if (u_seq.unit_busy[UNIT_SOLVER]) begin
        assert (store_open != (u_seq.state == STATE_SOLVE || u_seq.state == STATE_LOAD));
      end
      if (u_seq.state == STATE_ROLLBACK_WAIT) begin
        assert (u_seq.own_age[branch] == '1 || stop_wait < 8'(u_seq.own_age[branch]));
        if (swap_busy[branch]) assert (stop_wait <= 8'(busy_run[branch]));
        if (u_seq.unit_busy[UNIT_SOLVER]) assert (store_open && stop_wait <= store_age);
        assert (32'(stop_wait) <= WAIT_CLOCKS);
      end
      if (u_seq.state == STATE_STOP) assert (32'(stop_wait) <= WAIT_CLOCKS + 1);
    end
  end

  // Tie the slot grid to the decides in flight, the waiting slots and the late stop
  always_comb begin
    if (rst_n && started) begin
      if (!u_seq.u_grid.grid_on) assert (u_seq.u_grid.slot_left == '0);
      if (u_seq.working) assert (u_seq.u_grid.grid_on && u_seq.u_grid.slot_left != '0);
      assert ((in_flight & (in_flight - 1'b1)) == '0);
      if (cmd.sched.decide) assert (u_seq.u_grid.slot_left >= SLOT_LEN_W'(MIN_SLOT_LEFT));
      for (int unsigned stage = 0; stage < LATENCY; stage++) begin
        if (decide_delay[stage]) begin
          assert (u_seq.u_grid.grid_on);
          assert (u_seq.u_grid.slot_left >= SLOT_LEN_W'(MIN_SLOT_LEFT - 1 - stage));
        end
      end
      if (cmd.sched.decide || decide_delay != '0) begin
        assert (u_seq.u_grid.grid_on && !waiting_slot && !u_seq.working);
        assert (u_seq.state == STATE_IDLE || late);
      end
      assert (!(u_seq.u_grid.grant_ready && u_seq.u_grid.build_slot_ready));
      if (waiting_slot) begin
        assert (u_seq.u_grid.grid_on && !u_seq.working);
        assert (u_seq.u_grid.slot_left >= SLOT_LEN_W'(PENDING_LEFT));
        assert (u_seq.state == STATE_IDLE || late);
      end
      if (late) assert (u_seq.u_grid.grid_on && late_sum >= (SLOT_LEN_W + 1)'(MIN_SLOT_LEFT));
    end
  end

  // Check that no grant waits and a build slot waits only for a short stop
  always_comb begin
    if (rst_n && started) begin
      assert (!u_seq.u_grid.grant_ready);
      if (u_seq.u_grid.build_slot_ready && u_seq.state != STATE_IDLE) begin
        assert (32'(stop_wait) <= LATE_WAIT);
      end
    end
  end

  // Tie the blocking bank and store to the start of the slot
  always_comb begin
    if (rst_n && started) begin
      if (u_seq.working) assert (pickup_left >= (SLOT_LEN_W + 1)'(PICKUP_LEFT));
      if (u_seq.state != STATE_IDLE) begin
        assert (9'(stop_wait) <= slot_age);
        if (!late) assert (pickup_left >= (SLOT_LEN_W + 1)'(PICKUP_LEFT));
        if (swap_busy[branch]) assert (32'(slot_age) <= 32'(busy_run[branch]) + 2);
        if (store_open && u_seq.state != STATE_STOP) assert (slot_age <= 9'(store_age));
      end
      if (u_seq.state == STATE_ROLLBACK_WAIT && stop_wait >= 8'd2) begin
        assert (32'(slot_age) <= BLOCKED_AGE);
      end
      if (late) assert (32'(stop_wait) <= LATE_WAIT && 32'(slot_age) >= PICKUP_LEFT);
    end
  end

  // Reach a stopping slot that waits for the bank
  always_comb begin
    if (rst_n && started) begin
      cover (u_seq.state == STATE_ROLLBACK_WAIT && swap_busy[branch] && stop_wait > 8'd8);
    end
  end
`endif

endmodule
