// Pulse allocator cover points

module sdf_alloc_cover (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic request_owner,
    input logic found,
    input logic take
);

  // Find more peaks of a group than generators, in one span
  for (genvar group = 0; group < sdf_pkg::NUM_GROUPS; group++) begin : g_group
    c_no_generator :
    cover property (@(posedge clk) disable iff (!rst_n)
        request && request_owner == 1'(group) && !found);

    c_share_kept :
    cover property (@(posedge clk) disable iff (!rst_n)
        request && request_owner == 1'(group) && found && !take);
  end

endmodule
