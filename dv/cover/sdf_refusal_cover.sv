// Register refusal cover points

module sdf_refusal_cover #(
    parameter  int unsigned REASONS = 2,
    parameter  int unsigned OFFSET  = 0,
    localparam int unsigned CODES   = 19
) (
    input logic               clk,
    input logic               rst_n,
    input logic [REASONS-1:0] reason
);

  // Every bind shares one set of bins, because Verilator merges the bins of
  // all instances by name. Each bind takes its own codes from OFFSET.
  covergroup refusal_reasons with function sample (int unsigned reason_code);
    coverpoint reason_code {bins reason[] = {[0 : CODES - 1]};}
  endgroup

  refusal_reasons reasons = new;

  // Refuse an access for every reason
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < REASONS; index++) begin
      if (rst_n && reason[index]) reasons.sample(OFFSET + index);
    end
  end

`ifndef SYNTHESIS
  initial assert (OFFSET + REASONS <= CODES)
    else $error("sdf_refusal_cover: codes %0d to %0d past the bins", OFFSET, OFFSET + REASONS - 1);
`endif

endmodule
