// Register file in a one-branch build

module sdf_ctrl_one_branch_tb (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                  [17:0] paddr,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic                  [31:0] pwdata,
    input  logic                  [ 3:0] pstrb,
    input  logic                  [ 2:0] pprot,
    output logic                         pready,
    output logic                  [31:0] prdata,
    output logic                         pslverr,
    output sdf_pkg::branch_cfg_t  [ 0:0] branch_cfg,
    output sdf_pkg::branch_cmd_t  [ 0:0] branch_cmd,
    input  sdf_pkg::branch_evt_t  [ 0:0] branch_evt,
    input  sdf_pkg::branch_stat_t [ 0:0] branch_stat,
    output sdf_pkg::mem_req_t     [ 0:0] pulse_req,
    input  sdf_pkg::mem_rsp_t     [ 0:0] pulse_rsp,
    output sdf_pkg::mem_req_t     [ 0:0] lut_req,
    input  sdf_pkg::mem_rsp_t     [ 0:0] lut_rsp,
    output logic                  [ 0:0] irq
);

  sdf_ctrl #(
      .CFG(sdf_pkg::CFG_ONE_BRANCH)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .engine_own ('0)
  );

endmodule
