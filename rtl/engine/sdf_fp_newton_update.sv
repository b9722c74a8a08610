// Newton-Raphson update

module sdf_fp_newton_update #(
    parameter sdf_pkg::fp32_t CONSTANT         = 32'h4000_0000,
    parameter int unsigned    ESTIMATE_LATENCY = 1
) (
    input  logic           clk,
    input  sdf_pkg::fp32_t root,
    input  sdf_pkg::fp32_t estimate,
    output sdf_pkg::fp32_t root_next
);

  import sdf_pkg::*;
  import sdf_solver_pkg::ADD_LATENCY;

  // Form CONSTANT - estimate, the estimate trailing its root by ESTIMATE_LATENCY clocks
  fp32_t correction;
  fp32_t root_delayed;

  sdf_fp_add u_correction (
      .clk     (clk),
      .a       (CONSTANT),
      .b       (estimate),
      .subtract(1'b1),
      .y       (correction)
  );

  sdf_delay #(
      .T    (fp32_t),
      .DELAY(ESTIMATE_LATENCY + ADD_LATENCY)
  ) u_root_delay (
      .clk (clk),
      .din (root),
      .dout(root_delayed)
  );

  // Scale the root by the correction
  sdf_fp_mul u_update (
      .clk(clk),
      .a  (root_delayed),
      .b  (correction),
      .y  (root_next)
  );

endmodule
