// Trip cover points

module sdf_trip_cover #(
    parameter int unsigned CAUSES = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [CAUSES-1:0] cause
);

  // Trip on every cause
  for (genvar index = 0; index < CAUSES; index++) begin : g_cause
    c_trip :
    cover property (@(posedge clk) disable iff (!rst_n) cause[index]);
  end

endmodule
