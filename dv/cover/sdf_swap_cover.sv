// Bank swap cover points

module sdf_swap_cover #(
    parameter int unsigned KINDS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [KINDS-1:0] kind,
    input logic             flip
);

  logic [KINDS-1:0] kind_last;

  // Keep the swap kind through a reset, which clears the sequence at once
  always_ff @(posedge clk) kind_last <= kind;

  // Finish and reset every kind of swap
  for (genvar index = 0; index < KINDS; index++) begin : g_kind
    c_flip :
    cover property (@(posedge clk) disable iff (!rst_n) kind[index] && flip);

    c_reset :
    cover property (@(posedge clk) !rst_n && kind_last[index]);
  end

endmodule
