// Solver test wrapper with a larger basis

module sdf_solver_tb #(
    parameter int unsigned MAX_BASIS = 40,
    localparam sdf_pkg::cfg_t CFG = '{
        num_branches: sdf_pkg::CFG_DEFAULT.num_branches,
        num_carriers: sdf_pkg::CFG_DEFAULT.num_carriers,
        num_cfr_stages: sdf_pkg::CFG_DEFAULT.num_cfr_stages,
        num_cpg: sdf_pkg::CFG_DEFAULT.num_cpg,
        pulse_span: sdf_pkg::CFG_DEFAULT.pulse_span,
        dpd_terms: sdf_pkg::CFG_DEFAULT.dpd_terms,
        mem_depth: sdf_pkg::CFG_DEFAULT.mem_depth,
        lut_entries: sdf_pkg::CFG_DEFAULT.lut_entries,
        max_basis: MAX_BASIS,
        max_capture: sdf_pkg::CFG_DEFAULT.max_capture,
        mac_lanes: sdf_pkg::CFG_DEFAULT.mac_lanes,
        apb_addr_w: sdf_pkg::CFG_DEFAULT.apb_addr_w
    },
    localparam int unsigned NB = CFG.num_branches
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  sdf_pkg::eng_start_t             start,
    output sdf_pkg::eng_done_t              done,
    input  sdf_pkg::eng_cfg_t               settings,
    input  sdf_pkg::accum_result_t          accum_result,
    input  sdf_pkg::lut_index_t             commit_fit,
    input  sdf_pkg::lut_held_t              commit_held,
    input  sdf_pkg::ws_req_t [sdf_pkg::WS_BANKS-1:0] accum_ws_req,
    output sdf_pkg::ws_rsp_t                accum_ws_rsp,
    input  sdf_pkg::ws_req_t                build_ws_req,
    output sdf_pkg::ws_rsp_t                build_ws_rsp,
    input  sdf_pkg::mem_req_t               host_req,
    output sdf_pkg::mem_rsp_t               host_rsp,
    input  logic                   [NB-1:0] engine_own,
    input  logic                   [NB-1:0] swap,
    input  logic                   [NB-1:0] rollback,
    output sdf_pkg::coef_state_t   [NB-1:0] coef_state,
    output sdf_pkg::lut_index_t    [NB-1:0] fit_node,
    output sdf_pkg::lut_held_t     [NB-1:0] held_node,
    output sdf_pkg::fp32_t                  normalized_error
);

  sdf_solver #(
      .CFG(CFG)
  ) u_dut (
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
