// Capture at reduced size

module sdf_pnr_capture (
    input  logic                             clk,
    input  logic                             rst_n,
    input  sdf_pkg::iq2_t        [0:0]       reference,
    input  logic                 [0:0]       gain_unity,
    input  logic                 [1:0][31:0] obs_data,
    input  logic                             obs_valid,
    input  sdf_pkg::cap_cfg_t                cfg,
    input  sdf_pkg::eng_start_t              start,
    output sdf_pkg::eng_done_t               done,
    input  sdf_pkg::cap_ctrl_t               ctrl,
    output sdf_pkg::cap_stat_t               stat,
    input  sdf_pkg::cap_rd_req_t             rd_req,
    output sdf_pkg::cap_rd_rsp_t             rd_rsp,
    input  sdf_pkg::mem_req_t                host_req,
    output sdf_pkg::mem_rsp_t                host_rsp
);

  sdf_capture #(
      .CFG(sdf_pnr_pkg::CFG_REDUCED)
  ) u_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .reference (reference),
      .gain_unity(gain_unity),
      .obs_data  (obs_data),
      .obs_valid (obs_valid),
      .cfg       (cfg),
      .start     (start),
      .done      (done),
      .ctrl      (ctrl),
      .stat      (stat),
      .rd_req    (rd_req),
      .rd_rsp    (rd_rsp),
      .host_req  (host_req),
      .host_rsp  (host_rsp)
  );

endmodule
