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

  // One bin per kind of swap
  covergroup swap_flips with function sample (int unsigned flip_kind);
    coverpoint flip_kind {bins kind[] = {[0 : KINDS - 1]};}
  endgroup

  covergroup swap_resets with function sample (int unsigned reset_kind);
    coverpoint reset_kind {bins kind[] = {[0 : KINDS - 1]};}
  endgroup

  swap_flips flips = new;
  swap_resets resets = new;

  // Finish and reset every kind of swap
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < KINDS; index++) begin
      if (rst_n && kind[index] && flip) flips.sample(index);
      if (!rst_n && kind_last[index]) resets.sample(index);
    end
  end

endmodule
