// Solver at reduced size

module sdf_pnr_solver (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  sdf_pkg::eng_start_t                            start,
    output sdf_pkg::eng_done_t                             done,
    input  sdf_pkg::eng_cfg_t                              settings,
    input  sdf_pkg::accum_result_t                         accum_result,
    input  sdf_pkg::lut_index_t                            commit_fit,
    input  sdf_pkg::lut_held_t                             commit_held,
    input  sdf_pkg::ws_req_t       [sdf_pkg::WS_BANKS-1:0] accum_ws_req,
    output sdf_pkg::ws_rsp_t                               accum_ws_rsp,
    input  sdf_pkg::ws_req_t                               build_ws_req,
    output sdf_pkg::ws_rsp_t                               build_ws_rsp,
    input  sdf_pkg::mem_req_t                              host_req,
    output sdf_pkg::mem_rsp_t                              host_rsp,
    input  logic                   [                  0:0] engine_own,
    input  logic                   [                  0:0] swap,
    input  logic                   [                  0:0] rollback,
    output sdf_pkg::coef_state_t   [                  0:0] coef_state,
    output sdf_pkg::lut_index_t    [                  0:0] fit_node,
    output sdf_pkg::lut_held_t     [                  0:0] held_node,
    output sdf_pkg::fp32_t                                 normalized_error
);

  sdf_solver #(
      .CFG(sdf_pnr_pkg::CFG_REDUCED)
  ) u_solver (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .done            (done),
      .settings        (settings),
      .accum_result    (accum_result),
      .commit_fit      (commit_fit),
      .commit_held     (commit_held),
      .accum_ws_req    (accum_ws_req),
      .accum_ws_rsp    (accum_ws_rsp),
      .build_ws_req    (build_ws_req),
      .build_ws_rsp    (build_ws_rsp),
      .host_req        (host_req),
      .host_rsp        (host_rsp),
      .engine_own      (engine_own),
      .swap            (swap),
      .rollback        (rollback),
      .coef_state      (coef_state),
      .fit_node        (fit_node),
      .held_node       (held_node),
      .normalized_error(normalized_error)
  );

endmodule
