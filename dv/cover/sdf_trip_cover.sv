// Trip cover points

module sdf_trip_cover #(
    parameter  int unsigned CAUSES = 2,
    parameter  int unsigned OFFSET = 0,
    localparam int unsigned CODES  = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic [CAUSES-1:0] cause
);

  // Every bind shares one set of bins, because Verilator merges the bins of
  // all instances by name. Each bind takes its own codes from OFFSET.
  covergroup trip_causes with function sample (int unsigned cause_code);
    coverpoint cause_code {bins cause[] = {[0 : CODES - 1]};}
  endgroup

  trip_causes causes = new;

  // Trip on every cause
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < CAUSES; index++) begin
      if (rst_n && cause[index]) causes.sample(OFFSET + index);
    end
  end

`ifndef SYNTHESIS
  initial assert (OFFSET + CAUSES <= CODES)
    else $error("sdf_trip_cover: codes %0d to %0d past the bins", OFFSET, OFFSET + CAUSES - 1);
`endif

endmodule
