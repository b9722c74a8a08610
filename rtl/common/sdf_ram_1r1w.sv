// One-read one-write RAM wrapper

module sdf_ram_1r1w #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  T                  wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output T                  rdata
);

  // Behavioral model of the platform register file. Read data is valid only
  // in the clock after a read and unknown otherwise. A read of the word that
  // is written at the same edge is unknown too, because the macro leaves it
  // undefined.
  T mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re && we && raddr == waddr) begin
      rdata <= 'x;
    end else if (re) begin
      rdata <= mem[raddr];
    end else begin
      rdata <= 'x;
    end
  end

`ifndef SYNTHESIS
  // Arm the checks after two rising edges
  logic armed;

  sdf_check_arm u_arm (
      .clk  (clk),
      .armed(armed)
  );

  assert property (@(posedge clk) armed |-> !$isunknown({we, re}))
  else $error("sdf_ram_1r1w: unknown control");
`endif

endmodule
