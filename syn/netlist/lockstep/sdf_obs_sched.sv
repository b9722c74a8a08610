// Observation scheduler netlist beside its RTL

module sdf_obs_sched #(
    parameter  sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    parameter  type           req_t = sdf_pkg::sched_req_t,
    parameter  type           rsp_t = sdf_pkg::sched_rsp_t
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic [sdf_pkg::MAX_BRANCHES-1:0][sdf_pkg::WEIGHT_W-1:0] weight,
    input  logic [     sdf_pkg::BOUND_W-1:0]                        bound,
    input  req_t                                                    req,
    output rsp_t                                                    rsp
);

  rsp_t rsp_netlist;
  logic reset_seen = 1'b0;

  sdf_obs_sched__rtl #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_rtl (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(weight),
      .bound (bound),
      .req   (req),
      .rsp   (rsp)
  );

  sdf_obs_sched__netlist u_netlist (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(weight),
      .bound (bound),
      .req   (req),
      .rsp   (rsp_netlist)
  );

  // Compare the outputs on every clock after the first reset
  // This is a plain always block, because the flag must start from its declared value.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && rsp_netlist !== rsp) begin
      $error("lockstep: sdf_obs_sched netlist rsp %h, RTL %h", rsp_netlist, rsp);
    end
  end

endmodule
