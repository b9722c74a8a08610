// Pulse allocator cover points

module sdf_alloc_cover (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic request_owner,
    input logic found,
    input logic take
);

  localparam int unsigned GROUPS = sdf_pkg::NUM_GROUPS;

  // One bin per operator group
  covergroup alloc_no_generator with function sample (int unsigned group_code);
    coverpoint group_code {bins group[] = {[0 : GROUPS - 1]};}
  endgroup

  covergroup alloc_share_kept with function sample (int unsigned group_code);
    coverpoint group_code {bins group[] = {[0 : GROUPS - 1]};}
  endgroup

  alloc_no_generator no_generator = new;
  alloc_share_kept share_kept = new;

  // Find more peaks of a group than generators, in one span
  always_ff @(posedge clk) begin
    if (rst_n && request && !found) no_generator.sample(32'(request_owner));
    if (rst_n && request && found && !take) share_kept.sample(32'(request_owner));
  end

endmodule
