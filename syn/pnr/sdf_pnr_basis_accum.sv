// Basis and correlation accumulator at reduced size

module sdf_pnr_basis_accum (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  sdf_pkg::eng_start_t                             start,
    output sdf_pkg::eng_done_t                              done,
    input  sdf_pkg::eng_cfg_t                               settings,
    input  sdf_pkg::dpd_term_cfg_t [sdf_pkg::DPD_TERMS-1:0] term_cfg,
    output logic                                            pass_request,
    input  sdf_pkg::aligned_t                               stream,
    output sdf_pkg::ws_req_t       [ sdf_pkg::WS_BANKS-1:0] ws_req,
    input  sdf_pkg::ws_rsp_t                                ws_rsp,
    output sdf_pkg::accum_result_t                          result
);

  sdf_basis_accum #(
      .CFG(sdf_pnr_pkg::CFG_REDUCED)
  ) u_basis_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .done        (done),
      .settings    (settings),
      .term_cfg    (term_cfg),
      .pass_request(pass_request),
      .stream      (stream),
      .ws_req      (ws_req),
      .ws_rsp      (ws_rsp),
      .result      (result)
  );

endmodule
