// DPD coefficient bank at one sample and two terms

module sdf_pnr_coef_bank #(
    localparam int unsigned TERMS = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  sdf_pkg::mem_req_t                    host_req,
    output sdf_pkg::mem_rsp_t                    host_rsp,
    input  logic                                 swap,
    input  logic                                 rollback,
    input  logic                                 engine_own,
    input  sdf_pkg::mem_req_t                    engine_req,
    output sdf_pkg::mem_rsp_t                    engine_rsp,
    input  sdf_pkg::lut_index_t [TERMS-1:0]      lut_index,
    output sdf_pkg::lut_entry_t [TERMS-1:0][1:0] lut_entry,
    output logic                                 lut_bypass,
    output logic                                 lut_bank,
    output logic                                 busy,
    output logic                                 active_bank,
    output logic                                 bypass,
    output logic                                 rollback_valid,
    output logic                                 rollback_bypass,
    output logic                                 swap_done
);

  sdf_pkg::lut_rd_req_t lut_req;

  // The other sample and terms are not read
  /* verilator lint_off UNUSEDSIGNAL */
  sdf_pkg::lut_rd_rsp_t lut_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Look up terms 0 and 1 at sample 0
  // The point RAMs of the other lookups have no load, so synthesis removes
  // 44 of the 64 macros. Host and engine access, both replicas, the rollback
  // copy and the swap keep every term.
  always_comb begin
    lut_req = '0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      lut_req.index[0][term] = lut_index[term];
    end
  end

  sdf_coef_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .swap           (swap),
      .rollback       (rollback),
      .engine_own     (engine_own),
      .engine_req     (engine_req),
      .engine_rsp     (engine_rsp),
      .lut_req        (lut_req),
      .lut_rsp        (lut_rsp),
      .busy           (busy),
      .active_bank    (active_bank),
      .bypass         (bypass),
      .rollback_valid (rollback_valid),
      .rollback_bypass(rollback_bypass),
      .swap_done      (swap_done)
  );

  assign lut_entry  = lut_rsp.entry[0][TERMS-1:0];
  assign lut_bypass = lut_rsp.bypass;
  assign lut_bank   = lut_rsp.bank;

endmodule
