// Register refusal cover points

module sdf_refusal_cover #(
    parameter int unsigned REASONS = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [REASONS-1:0] reason
);

  // Refuse an access for every reason
  for (genvar index = 0; index < REASONS; index++) begin : g_reason
    c_refused :
    cover property (@(posedge clk) disable iff (!rst_n) reason[index]);
  end

endmodule
