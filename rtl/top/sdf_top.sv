// Silkeborg-DFE top level

module sdf_top #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches,
    localparam int unsigned   NC  = sdf_pkg::NUM_CARRIERS,
    localparam int unsigned   SW  = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // Carrier inputs
    input  logic [             NB-1:0][             NC-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
    input  logic [             NB-1:0][             NC-1:0]                      s_axis_tvalid,
    output logic [             NB-1:0][             NC-1:0]                      s_axis_tready,
    // DAC outputs
    output logic [             NB-1:0][                1:0][sdf_pkg::DATA_W-1:0] dac_data,
    output logic [             NB-1:0]                                           dac_valid,
    // Observation path
    input  logic [                1:0][sdf_pkg::DATA_W-1:0]                      obs_data,
    input  logic                                                                 obs_valid,
    output logic [             SW-1:0]                                           obs_sw_sel,
    output logic                                                                 obs_sw_strobe,
    // APB4 slave
    input  logic [ CFG.apb_addr_w-1:0]                                           paddr,
    input  logic                                                                 psel,
    input  logic                                                                 penable,
    input  logic                                                                 pwrite,
    input  logic [sdf_pkg::DATA_W-1:0]                                           pwdata,
    input  logic [                3:0]                                           pstrb,
    input  logic [                2:0]                                           pprot,
    output logic                                                                 pready,
    output logic [sdf_pkg::DATA_W-1:0]                                           prdata,
    output logic                                                                 pslverr,
    // Interrupts
    output logic [             NB-1:0]                                           irq
);

  import sdf_pkg::*;

  logic rst_sync_n;
  cadence_t cadence;
  branch_cfg_t [NB-1:0] branch_cfg;
  branch_cmd_t [NB-1:0] branch_cmd;
  branch_evt_t [NB-1:0] branch_evt;
  branch_stat_t [NB-1:0] branch_stat;
  mem_req_t [NB-1:0] pulse_req;
  mem_rsp_t [NB-1:0] pulse_rsp;
  mem_req_t [NB-1:0] lut_req;
  mem_rsp_t [NB-1:0] lut_rsp;
  logic [NB-1:0] engine_own;
  eng_cmd_t eng_cmd;
  eng_evt_t eng_evt;
  eng_cfg_t eng_cfg;
  sched_cfg_t sched_cfg;
  cap_cfg_t cap_cfg;
  coef_state_t [NB-1:0] coef_state;
  align_result_t align_result;
  accum_result_t accum_result;
  fp32_t normalized_error;
  mem_req_t coef_host_req;
  mem_rsp_t coef_host_rsp;
  mem_req_t cap_host_req;
  mem_rsp_t cap_host_rsp;
  eng_bank_cmd_t [NB-1:0] bank_cmd;
  iq2_t [NB-1:0] reference;
  logic [NB-1:0] gain_unity;
  logic [NB-1:0] software_swap;
  logic [NB-1:0] software_rollback;
  dpd_term_cfg_t [NB-1:0][DPD_TERMS-1:0] term_cfg;
  mem_req_t [NB-1:0] bank_req;
  mem_rsp_t [NB-1:0] bank_rsp;

  // Synchronized reset release
  sdf_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Input cadence shared by every branch
  sdf_cadence u_cadence (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .cadence(cadence)
  );

  // Register file
  sdf_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .branch_cfg      (branch_cfg),
      .branch_cmd      (branch_cmd),
      .branch_evt      (branch_evt),
      .branch_stat     (branch_stat),
      .pulse_req       (pulse_req),
      .pulse_rsp       (pulse_rsp),
      .lut_req         (lut_req),
      .lut_rsp         (lut_rsp),
      .irq             (irq),
      .engine_own      (engine_own),
      .eng_cmd         (eng_cmd),
      .eng_evt         (eng_evt),
      .eng_cfg         (eng_cfg),
      .sched_cfg       (sched_cfg),
      .cap_cfg         (cap_cfg),
      .coef_state      (coef_state),
      .align_result    (align_result),
      .accum_result    (accum_result),
      .normalized_error(normalized_error),
      .coef_host_req   (coef_host_req),
      .coef_host_rsp   (coef_host_rsp),
      .cap_host_req    (cap_host_req),
      .cap_host_rsp    (cap_host_rsp),
      .bank_cmd        (bank_cmd),
      .obs_sw_sel      (obs_sw_sel),
      .obs_sw_strobe   (obs_sw_strobe)
  );

  // Gather the branch signals that the engine reads
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      gain_unity[b] = branch_stat[b].gain_unity;
      software_swap[b] = branch_cmd[b].swap;
      software_rollback[b] = branch_cmd[b].rollback;
      term_cfg[b] = branch_cfg[b].dpd_term;
    end
  end

  // Adaptation engine
  // The coefficient store hears only the software swaps and rollbacks,
  // because the sequencer sends its own to the solver as operations.
  sdf_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cmd             (eng_cmd),
      .evt             (eng_evt),
      .eng_cfg         (eng_cfg),
      .sched_cfg       (sched_cfg),
      .cap_cfg         (cap_cfg),
      .term_cfg        (term_cfg),
      .reference       (reference),
      .gain_unity      (gain_unity),
      .obs_data        (obs_data),
      .obs_valid       (obs_valid),
      .engine_own      (engine_own),
      .bank_swap       (software_swap),
      .bank_rollback   (software_rollback),
      .coef_state      (coef_state),
      .normalized_error(normalized_error),
      .align_result    (align_result),
      .accum_result    (accum_result),
      .coef_host_req   (coef_host_req),
      .coef_host_rsp   (coef_host_rsp),
      .cap_host_req    (cap_host_req),
      .cap_host_rsp    (cap_host_rsp),
      .bank_req        (bank_req),
      .bank_rsp        (bank_rsp)
  );

  // Branches
  for (genvar branch = 0; branch < NB; branch++) begin : g_branch
    sdf_branch #(
        .CFG(CFG)
    ) u_branch (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .cadence      (cadence),
        .s_axis_tdata (s_axis_tdata[branch]),
        .s_axis_tvalid(s_axis_tvalid[branch]),
        .s_axis_tready(s_axis_tready[branch]),
        .dac_data     (dac_data[branch]),
        .dac_valid    (dac_valid[branch]),
        .cfg          (branch_cfg[branch]),
        .cmd          (branch_cmd[branch]),
        .evt          (branch_evt[branch]),
        .stat         (branch_stat[branch]),
        .pulse_req    (pulse_req[branch]),
        .pulse_rsp    (pulse_rsp[branch]),
        .lut_req      (lut_req[branch]),
        .lut_rsp      (lut_rsp[branch]),
        .reference    (reference[branch]),
        .engine_own   (engine_own[branch]),
        .engine_cmd   (bank_cmd[branch]),
        .engine_req   (bank_req[branch]),
        .engine_rsp   (bank_rsp[branch])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_branches >= 1 && CFG.num_branches <= MAX_BRANCHES);
  end

  // Arm the checks after two rising edges
  logic armed;

  sdf_check_arm u_arm (
      .clk  (clk),
      .armed(armed)
  );

  assert property (@(negedge clk) armed && !rst_sync_n
    |-> s_axis_tready == '0 && !pready && dac_data == '0)
  else $error("sdf_top: port active in reset");
`endif

endmodule
