// Scheduler test wrapper

module sdf_obs_sched_tb #(
    parameter int unsigned NUM_BRANCHES = sdf_pkg::CFG_DEFAULT.num_branches,
    localparam sdf_pkg::cfg_t CFG = '{
        num_branches: NUM_BRANCHES,
        num_carriers: sdf_pkg::CFG_DEFAULT.num_carriers,
        num_cfr_stages: sdf_pkg::CFG_DEFAULT.num_cfr_stages,
        num_cpg: sdf_pkg::CFG_DEFAULT.num_cpg,
        pulse_span: sdf_pkg::CFG_DEFAULT.pulse_span,
        dpd_terms: sdf_pkg::CFG_DEFAULT.dpd_terms,
        mem_depth: sdf_pkg::CFG_DEFAULT.mem_depth,
        lut_entries: sdf_pkg::CFG_DEFAULT.lut_entries,
        max_basis: sdf_pkg::CFG_DEFAULT.max_basis,
        max_capture: sdf_pkg::CFG_DEFAULT.max_capture,
        mac_lanes: sdf_pkg::CFG_DEFAULT.mac_lanes,
        apb_addr_w: sdf_pkg::CFG_DEFAULT.apb_addr_w
    }
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      decide,
    input  logic [  sdf_pkg::MAX_BRANCHES-1:0]                        request,
    input  logic [  sdf_pkg::MAX_BRANCHES-1:0][sdf_pkg::WEIGHT_W-1:0] weight,
    input  logic [       sdf_pkg::BOUND_W-1:0]                        bound,
    output logic                                                      rsp_valid,
    output logic                                                      rsp_grant,
    output logic [sdf_pkg::BRANCH_INDEX_W-1:0]                        rsp_branch,
    output logic [                        2:0]                        branch_count
);

  sdf_pkg::sched_req_t req;
  sdf_pkg::sched_rsp_t rsp;

  assign req.decide = decide;
  assign req.request = request;
  assign rsp_valid = rsp.valid;
  assign rsp_grant = rsp.grant;
  assign rsp_branch = rsp.branch;
  assign branch_count = 3'(NUM_BRANCHES);

  sdf_obs_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(weight),
      .bound (bound),
      .req   (req),
      .rsp   (rsp)
  );

endmodule
