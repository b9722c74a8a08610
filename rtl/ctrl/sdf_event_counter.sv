// Saturating event counter

module sdf_event_counter #(
    parameter int unsigned WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             increment,
    input  logic             clear,
    output logic [WIDTH-1:0] count
);

  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  // Keep an event that meets a clear, so the count restarts at one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= WIDTH'(increment);
    end else if (increment && count != COUNT_MAX) begin
      count <= count + 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !clear && count == COUNT_MAX |=> count == COUNT_MAX)
  else $error("sdf_event_counter: count wrapped");
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count <= 1)
  else $error("sdf_event_counter: clear lost");
`endif

endmodule
