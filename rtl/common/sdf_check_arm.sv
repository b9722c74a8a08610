// Simulation check arming

`ifndef SYNTHESIS
module sdf_check_arm (
    input  logic clk,
    output logic armed
);

  // Count two rising edges. A simulation that starts with reset already low
  // has no reset edge, so registers clear only at a clock edge, and a
  // simulator may see a first edge at time zero.
  int unsigned rising_edges;

  initial rising_edges = 0;

  always @(posedge clk) begin
    if (rising_edges < 2) begin
      rising_edges <= rising_edges + 1;
    end
  end

  assign armed = rising_edges >= 2;

endmodule
`endif
