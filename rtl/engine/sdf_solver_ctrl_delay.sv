// Solver pipeline control delay

module sdf_solver_ctrl_delay #(
    parameter int unsigned DELAY = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  sdf_solver_pkg::vector_ctrl_t din,
    output sdf_solver_pkg::vector_ctrl_t dout
);

  import sdf_solver_pkg::*;

  vector_ctrl_t stage[DELAY];

  // Clear every stage at once on a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < DELAY; index++) begin
        stage[index] <= '0;
      end
    end else if (flush) begin
      for (int unsigned index = 0; index < DELAY; index++) begin
        stage[index] <= '0;
      end
    end else begin
      stage[0] <= din;
      for (int unsigned index = 1; index < DELAY; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  assign dout = stage[DELAY-1];

`ifndef SYNTHESIS
  initial begin
    assert (DELAY >= 1)
    else $error("sdf_solver_ctrl_delay: DELAY must be at least one");
  end
`endif

endmodule
