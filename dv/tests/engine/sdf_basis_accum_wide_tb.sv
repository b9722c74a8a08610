// Accumulator harness at 40 terms

module sdf_basis_accum_wide_tb #(
    localparam sdf_pkg::cfg_t CFG = '{
        num_branches: sdf_pkg::CFG_DEFAULT.num_branches,
        num_carriers: sdf_pkg::CFG_DEFAULT.num_carriers,
        num_cfr_stages: sdf_pkg::CFG_DEFAULT.num_cfr_stages,
        num_cpg: sdf_pkg::CFG_DEFAULT.num_cpg,
        pulse_span: sdf_pkg::CFG_DEFAULT.pulse_span,
        dpd_terms: sdf_pkg::CFG_DEFAULT.dpd_terms,
        mem_depth: sdf_pkg::CFG_DEFAULT.mem_depth,
        lut_entries: sdf_pkg::CFG_DEFAULT.lut_entries,
        max_basis: sdf_pkg::MAX_BASIS_LIMIT,
        max_capture: sdf_pkg::CFG_DEFAULT.max_capture,
        mac_lanes: sdf_pkg::CFG_DEFAULT.mac_lanes,
        apb_addr_w: sdf_pkg::CFG_DEFAULT.apb_addr_w
    },
    localparam int unsigned NT = sdf_pkg::DPD_TERMS
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  sdf_pkg::eng_start_t                            start,
    output sdf_pkg::eng_done_t                             done,
    input  sdf_pkg::eng_cfg_t                              settings,
    input  sdf_pkg::dpd_term_cfg_t [NT-1:0]                term_cfg,
    output sdf_pkg::accum_result_t                         result,
    input  logic                                           load_valid,
    input  logic                   [sdf_pkg::CAP_ADDR_W:0] load_addr,
    input  sdf_pkg::iq_t                                   load_x,
    input  sdf_pkg::error_iq_t                             load_e,
    input  logic                   [sdf_pkg::CAP_ADDR_W:0] stream_length,
    input  logic                   [                  4:0] stream_delay,
    input  logic                   [sdf_pkg::WS_ADDR_W-1:0] peek_addr,
    output sdf_pkg::cfp32_t                                peek_data,
    output logic                   [                 15:0] write_count,
    output logic                   [                  7:0] pass_count
);

  sdf_basis_accum_tb #(
      .CFG(CFG)
  ) u_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .done         (done),
      .settings     (settings),
      .term_cfg     (term_cfg),
      .result       (result),
      .load_valid   (load_valid),
      .load_addr    (load_addr),
      .load_x       (load_x),
      .load_e       (load_e),
      .stream_length(stream_length),
      .stream_delay (stream_delay),
      .peek_addr    (peek_addr),
      .peek_data    (peek_data),
      .write_count  (write_count),
      .pass_count   (pass_count)
  );

endmodule
