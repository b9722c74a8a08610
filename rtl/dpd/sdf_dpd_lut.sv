// One DPD LUT in flip-flops

module sdf_dpd_lut (
    input  logic                                           clk,
    input  logic                                           write_i,
    input  logic                                           write_q,
    input  sdf_pkg::lut_index_t                            write_index,
    input  sdf_pkg::lut_entry_t                            write_data,
    output sdf_pkg::lut_entry_t [sdf_pkg::LUT_ENTRIES-1:0] entries
);

  import sdf_pkg::*;

  // Write either part of one entry, or both
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < LUT_ENTRIES; index++) begin
      if (write_i && write_index == LUT_ADDR_W'(index)) begin
        entries[index].i <= write_data.i;
      end
      if (write_q && write_index == LUT_ADDR_W'(index)) begin
        entries[index].q <= write_data.q;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) write_i || write_q |-> !$isunknown({write_index, write_data}))
  else $error("sdf_dpd_lut: unknown write");
`endif

endmodule
