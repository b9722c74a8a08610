// Adaptation engine LUT builder

module sdf_lut_builder #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type start_t = sdf_pkg::eng_start_t,
    parameter type done_t = sdf_pkg::eng_done_t,
    parameter type settings_t = sdf_pkg::eng_cfg_t,
    parameter type ws_req_t = sdf_pkg::ws_req_t,
    parameter type ws_rsp_t = sdf_pkg::ws_rsp_t,
    parameter type bank_req_t = sdf_pkg::mem_req_t,
    parameter type bank_rsp_t = sdf_pkg::mem_rsp_t
) (
    input  logic                                            clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The builder needs neither the capture fields of a start command, nor
    // the settings of the other units, nor read data from the bank
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_t                                          start,
    output done_t                                           done,
    input  settings_t                                       settings,
    input  logic               [   sdf_pkg::LUT_ADDR_W-1:0] fit_node,
    input  sdf_pkg::lut_held_t                              held_in,
    output logic               [sdf_pkg::CLAMP_COUNT_W-1:0] clamped,
    output sdf_pkg::lut_held_t                              held_node,
    output ws_req_t                                         ws_req,
    input  ws_rsp_t                                         ws_rsp,
    output bank_req_t                                       bank_req,
    input  bank_rsp_t                                       bank_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  import sdf_pkg::*;
  import sdf_solver_pkg::MUL_LATENCY;
  import sdf_solver_pkg::ADD_LATENCY;
  import sdf_solver_pkg::RECIP_LATENCY;

  localparam int unsigned NT = CFG.max_basis;
  localparam int unsigned TERM_W = BASIS_INDEX_W;

  // Entries of a group share the adder loop, one issue per clock
  localparam int unsigned GROUP_SIZE = ADD_LATENCY;
  localparam int unsigned SLOT_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_W = LUT_ADDR_W - SLOT_W;
  localparam int unsigned GROUP_INDEX_W = TERM_INDEX_W + GROUP_W;
  localparam int unsigned LAST_GROUP = DPD_TERMS * (LUT_ENTRIES / GROUP_SIZE) - 1;
  localparam int unsigned ENTRY_INDEX_W = TERM_INDEX_W + LUT_ADDR_W;
  localparam int unsigned LAST_ENTRY = DPD_TERMS * LUT_ENTRIES - 1;

  // Pipeline stages counted from the schedule register
  localparam int unsigned MUL_STAGE = 2;
  localparam int unsigned ADD_STAGE = MUL_STAGE + MUL_LATENCY;
  localparam int unsigned SUM_STAGE = ADD_STAGE + ADD_LATENCY;
  localparam int unsigned ROUND_LATENCY = 2;
  localparam int unsigned ROUND_STAGE = SUM_STAGE + ROUND_LATENCY;
  localparam int unsigned LARGER_STAGE = SUM_STAGE + 1;
  localparam int unsigned FACTOR_STAGE = LARGER_STAGE + RECIP_LATENCY + MUL_LATENCY;
  localparam int unsigned CLAMP_STAGE = FACTOR_STAGE + MUL_LATENCY + ROUND_LATENCY;
  localparam int unsigned PUSH_STAGE = CLAMP_STAGE + 1;

  // The largest entry magnitude 131071 / 65536
  localparam fp32_t CLAMP_SCALE = 32'h3FFF_FF80;

  // Exponent field of 2^126, from which a sum is invalid
  localparam logic [7:0] INVALID_EXP = 8'd253;

  // Entry queue in front of the bank port, deep enough to cover the pipeline
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [WS_ADDR_W-1:0] COEF_BASE = WS_ADDR_W'(WS_COEF_BASE);

  typedef logic [TERM_W-1:0] term_index_t;
  typedef logic [NT-1:0] term_mask_t;
  typedef logic [TERM_INDEX_W-1:0] lut_index_t;
  typedef logic [ENTRY_INDEX_W-1:0] entry_index_t;
  typedef logic [GROUP_INDEX_W-1:0] group_index_t;
  typedef fp32_t [LUT_ENTRIES-1:0] power_row_t;
  typedef power_row_t [MAX_POWER:0] power_table_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BUILD,
    ST_DRAIN
  } state_e;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic fitted;
  } step_ctrl_t;

  typedef struct packed {
    logic saturated;
    logic signed [LUT_W-1:0] q;
    logic signed [LUT_W-1:0] i;
  } rounded_t;

  typedef struct packed {
    logic diverging;
    logic clamped;
    logic signed [LUT_W-1:0] q;
    logic signed [LUT_W-1:0] i;
  } queue_entry_t;

  // Count the significant bits of a constant
  function automatic int unsigned bit_length(longint unsigned number);
    int unsigned length = 0;
    for (int unsigned position = 0; position < 64; position++) begin
      if (number >> position != 0) begin
        length = position + 1;
      end
    end
    return length;
  endfunction

  // Build P[k] = fl(P[k-1] * i / 64) for every node. The division is exact
  // and no power falls below 2^-42, so rounding the integer product to 24
  // bits, ties to even, matches the FP32 multiplier bit for bit.
  function automatic power_table_t node_powers();
    power_table_t table_value;
    longint unsigned mant;
    longint unsigned rest;
    longint unsigned half;
    int exponent;
    int unsigned shift;
    int unsigned length;
    for (int unsigned node = 0; node < LUT_ENTRIES; node++) begin
      table_value[0][node] = 32'h3F80_0000;
      mant = longint'(node);
      exponent = -int'(LUT_ADDR_W);
      for (int unsigned power = 1; power <= MAX_POWER; power++) begin
        if (power > 1) begin
          mant = mant * longint'(node);
          exponent = exponent - int'(LUT_ADDR_W);
          length = bit_length(mant);
          if (length > 24) begin
            shift = length - 24;
            rest = mant & ((64'd1 << shift) - 1);
            half = 64'd1 << (shift - 1);
            mant = mant >> shift;
            exponent = exponent + int'(shift);
            if (rest > half || (rest == half && mant[0])) begin
              mant = mant + 1;
            end
            if (mant == 64'd1 << 24) begin
              mant = mant >> 1;
              exponent = exponent + 1;
            end
          end
        end
        if (mant == 0) begin
          table_value[power][node] = '0;
        end else begin
          length = bit_length(mant);
          table_value[power][node] = {
            1'b0, 8'(exponent + int'(length) + 126), 23'(mant << (24 - length))
          };
        end
      end
    end
    return table_value;
  endfunction

  localparam power_table_t NODE_POWER = node_powers();

  // Pick the lowest term of a mask
  function automatic term_index_t lowest(term_mask_t mask);
    term_index_t index = '0;
    for (int position = NT - 1; position >= 0; position--) begin
      if (mask[position]) begin
        index = TERM_W'(position);
      end
    end
    return index;
  endfunction

  state_e state;
  logic running;
  logic stop;
  logic finish;
  outcome_e finish_outcome;

  assign running = state == ST_BUILD;

  // Settings of the build, with the node limit min(F + M, 63)
  basis_term_t [NT-1:0] basis;
  term_mask_t used;
  logic [LUT_ADDR_W-1:0] fit;
  lut_held_t held_limit;
  logic [LUT_ADDR_W-1:0] last_node;
  logic [LUT_ADDR_W:0] reach;

  assign reach = {1'b0, fit_node} + (LUT_ADDR_W + 1)'(LUT_NODE_MARGIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis <= '0;
      used <= '0;
      fit <= '0;
      held_limit <= '0;
      last_node <= '0;
    end else if (state == ST_IDLE && start.start && !start.cancel) begin
      for (int unsigned term = 0; term < NT; term++) begin
        basis[term] <= settings.basis[term];
        used[term]  <= term < 32'(settings.basis_count);
      end
      fit <= fit_node;
      held_limit <= held_in;
      last_node <= reach[LUT_ADDR_W] ? '1 : reach[LUT_ADDR_W-1:0];
    end
  end

  // Schedule groups of entries
  group_index_t next_group;
  logic groups_left;
  lut_index_t next_lut;
  term_mask_t next_mask;
  term_index_t next_term;
  term_mask_t next_rest;
  logic [CREDIT_W-1:0] credits;
  logic group_issue;

  logic sched_valid;
  logic sched_first;
  logic sched_last;
  logic sched_zero;
  term_index_t sched_term;
  logic [BASIS_POWER_W-1:0] sched_power;
  logic [GROUP_W-1:0] sched_group;
  logic [SLOT_W-1:0] sched_slot;
  logic [LUT_ADDR_W-1:0] sched_node;
  lut_index_t sched_lut;
  term_mask_t sched_rest;

  logic step_end;
  logic more_terms;
  term_index_t rest_term;

  assign next_lut = next_group[GROUP_INDEX_W-1-:TERM_INDEX_W];

  always_comb begin
    for (int unsigned term = 0; term < NT; term++) begin
      next_mask[term] = used[term] && 32'(basis[term].term) == 32'(next_lut);
    end
  end

  assign next_term = lowest(next_mask);
  assign next_rest = next_mask & ~(term_mask_t'(1) << next_term);
  assign rest_term = lowest(sched_rest);
  assign step_end = !sched_valid || sched_slot == SLOT_W'(GROUP_SIZE - 1);
  assign more_terms = sched_valid && !sched_last;
  assign group_issue = running && step_end && !more_terms && groups_left &&
      credits >= CREDIT_W'(GROUP_SIZE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_group  <= '0;
      groups_left <= 1'b0;
      sched_valid <= 1'b0;
      sched_first <= 1'b0;
      sched_last  <= 1'b0;
      sched_zero  <= 1'b0;
      sched_term  <= '0;
      sched_power <= '0;
      sched_group <= '0;
      sched_lut   <= '0;
      sched_slot  <= '0;
      sched_rest  <= '0;
    end else if (state == ST_IDLE && start.start && !start.cancel) begin
      next_group  <= '0;
      groups_left <= 1'b1;
    end else if (!running || stop) begin
      groups_left <= 1'b0;
      sched_valid <= 1'b0;
    end else if (!step_end) begin
      sched_slot <= sched_slot + 1'b1;
    end else if (more_terms) begin
      // Next term of the same group
      sched_slot  <= '0;
      sched_first <= 1'b0;
      sched_last  <= (sched_rest & ~(term_mask_t'(1) << rest_term)) == '0;
      sched_term  <= rest_term;
      sched_power <= basis[rest_term].power;
      sched_rest  <= sched_rest & ~(term_mask_t'(1) << rest_term);
    end else if (group_issue) begin
      // First term of the next group, or one zero step for an empty LUT
      sched_valid <= 1'b1;
      sched_slot  <= '0;
      sched_first <= 1'b1;
      sched_last  <= next_rest == '0;
      sched_zero  <= next_mask == '0;
      sched_term  <= next_term;
      sched_power <= basis[next_term].power;
      sched_group <= next_group[GROUP_W-1:0];
      sched_lut   <= next_lut;
      sched_rest  <= next_rest;
      next_group  <= next_group + 1'b1;
      groups_left <= next_group != GROUP_INDEX_W'(LAST_GROUP);
    end else begin
      sched_valid <= 1'b0;
    end
  end

  assign ws_req = '{
          valid: sched_valid && !sched_zero,
          write: 1'b0,
          addr: COEF_BASE + WS_ADDR_W'(sched_term),
          wdata: '0
      };

  // Carry the step flags along the pipeline
  step_ctrl_t [PUSH_STAGE:1] ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else if (!running || stop) begin
      ctrl <= '0;
    end else begin
      ctrl[1] <= '{
          valid: sched_valid,
          first: sched_first,
          last: sched_last,
          fitted: sched_node <= fit && {1'b0, sched_node} < held_limit[sched_lut]
      };
      for (int unsigned stage = 2; stage <= PUSH_STAGE; stage++) begin
        ctrl[stage] <= ctrl[stage-1];
      end
    end
  end

  // Look up the node power, holding the nodes above the limit at the limit
  logic [LUT_ADDR_W-1:0] power_node;
  logic zero_1;
  fp32_t power_1;
  cfp32_t coef_2;
  fp32_t power_2;

  assign sched_node = {sched_group, sched_slot};
  assign power_node = (sched_node > last_node) ? last_node : sched_node;

  always_ff @(posedge clk) begin
    zero_1  <= sched_zero;
    power_1 <= NODE_POWER[sched_power][power_node];
    coef_2  <= zero_1 ? '0 : ws_rsp.rdata;
    power_2 <= power_1;
  end

  // Multiply and accumulate in term order
  cfp32_t product;
  cfp32_t sum;
  cfp32_t addend;

  sdf_fp_mul u_mul_re (
      .clk(clk),
      .a  (coef_2.re),
      .b  (power_2),
      .y  (product.re)
  );

  sdf_fp_mul u_mul_im (
      .clk(clk),
      .a  (coef_2.im),
      .b  (power_2),
      .y  (product.im)
  );

  assign addend = ctrl[ADD_STAGE].first ? '0 : sum;

  sdf_fp_add u_add_re (
      .clk     (clk),
      .a       (addend.re),
      .b       (product.re),
      .subtract(1'b0),
      .y       (sum.re)
  );

  sdf_fp_add u_add_im (
      .clk     (clk),
      .a       (addend.im),
      .b       (product.im),
      .subtract(1'b0),
      .y       (sum.im)
  );

  // Round both parts to Q2.16
  logic signed [LUT_W-1:0] round_i;
  logic signed [LUT_W-1:0] round_q;
  logic over_i;
  logic over_q;
  rounded_t rounded_late;

  sdf_lut_builder_round u_round_re (
      .clk      (clk),
      .value    (sum.re),
      .entry    (round_i),
      .saturated(over_i)
  );

  sdf_lut_builder_round u_round_im (
      .clk      (clk),
      .value    (sum.im),
      .entry    (round_q),
      .saturated(over_q)
  );

  sdf_delay #(
      .T    (rounded_t),
      .DELAY(CLAMP_STAGE - ROUND_STAGE)
  ) u_rounded_delay (
      .clk (clk),
      .din ('{saturated: over_i || over_q, q: round_q, i: round_i}),
      .dout(rounded_late)
  );

  // Mark a NaN, an infinity or a magnitude of 2^126 and more
  logic invalid_late;

  sdf_delay #(
      .T    (logic),
      .DELAY(CLAMP_STAGE - SUM_STAGE)
  ) u_invalid_delay (
      .clk (clk),
      .din (sum.re[30:23] >= INVALID_EXP || sum.im[30:23] >= INVALID_EXP),
      .dout(invalid_late)
  );

  // Scale both parts by 131071 / 65536 over the larger magnitude
  fp32_t  larger;
  fp32_t  inverse;
  fp32_t  factor;
  cfp32_t sum_late;
  cfp32_t scaled;

  always_ff @(posedge clk) begin
    larger <= {1'b0, (sum.re[30:0] >= sum.im[30:0]) ? sum.re[30:0] : sum.im[30:0]};
  end

  // Only the value is used, and a sum that needs no clamp may feed it a
  // zero or a small value that the reciprocal's input check would refuse
  /* verilator lint_off PINCONNECTEMPTY */
  sdf_fp_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .valid_in (1'b0),
      .a        (larger),
      .valid_out(),
      .y        (inverse)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sdf_fp_mul u_factor (
      .clk(clk),
      .a  (CLAMP_SCALE),
      .b  (inverse),
      .y  (factor)
  );

  sdf_delay #(
      .T    (cfp32_t),
      .DELAY(FACTOR_STAGE - SUM_STAGE)
  ) u_sum_delay (
      .clk (clk),
      .din (sum),
      .dout(sum_late)
  );

  sdf_fp_mul u_scale_re (
      .clk(clk),
      .a  (sum_late.re),
      .b  (factor),
      .y  (scaled.re)
  );

  sdf_fp_mul u_scale_im (
      .clk(clk),
      .a  (sum_late.im),
      .b  (factor),
      .y  (scaled.im)
  );

  // The clamped parts stay within 131071, so the range flags are not needed
  logic signed [LUT_W-1:0] clamp_i;
  logic signed [LUT_W-1:0] clamp_q;

  /* verilator lint_off PINCONNECTEMPTY */
  sdf_lut_builder_round u_clamp_re (
      .clk      (clk),
      .value    (scaled.re),
      .entry    (clamp_i),
      .saturated()
  );

  sdf_lut_builder_round u_clamp_im (
      .clk      (clk),
      .value    (scaled.im),
      .entry    (clamp_q),
      .saturated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pick the entry and its flags
  localparam logic signed [LUT_W-1:0] CLAMP_FLOOR = -LUT_W'((1 << (LUT_W - 1)) - 1);

  queue_entry_t finished;

  always_ff @(posedge clk) begin
    if (invalid_late) begin
      finished <= '{diverging: 1'b1, clamped: 1'b0, q: '0, i: '0};
    end else if (rounded_late.saturated) begin
      finished <= '{
          diverging: ctrl[CLAMP_STAGE].fitted,
          clamped: 1'b1,
          q: (clamp_q < CLAMP_FLOOR) ? CLAMP_FLOOR : clamp_q,
          i: (clamp_i < CLAMP_FLOOR) ? CLAMP_FLOOR : clamp_i
      };
    end else begin
      finished <= '{diverging: 1'b0, clamped: 1'b0, q: rounded_late.q, i: rounded_late.i};
    end
  end

  // Queue the finished entries
  queue_entry_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W:0] queue_write;
  logic [QUEUE_PTR_W:0] queue_read;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_PTR_W:0] queue_count;
  queue_entry_t queue_head;

  assign queue_push  = ctrl[PUSH_STAGE].valid && ctrl[PUSH_STAGE].last;
  assign queue_empty = queue_write == queue_read;
  assign queue_full  = queue_write == {~queue_read[QUEUE_PTR_W], queue_read[QUEUE_PTR_W-1:0]};
  assign queue_head  = queue[queue_read[QUEUE_PTR_W-1:0]];
  assign queue_count = queue_write - queue_read;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_write[QUEUE_PTR_W-1:0]] <= finished;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      credits     <= '0;
    end else if (!running || stop) begin
      queue_write <= '0;
      queue_read  <= '0;
      credits     <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      queue_write <= queue_write + QUEUE_PTR_W'(queue_push);
      queue_read  <= queue_read + QUEUE_PTR_W'(queue_pop);
      credits     <= credits + CREDIT_W'(queue_pop) - (group_issue ? CREDIT_W'(GROUP_SIZE) : '0);
    end
  end

  // Write I, then Q, of every entry
  logic request_valid;
  logic request_part;
  entry_index_t request_entry;
  logic signed [LUT_W-1:0] request_data;
  logic signed [LUT_W-1:0] pending_q;
  logic diverging;
  logic [CLAMP_COUNT_W-1:0] clamp_count;
  logic clamp_run;
  lut_held_t held_from;
  entry_index_t head_entry;
  logic [LUT_ADDR_W-1:0] head_node;
  lut_index_t head_lut;
  logic accepted;
  logic refused;

  assign accepted = request_valid && bank_rsp.ready;
  assign refused = accepted && bank_rsp.error;
  assign queue_pop = running && !refused && !queue_empty && (!request_valid ||
      accepted && request_part);
  assign finish = running && accepted && request_part && !queue_pop &&
      request_entry == ENTRY_INDEX_W'(LAST_ENTRY);
  assign stop = running && (start.cancel || refused || finish);

  // Name the entry that the next pop presents
  assign head_entry = request_valid ? request_entry + 1'b1 : request_entry;
  assign head_node = head_entry[LUT_ADDR_W-1:0];
  assign head_lut = head_entry[ENTRY_INDEX_W-1-:TERM_INDEX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request_part  <= 1'b0;
      request_entry <= '0;
      request_data  <= '0;
      pending_q     <= '0;
      diverging     <= 1'b0;
      clamp_count   <= '0;
      clamp_run     <= 1'b0;
      held_from     <= '{default: held_node_t'(LUT_ENTRIES)};
    end else if (state == ST_IDLE && start.start && !start.cancel) begin
      request_entry <= '0;
      diverging     <= 1'b0;
      clamp_count   <= '0;
      clamp_run     <= 1'b0;
      held_from     <= '{default: held_node_t'(LUT_ENTRIES)};
    end else if (state == ST_DRAIN || stop) begin
      // A presented write is held until its response, even on a cancel
      if (accepted) begin
        request_valid <= 1'b0;
      end
    end else if (queue_pop) begin
      request_valid <= 1'b1;
      request_part  <= 1'b0;
      request_data  <= queue_head.i;
      pending_q     <= queue_head.q;
      diverging     <= diverging || queue_head.diverging;
      clamp_count   <= clamp_count + CLAMP_COUNT_W'(queue_head.clamped);

      // Track where the run of clamped entries that ends at node 63 starts
      clamp_run     <= queue_head.clamped;
      if (!queue_head.clamped) begin
        held_from[head_lut] <= {1'b0, last_node} + 1'b1;
      end else if (!clamp_run || head_node == '0) begin
        held_from[head_lut] <= {1'b0, head_node};
      end
      if (request_valid) begin
        request_entry <= request_entry + 1'b1;
      end
    end else if (accepted && !request_part) begin
      request_part <= 1'b1;
      request_data <= pending_q;
    end else if (accepted) begin
      request_valid <= 1'b0;
      request_entry <= request_entry + 1'b1;
    end
  end

  assign bank_req = '{
          valid: request_valid,
          write: 1'b1,
          addr: MEM_ADDR_W'({1'b0, request_entry, request_part}),
          wdata: DATA_W'(request_data)
      };

  // Sequence the build
  assign finish_outcome = refused || diverging ? OUTCOME_DIVERGING : OUTCOME_OK;
  assign clamped = clamp_count;

  assign held_node = held_from;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      done  <= '{done: 1'b0, outcome: OUTCOME_OK};
    end else begin
      done <= '{done: 1'b0, outcome: OUTCOME_OK};
      case (state)
        ST_IDLE: begin
          if (start.start && !start.cancel) begin
            state <= ST_BUILD;
          end
        end
        ST_BUILD: begin
          if (start.cancel) begin
            state <= request_valid && !accepted ? ST_DRAIN : ST_IDLE;
          end else if (refused || finish) begin
            state <= ST_IDLE;
            done  <= '{done: 1'b1, outcome: finish_outcome};
          end
        end
        ST_DRAIN: begin
          if (accepted) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LUT_ENTRIES % GROUP_SIZE == 0 && 1 << SLOT_W == GROUP_SIZE)
    else $error("sdf_lut_builder: the adder latency must divide the LUT into groups");
    assert (NT <= MAX_BASIS_LIMIT)
    else $error("sdf_lut_builder: more basis terms than the workspace holds");
  end

  // Engine port handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_req.valid && !bank_rsp.ready |=> bank_req.valid && $stable(
      bank_req
  ))
  else $error("sdf_lut_builder: bank request changed before its response");
  assert property (@(posedge clk) disable iff (!rst_n) bank_rsp.ready |-> bank_req.valid)
  else $error("sdf_lut_builder: bank response without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_req.valid |-> bank_req.write && bank_req.addr[MEM_ADDR_W-1:ENTRY_INDEX_W+1] == '0 &&
      32'(bank_req.addr[ENTRY_INDEX_W:LUT_ADDR_W+1]) < DPD_TERMS)
  else $error("sdf_lut_builder: bank request outside the shadow bank");
  assert property (@(posedge clk) disable iff (!rst_n) bank_req.valid |-> state != ST_IDLE)
  else $error("sdf_lut_builder: bank request while idle");

  // Control interface and workspace
  assert property (@(posedge clk) disable iff (!rst_n) start.start |-> state == ST_IDLE)
  else $error("sdf_lut_builder: start while not idle");
  assert property (@(posedge clk) disable iff (!rst_n) ws_req.valid |-> running && !ws_req.write)
  else $error("sdf_lut_builder: workspace request outside a build");
  assert property (@(posedge clk) disable iff (!rst_n) running && !stop && $past(
      running && ws_req.valid
  ) |-> ws_rsp.valid)
  else $error("sdf_lut_builder: workspace read not answered in one clock");

  // Entry queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("sdf_lut_builder: entry queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("sdf_lut_builder: entry queue underflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> 32'(credits) + 32'(queue_count) <= QUEUE_DEPTH)
  else $error("sdf_lut_builder: entry queue credits lost");
  assert property (@(posedge clk) disable iff (!rst_n) done.done |-> state == ST_IDLE)
  else $error("sdf_lut_builder: done while running");
`endif

endmodule
