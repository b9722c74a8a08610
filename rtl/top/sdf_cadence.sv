// Input cadence counter

module sdf_cadence (
    input  logic              clk,
    input  logic              rst_n,
    output sdf_pkg::cadence_t cadence
);

  import sdf_pkg::*;

  // Count 0, 1, 2; the carriers take a sample when the count is 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cadence <= '0;
    end else if (cadence == cadence_t'(CADENCE - 1)) begin
      cadence <= '0;
    end else begin
      cadence <= cadence + 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) cadence < cadence_t'(CADENCE))
  else $error("sdf_cadence: count out of range");
`endif

endmodule
