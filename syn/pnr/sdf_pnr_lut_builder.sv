// LUT builder at reduced size

module sdf_pnr_lut_builder (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  sdf_pkg::eng_start_t                              start,
    output sdf_pkg::eng_done_t                               done,
    input  sdf_pkg::eng_cfg_t                                settings,
    input  logic                [   sdf_pkg::LUT_ADDR_W-1:0] fit_node,
    input  sdf_pkg::lut_held_t                               held_in,
    output logic                [sdf_pkg::CLAMP_COUNT_W-1:0] clamped,
    output sdf_pkg::lut_held_t                               held_node,
    output sdf_pkg::ws_req_t                                 ws_req,
    input  sdf_pkg::ws_rsp_t                                 ws_rsp,
    output sdf_pkg::mem_req_t                                bank_req,
    input  sdf_pkg::mem_rsp_t                                bank_rsp
);

  sdf_lut_builder #(
      .CFG(sdf_pnr_pkg::CFG_REDUCED)
  ) u_lut_builder (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .done     (done),
      .settings (settings),
      .fit_node (fit_node),
      .held_in  (held_in),
      .clamped  (clamped),
      .held_node(held_node),
      .ws_req   (ws_req),
      .ws_rsp   (ws_rsp),
      .bank_req (bank_req),
      .bank_rsp (bank_rsp)
  );

endmodule
