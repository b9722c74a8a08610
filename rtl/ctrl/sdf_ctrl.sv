// Register file

module sdf_ctrl #(
    parameter  sdf_pkg::cfg_t CFG         = sdf_pkg::CFG_DEFAULT,
    parameter  type           pulse_req_t = sdf_pkg::mem_req_t,
    parameter  type           pulse_rsp_t = sdf_pkg::mem_rsp_t,
    parameter  type           lut_req_t   = sdf_pkg::mem_req_t,
    parameter  type           lut_rsp_t   = sdf_pkg::mem_rsp_t,
    parameter  type           coef_req_t  = sdf_pkg::mem_req_t,
    parameter  type           coef_rsp_t  = sdf_pkg::mem_rsp_t,
    parameter  type           cap_req_t   = sdf_pkg::mem_req_t,
    parameter  type           cap_rsp_t   = sdf_pkg::mem_rsp_t,
    localparam int unsigned   NB          = CFG.num_branches,
    localparam int unsigned   SW          = (NB > 1) ? $clog2(NB) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                   [ CFG.apb_addr_w-1:0] paddr,
    input  logic                                         psel,
    input  logic                                         penable,
    input  logic                                         pwrite,
    input  logic                   [sdf_pkg::DATA_W-1:0] pwdata,
    input  logic                   [                3:0] pstrb,
    input  logic                   [                2:0] pprot,
    output logic                                         pready,
    output logic                   [sdf_pkg::DATA_W-1:0] prdata,
    output logic                                         pslverr,
    output sdf_pkg::branch_cfg_t   [             NB-1:0] branch_cfg,
    output sdf_pkg::branch_cmd_t   [             NB-1:0] branch_cmd,
    input  sdf_pkg::branch_evt_t   [             NB-1:0] branch_evt,
    input  sdf_pkg::branch_stat_t  [             NB-1:0] branch_stat,
    output pulse_req_t             [             NB-1:0] pulse_req,
    input  pulse_rsp_t             [             NB-1:0] pulse_rsp,
    output lut_req_t               [             NB-1:0] lut_req,
    input  lut_rsp_t               [             NB-1:0] lut_rsp,
    output logic                   [             NB-1:0] irq,
    output logic                   [             NB-1:0] engine_own,
    output sdf_pkg::eng_cmd_t                            eng_cmd,
    input  sdf_pkg::eng_evt_t                            eng_evt,
    output sdf_pkg::eng_cfg_t                            eng_cfg,
    output sdf_pkg::sched_cfg_t                          sched_cfg,
    output sdf_pkg::cap_cfg_t                            cap_cfg,
    input  sdf_pkg::coef_state_t   [             NB-1:0] coef_state,
    input  sdf_pkg::align_result_t                       align_result,
    input  sdf_pkg::accum_result_t                       accum_result,
    input  sdf_pkg::fp32_t                               normalized_error,
    output coef_req_t                                    coef_host_req,
    input  coef_rsp_t                                    coef_host_rsp,
    output cap_req_t                                     cap_host_req,
    input  cap_rsp_t                                     cap_host_rsp,
    output sdf_pkg::eng_bank_cmd_t [             NB-1:0] bank_cmd,
    output logic                   [             SW-1:0] obs_sw_sel,
    output logic                                         obs_sw_strobe
);

  import sdf_pkg::*;

  logic [NB-1:0] build_request;
  logic [NB-1:0] swap_busy;
  logic [NB-1:0] tripped;
  logic [NB-1:0] soft_reset;
  eng_cmd_t sequencer_cmd;
  eng_slot_stat_t slot_stat;
  eng_branch_stat_t [NB-1:0] readback;
  eng_branch_evt_t [NB-1:0] eng_branch_evt;
  logic [NB-1:0] slot_ok;
  eng_slot_end_t [NB-1:0] slot_end;
  logic [NB-1:0] slot_copy;
  eng_cfg_t live_cfg;
  coef_state_t [NB-1:0] coef_view;
  coef_req_t window_req;

  // Registers and windows
  sdf_ctrl_regs #(
      .CFG        (CFG),
      .pulse_req_t(pulse_req_t),
      .pulse_rsp_t(pulse_rsp_t),
      .lut_req_t  (lut_req_t),
      .lut_rsp_t  (lut_rsp_t),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .cap_req_t  (cap_req_t),
      .cap_rsp_t  (cap_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .branch_cfg    (branch_cfg),
      .branch_cmd    (branch_cmd),
      .branch_evt    (branch_evt),
      .branch_stat   (branch_stat),
      .pulse_req     (pulse_req),
      .pulse_rsp     (pulse_rsp),
      .lut_req       (lut_req),
      .lut_rsp       (lut_rsp),
      .irq           (irq),
      .engine_own    (engine_own),
      .eng_cfg       (live_cfg),
      .sched_cfg     (sched_cfg),
      .cap_cfg       (cap_cfg),
      .build_request (build_request),
      .sequencer_cmd (sequencer_cmd),
      .eng_cmd       (eng_cmd),
      .cap_stat      (eng_evt.cap_stat),
      .slot_stat     (slot_stat),
      .readback      (readback),
      .eng_branch_evt(eng_branch_evt),
      .slot_ok       (slot_ok),
      .slot_end      (slot_end),
      .slot_copy     (slot_copy),
      .coef_state    (coef_view),
      .coef_host_req (window_req),
      .coef_host_rsp (coef_host_rsp),
      .cap_host_req  (cap_host_req),
      .cap_host_rsp  (cap_host_rsp)
  );

  // Branch levels for the sequencer
  for (genvar branch = 0; branch < NB; branch++) begin : g_level
    assign swap_busy[branch]  = branch_stat[branch].swap_busy;
    assign tripped[branch]    = branch_stat[branch].tripped;
    assign soft_reset[branch] = branch_cfg[branch].soft_reset;
  end

  // Show the coefficient state that goes with the active table
  for (genvar branch = 0; branch < NB; branch++) begin : g_view
    assign coef_view[branch] = readback[branch].coef;
  end

  // Hold a coefficient window access while its branch's bank swaps
  localparam int unsigned COEF_BRANCH_LSB = 8;

  logic window_branch_busy;

  always_comb begin
    window_branch_busy = 1'b0;
    for (int unsigned index = 0; index < NB; index++) begin
      if (window_req.addr[COEF_BRANCH_LSB+:BRANCH_INDEX_W] == BRANCH_INDEX_W'(index)) begin
        window_branch_busy = swap_busy[index];
      end
    end
    coef_host_req = window_req;
    coef_host_req.valid = window_req.valid && !window_branch_busy;
  end

  // Job sequencer
  sdf_job_seq #(
      .CFG(CFG)
  ) u_job_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_cfg       (sched_cfg),
      .cap_cfg         (cap_cfg),
      .eng_cfg         (live_cfg),
      .slot_cfg        (eng_cfg),
      .cmd             (sequencer_cmd),
      .evt             (eng_evt),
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
      .branch_evt      (eng_branch_evt),
      .slot_ok         (slot_ok),
      .slot_end        (slot_end),
      .slot_copy       (slot_copy),
      .slot_stat       (slot_stat),
      .obs_sw_sel      (obs_sw_sel),
      .obs_sw_strobe   (obs_sw_strobe)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) build_request != '0 |-> (build_request & $past(
      engine_own
  )) == '0)
  else $error("sdf_ctrl: build sent for a branch that the engine owns");

  // A request that reached the solver stays until its answer
  assert property (@(posedge clk) disable iff (!rst_n) coef_host_req.valid && !coef_host_rsp.ready |=>
      coef_host_req.valid)
  else $error("sdf_ctrl: coefficient window request withdrawn by the swap hold");
`endif

endmodule
