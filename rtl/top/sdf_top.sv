// Silkeborg-DFE top level

module sdf_top #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
  localparam int unsigned NB = CFG.num_branches,
  localparam int unsigned NC = sdf_pkg::NUM_CARRIERS,
  localparam int unsigned SW = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  // Carrier inputs
  input  logic [NB-1:0][NC-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
  input  logic [NB-1:0][NC-1:0]                      s_axis_tvalid,
  output logic [NB-1:0][NC-1:0]                      s_axis_tready,
  // DAC outputs
  output logic [NB-1:0][1:0][sdf_pkg::DATA_W-1:0]    dac_data,
  output logic [NB-1:0]                              dac_valid,
  // Observation path, idle until the adaptation engine is built
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [1:0][sdf_pkg::DATA_W-1:0]            obs_data,
  input  logic                                       obs_valid,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [SW-1:0]                              obs_sw_sel,
  output logic                                       obs_sw_strobe,
  // APB4 slave
  input  logic [CFG.apb_addr_w-1:0]                  paddr,
  input  logic                                       psel,
  input  logic                                       penable,
  input  logic                                       pwrite,
  input  logic [sdf_pkg::DATA_W-1:0]                 pwdata,
  input  logic [3:0]                                 pstrb,
  input  logic [2:0]                                 pprot,
  output logic                                       pready,
  output logic [sdf_pkg::DATA_W-1:0]                 prdata,
  output logic                                       pslverr,
  // Interrupts
  output logic [NB-1:0]                              irq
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
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pprot      (pprot),
    .pready     (pready),
    .prdata     (prdata),
    .pslverr    (pslverr),
    .branch_cfg (branch_cfg),
    .branch_cmd (branch_cmd),
    .branch_evt (branch_evt),
    .branch_stat(branch_stat),
    .pulse_req  (pulse_req),
    .pulse_rsp  (pulse_rsp),
    .lut_req    (lut_req),
    .lut_rsp    (lut_rsp),
    .irq        (irq),
    // No branch is owned until the job sequencer drives ownership
    .engine_own ('0)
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
      .lut_rsp      (lut_rsp[branch])
    );
  end

  // Observation switch idles on branch 0 until the adaptation engine is built
  assign obs_sw_sel = '0;
  assign obs_sw_strobe = 1'b0;

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_branches >= 1 && CFG.num_branches <= MAX_BRANCHES);
  end

  // Arm the reset check after two rising edges. A simulation that starts with
  // reset already low has no reset edge, so flops clear only at a clock edge,
  // and a simulator may see a first edge at time zero.
  int unsigned rising_edges;

  initial rising_edges = 0;

  always @(posedge clk) begin
    if (rising_edges < 2) begin
      rising_edges <= rising_edges + 1;
    end
  end

  assert property (@(negedge clk) rising_edges >= 2 && !rst_sync_n
    |-> s_axis_tready == '0 && !pready && dac_data == '0)
  else $error("sdf_top: port active in reset");
`endif

endmodule
