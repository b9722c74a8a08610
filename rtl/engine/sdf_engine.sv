// Adaptation engine

module sdf_engine #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches,
    localparam int unsigned   NT  = sdf_pkg::DPD_TERMS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  sdf_pkg::eng_cmd_t                       cmd,
    output sdf_pkg::eng_evt_t                       evt,
    input  sdf_pkg::eng_cfg_t                       eng_cfg,
    // The scheduler uses the weights and the bound, the sequencer the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::sched_cfg_t                     sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sdf_pkg::cap_cfg_t                       cap_cfg,
    input  sdf_pkg::dpd_term_cfg_t [NB-1:0][NT-1:0] term_cfg,
    // Keep the engine's name for the DPD input tap, a reserved word in some tools
    /* verilator lint_off SYMRSVDWORD */
    input  sdf_pkg::iq2_t          [NB-1:0]         reference,
    /* verilator lint_on SYMRSVDWORD */
    input  logic                   [NB-1:0]         gain_unity,
    input  logic                   [   1:0][  31:0] obs_data,
    input  logic                                    obs_valid,
    input  logic                   [NB-1:0]         engine_own,
    input  logic                   [NB-1:0]         bank_swap,
    input  logic                   [NB-1:0]         bank_rollback,
    output sdf_pkg::coef_state_t   [NB-1:0]         coef_state,
    output sdf_pkg::fp32_t                          normalized_error,
    output sdf_pkg::align_result_t                  align_result,
    output sdf_pkg::accum_result_t                  accum_result,
    input  sdf_pkg::mem_req_t                       coef_host_req,
    output sdf_pkg::mem_rsp_t                       coef_host_rsp,
    input  sdf_pkg::mem_req_t                       cap_host_req,
    output sdf_pkg::mem_rsp_t                       cap_host_rsp,
    output sdf_pkg::mem_req_t      [NB-1:0]         bank_req,
    input  sdf_pkg::mem_rsp_t      [NB-1:0]         bank_rsp
);

  import sdf_pkg::*;

  localparam int unsigned BRANCH_W = (NB > 1) ? $clog2(NB) : 1;

  cap_rd_req_t cap_rd_req;
  cap_rd_rsp_t cap_rd_rsp;
  logic pass_request;
  aligned_t stream;
  ws_req_t [WS_BANKS-1:0] accum_ws_req;
  ws_rsp_t accum_ws_rsp;
  ws_req_t build_ws_req;
  ws_rsp_t build_ws_rsp;
  mem_req_t build_bank_req;
  mem_rsp_t build_bank_rsp;
  lut_index_t slot_fit;
  lut_index_t [NB-1:0] stored_fit;
  lut_index_t build_fit;
  lut_held_t [NB-1:0] stored_held;
  lut_held_t build_held;

  // Observation scheduler
  sdf_obs_sched #(
      .CFG(CFG)
  ) u_obs_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(sched_cfg.weight),
      .bound (sched_cfg.bound),
      .req   (cmd.sched),
      .rsp   (evt.sched)
  );

  // Capture buffers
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
      .ctrl      (cmd.cap_ctrl),
      .stat      (evt.cap_stat),
      .rd_req    (cap_rd_req),
      .rd_rsp    (cap_rd_rsp),
      .host_req  (cap_host_req),
      .host_rsp  (cap_host_rsp)
  );

  // Alignment
  sdf_align #(
      .CFG(CFG)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cmd.align),
      .settings    (eng_cfg),
      .done        (evt.align),
      .cap_req     (cap_rd_req),
      .cap_rsp     (cap_rd_rsp),
      .pass_request(pass_request),
      .stream      (stream),
      .result      (align_result)
  );

  // Basis and correlation accumulator, on the lags of its branch
  sdf_basis_accum #(
      .CFG(CFG)
  ) u_basis_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cmd.accum),
      .done        (evt.accum),
      .settings    (eng_cfg),
      .term_cfg    (term_cfg[cmd.accum.branch[BRANCH_W-1:0]]),
      .pass_request(pass_request),
      .stream      (stream),
      .ws_req      (accum_ws_req),
      .ws_rsp      (accum_ws_rsp),
      .result      (accum_result)
  );

  // Fit the LUTs up to the node above the slot's peak, or to the fit node kept with the coefficients
  assign slot_fit = (accum_result.peak_node == '1) ? '1 : accum_result.peak_node + 1'b1;
  assign build_fit = (cmd.build.op == OP_SOLVE) ? slot_fit : stored_fit[cmd.build.branch[BRANCH_W-1:0]];

  // Solver and coefficient store
  sdf_solver #(
      .CFG(CFG)
  ) u_solver (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (cmd.solver),
      .done            (evt.solver),
      .settings        (eng_cfg),
      .accum_result    (accum_result),
      .commit_fit      (slot_fit),
      .commit_held     (build_held),
      .accum_ws_req    (accum_ws_req),
      .accum_ws_rsp    (accum_ws_rsp),
      .build_ws_req    (build_ws_req),
      .build_ws_rsp    (build_ws_rsp),
      .host_req        (coef_host_req),
      .host_rsp        (coef_host_rsp),
      .engine_own      (engine_own),
      .swap            (bank_swap),
      .rollback        (bank_rollback),
      .coef_state      (coef_state),
      .fit_node        (stored_fit),
      .held_node       (stored_held),
      .normalized_error(normalized_error)
  );

  // LUT builder
  sdf_lut_builder #(
      .CFG(CFG)
  ) u_lut_builder (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cmd.build),
      .done     (evt.build),
      .settings (eng_cfg),
      .fit_node (build_fit),
      .held_in  (stored_held[cmd.build.branch[BRANCH_W-1:0]]),
      .clamped  (evt.build_clamped),
      .held_node(build_held),
      .ws_req   (build_ws_req),
      .ws_rsp   (build_ws_rsp),
      .bank_req (build_bank_req),
      .bank_rsp (build_bank_rsp)
  );

  // Steer the builder's writes to the bank of the branch it was started on
  logic [BRANCH_W-1:0] build_branch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_branch <= '0;
    end else if (cmd.build.start) begin
      build_branch <= cmd.build.branch[BRANCH_W-1:0];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      bank_req[b] = (BRANCH_W'(b) == build_branch) ? build_bank_req : '0;
    end
  end

  assign build_bank_rsp = bank_rsp[build_branch];

`ifndef SYNTHESIS
  if (LUT_NODE_MARGIN + 1 >= LUT_ENTRIES) begin : g_margin_check
    $error("sdf_engine: LUT_NODE_MARGIN must leave the node limit below the LUT size");
  end

  assert property (@(posedge clk) disable iff (!rst_n) cmd.build.start |-> 32'(cmd.build.branch) < NB)
  else $error("sdf_engine: build started for a branch that the build does not have");
  assert property (@(posedge clk) disable iff (!rst_n) cmd.accum.start |-> 32'(cmd.accum.branch) < NB)
  else $error("sdf_engine: accumulation started for a branch that the build does not have");
`endif

endmodule
