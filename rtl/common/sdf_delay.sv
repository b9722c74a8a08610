// Fixed delay line

module sdf_delay #(
    parameter type T = logic,
    parameter int unsigned DELAY = 1
) (
    input  logic clk,
    input  T     din,
    output T     dout
);

  // Datapath delay without reset; callers flush it with gated zeros
  if (DELAY == 0) begin : g_wire
    assign dout = din;
  end else begin : g_regs
    T [DELAY-1:0] stage;

    always_ff @(posedge clk) begin
      stage[0] <= din;
      for (int unsigned index = 1; index < DELAY; index++) begin
        stage[index] <= stage[index-1];
      end
    end

    assign dout = stage[DELAY-1];
  end

endmodule
