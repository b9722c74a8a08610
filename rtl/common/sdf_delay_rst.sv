// Fixed delay line with reset

module sdf_delay_rst #(
    parameter type T = logic,
    parameter int unsigned DELAY = 1,
    parameter T RESET_VALUE = T'(0)
) (
    input  logic clk,
    input  logic rst_n,
    input  T     din,
    output T     dout
);

  // Control delay, reset to RESET_VALUE
  if (DELAY == 0) begin : g_wire
    assign dout = din;
  end else begin : g_regs
    T [DELAY-1:0] stage;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned index = 0; index < DELAY; index++) begin
          stage[index] <= RESET_VALUE;
        end
      end else begin
        stage[0] <= din;
        for (int unsigned index = 1; index < DELAY; index++) begin
          stage[index] <= stage[index-1];
        end
      end
    end

    assign dout = stage[DELAY-1];
  end

endmodule
