// Adaptation engine solver

module sdf_solver #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type start_t = sdf_pkg::eng_start_t,
    parameter type done_t = sdf_pkg::eng_done_t,
    parameter type settings_t = sdf_pkg::eng_cfg_t,
    parameter type accum_result_t = sdf_pkg::accum_result_t,
    parameter type ws_req_t = sdf_pkg::ws_req_t,
    parameter type ws_rsp_t = sdf_pkg::ws_rsp_t,
    parameter type host_req_t = sdf_pkg::mem_req_t,
    parameter type host_rsp_t = sdf_pkg::mem_rsp_t,
    parameter type coef_state_t = sdf_pkg::coef_state_t,
    localparam int unsigned NB = CFG.num_branches,
    localparam int unsigned NW = sdf_pkg::WS_BANKS
) (
    input  logic                         clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  start_t                       start,
    output done_t                        done,
    input  settings_t                    settings,
    input  accum_result_t                accum_result,
    input  sdf_pkg::lut_index_t          commit_fit,
    input  sdf_pkg::lut_held_t           commit_held,
    input  ws_req_t             [NW-1:0] accum_ws_req,
    output ws_rsp_t                      accum_ws_rsp,
    input  ws_req_t                      build_ws_req,
    output ws_rsp_t                      build_ws_rsp,
    input  host_req_t                    host_req,
    output host_rsp_t                    host_rsp,
    input  logic                [NB-1:0] engine_own,
    input  logic                [NB-1:0] swap,
    input  logic                [NB-1:0] rollback,
    output coef_state_t         [NB-1:0] coef_state,
    output sdf_pkg::lut_index_t [NB-1:0] fit_node,
    output sdf_pkg::lut_held_t  [NB-1:0] held_node,
    output sdf_pkg::fp32_t               normalized_error
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  logic busy;
  logic solve_busy;
  logic copy_busy;
  logic flush;
  vector_op_t op;
  vector_op_t solve_op;
  vector_op_t copy_op;
  done_t solve_done;
  done_t copy_done;
  cfp32_t ws_rdata;
  cfp32_t store_rdata;
  fp32_t lambda;
  acc_index_t peek_index;
  cfp32_t peek_value;
  logic result_valid;
  logic result_notify;
  acc_index_t result_index;
  cfp32_t result_value;
  logic store_claim;
  logic solve_claim;
  logic copy_claim;
  logic [BRANCH_INDEX_W-1:0] event_branch;
  logic [BRANCH_INDEX_W-1:0] solve_branch;
  logic [BRANCH_INDEX_W-1:0] copy_branch;
  logic clear_pending;
  logic solve_ok;
  logic commit;
  logic commit_half;
  fp32_t commit_error;
  logic op_rollback;

  sdf_solver_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .done            (solve_done),
      .settings        (settings),
      .accum_result    (accum_result),
      .coef_state      (coef_state),
      .busy            (solve_busy),
      .flush           (flush),
      .op              (solve_op),
      .lambda          (lambda),
      .peek_index      (peek_index),
      .peek_value      (peek_value),
      .result_valid    (result_valid),
      .result_notify   (result_notify),
      .result_index    (result_index),
      .result_value    (result_value),
      .store_claim     (solve_claim),
      .branch          (solve_branch),
      .clear_pending   (clear_pending),
      .solve_ok        (solve_ok),
      .normalized_error(normalized_error)
  );

  sdf_solver_copy #(
      .CFG(CFG)
  ) u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .done        (copy_done),
      .basis_count (settings.basis_count),
      .coef_state  (coef_state),
      .solve_ok    (solve_ok),
      .solve_branch(solve_branch),
      .solve_error (normalized_error),
      .busy        (copy_busy),
      .op          (copy_op),
      .ws_rdata    (ws_rdata),
      .store_rdata (store_rdata),
      .store_claim (copy_claim),
      .event_branch(copy_branch),
      .commit      (commit),
      .commit_half (commit_half),
      .commit_error(commit_error),
      .op_rollback (op_rollback)
  );

  // Only one of the two runs at a time, so their outputs merge
  assign busy = solve_busy || copy_busy;
  assign op = solve_op | copy_op;
  assign done = solve_done | copy_done;
  assign store_claim = solve_claim || copy_claim;
  assign event_branch = commit || op_rollback ? copy_branch : solve_branch;

  sdf_solver_datapath u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .op           (op),
      .ws_rdata     (ws_rdata),
      .store_rdata  (store_rdata),
      .lambda       (lambda),
      .peek_index   (peek_index),
      .peek_value   (peek_value),
      .result_valid (result_valid),
      .result_notify(result_notify),
      .result_index (result_index),
      .result_value (result_value)
  );

  sdf_solver_store #(
      .CFG       (CFG),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .host_req     (host_req),
      .host_rsp     (host_rsp),
      .engine_own   (engine_own),
      .swap         (swap),
      .rollback     (rollback),
      .coef_state   (coef_state),
      .claim        (store_claim),
      .access       (op.store_read || op.store_write),
      .access_write (op.store_write),
      .access_addr  (op.store_addr),
      .access_wdata (op.x_operand),
      .access_rdata (store_rdata),
      .event_branch (event_branch),
      .clear_pending(clear_pending),
      .commit       (commit),
      .commit_half  (commit_half),
      .commit_error (commit_error),
      .commit_fit   (commit_fit),
      .commit_held  (commit_held),
      .op_rollback  (op_rollback),
      .fit_node     (fit_node),
      .held_node    (held_node)
  );

  // Give the workspace to the solver while it runs, else to the accumulator or the builder
  localparam int unsigned BANK_ADDR_W = $clog2(WS_BANK_DEPTH);

  logic accum_valid;
  logic ws_enable;
  logic ws_write;
  ws_addr_t ws_addr;
  cfp32_t ws_wdata;
  logic second_enable;
  logic accum_read;
  logic build_read;

  assign accum_valid = accum_ws_req[0].valid || accum_ws_req[1].valid;

  always_comb begin
    if (busy) begin
      ws_enable = op.read || op.write;
      ws_write  = op.write;
      ws_addr   = op.addr;
      ws_wdata  = op.x_operand;
    end else if (accum_valid) begin
      ws_enable = accum_ws_req[0].valid;
      ws_write  = accum_ws_req[0].write;
      ws_addr   = accum_ws_req[0].addr;
      ws_wdata  = accum_ws_req[0].wdata;
    end else begin
      ws_enable = build_ws_req.valid;
      ws_write  = build_ws_req.write;
      ws_addr   = build_ws_req.addr;
      ws_wdata  = build_ws_req.wdata;
    end
  end

  // Only the accumulator sends a second request, always a write
  assign second_enable = !busy && accum_ws_req[1].valid && accum_ws_req[1].write;

  // Steer each request to the bank of its address bit 0
  logic [NW-1:0] bank_enable;
  logic [NW-1:0] bank_write;
  logic [NW-1:0][BANK_ADDR_W-1:0] bank_addr;
  cfp32_t [NW-1:0] bank_wdata;
  cfp32_t [NW-1:0] bank_rdata;
  logic read_bank;

  for (genvar bank = 0; bank < NW; bank++) begin : g_bank
    always_comb begin
      if (second_enable && accum_ws_req[1].addr[0] == 1'(bank)) begin
        bank_enable[bank] = 1'b1;
        bank_write[bank]  = 1'b1;
        bank_addr[bank]   = accum_ws_req[1].addr[WS_ADDR_W-1:1];
        bank_wdata[bank]  = accum_ws_req[1].wdata;
      end else begin
        bank_enable[bank] = ws_enable && ws_addr[0] == 1'(bank);
        bank_write[bank]  = ws_write;
        bank_addr[bank]   = ws_addr[WS_ADDR_W-1:1];
        bank_wdata[bank]  = ws_wdata;
      end
    end

    sdf_ram_sp #(
        .T    (cfp32_t),
        .DEPTH(WS_BANK_DEPTH)
    ) u_workspace (
        .clk  (clk),
        .en   (bank_enable[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank <= 1'b0;
    end else if (ws_enable && !ws_write) begin
      read_bank <= ws_addr[0];
    end
  end

  assign ws_rdata = bank_rdata[read_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_read <= 1'b0;
      build_read <= 1'b0;
    end else begin
      accum_read <= !busy && accum_ws_req[0].valid && !accum_ws_req[0].write;
      build_read <= !busy && !accum_valid && build_ws_req.valid && !build_ws_req.write;
    end
  end

  assign accum_ws_rsp = '{valid: accum_read, rdata: accum_read ? ws_rdata : '0};
  assign build_ws_rsp = '{valid: build_read, rdata: build_read ? ws_rdata : '0};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !accum_valid && !build_ws_req.valid)
  else $error("sdf_solver: workspace request while the solver runs");
  assert property (@(posedge clk) disable iff (!rst_n) !(accum_valid && build_ws_req.valid))
  else $error("sdf_solver: accumulator and builder request the workspace together");
  assert property (@(posedge clk) disable iff (!rst_n) accum_ws_req[1].valid |-> accum_ws_req[1].write)
  else $error("sdf_solver: read on the second accumulator port");
  assert property (@(posedge clk) disable iff (!rst_n) accum_ws_req[0].valid && accum_ws_req[1].valid
      |-> accum_ws_req[0].addr[0] != accum_ws_req[1].addr[0])
  else $error("sdf_solver: two accumulator requests in one bank");
  assert property (@(posedge clk) disable iff (!rst_n) NB <= MAX_BRANCHES)
  else $error("sdf_solver: more branches than the coefficient store holds");
  assert property (@(posedge clk) disable iff (!rst_n) CFG.max_basis <= MAX_BASIS_LIMIT)
  else $error("sdf_solver: basis larger than the workspace holds");
  assert property (@(posedge clk) disable iff (!rst_n) !(solve_busy && copy_busy))
  else $error("sdf_solver: a solve and a copy run together");
`endif

endmodule
