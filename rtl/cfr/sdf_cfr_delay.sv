// CFR main-path delay in a register file

module sdf_cfr_delay #(
    parameter type T = logic,
    parameter int unsigned DELAY = 2,
    localparam int unsigned ADDR_W = $clog2(DELAY)
) (
    input  logic clk,
    input  logic rst_n,
    input  T     din,
    output T     dout
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DELAY - 1);

  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] read_address;

  // Step the write pointer around the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address <= '0;
    end else begin
      write_address <= (write_address == LAST) ? '0 : write_address + 1'b1;
    end
  end

  // Read the entry written DELAY - 1 clocks ago, so the registered read adds the last clock
  assign read_address = (write_address == LAST) ? '0 : write_address + 1'b1;

  sdf_ram_1r1w #(
      .T    (T),
      .DEPTH(DELAY)
  ) u_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(write_address),
      .wdata(din),
      .re   (1'b1),
      .raddr(read_address),
      .rdata(dout)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DELAY >= 2);
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_address != write_address)
  else $error("sdf_cfr_delay: read and write on one entry");
`endif

endmodule
