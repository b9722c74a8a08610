// Single-port RAM wrapper

module sdf_ram_sp #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  T                  wdata,
    output T                  rdata
);

  // Behavioral model of the platform macro. Read data is valid only in the
  // clock after a read and unknown otherwise, because the macro does not hold it.
  T mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata <= mem[addr];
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

  assert property (@(posedge clk) armed && en |-> !$isunknown({we, addr}))
  else $error("sdf_ram_sp: unknown control");
  assert property (@(posedge clk) armed && en |-> 33'(addr) < 33'(DEPTH))
  else $error("sdf_ram_sp: address out of range");
`endif

endmodule
