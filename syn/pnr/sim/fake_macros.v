// Platform macro models for netlist simulation

module fakeram7_64x21 (
  input clk,
  input ce_in,
  input we_in,
  input [5:0] addr_in,
  input [20:0] wd_in,
  output reg [20:0] rd_out
);

  reg [20:0] mem [0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_64x25 (
  input clk,
  input ce_in,
  input we_in,
  input [5:0] addr_in,
  input [24:0] wd_in,
  output reg [24:0] rd_out
);

  reg [24:0] mem [0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_64x28 (
  input clk,
  input ce_in,
  input we_in,
  input [5:0] addr_in,
  input [27:0] wd_in,
  output reg [27:0] rd_out
);

  reg [27:0] mem [0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_64x256 (
  input clk,
  input ce_in,
  input we_in,
  input [5:0] addr_in,
  input [255:0] wd_in,
  output reg [255:0] rd_out
);

  reg [255:0] mem [0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_128x64 (
  input clk,
  input ce_in,
  input we_in,
  input [6:0] addr_in,
  input [63:0] wd_in,
  output reg [63:0] rd_out
);

  reg [63:0] mem [0:127];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_256x32 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [31:0] wd_in,
  output reg [31:0] rd_out
);

  reg [31:0] mem [0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_256x34 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [33:0] wd_in,
  output reg [33:0] rd_out
);

  reg [33:0] mem [0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_256x256 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [255:0] wd_in,
  output reg [255:0] rd_out
);

  reg [255:0] mem [0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeram7_2048x39 (
  input clk,
  input ce_in,
  input we_in,
  input [10:0] addr_in,
  input [38:0] wd_in,
  output reg [38:0] rd_out
);

  reg [38:0] mem [0:2047];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeregfile_32x46 (
  input wclk,
  input rclk,
  input wen_in,
  input [4:0] waddr_in,
  input [45:0] wdata_in,
  input [45:0] wmask_in,
  input ren_in,
  input [4:0] raddr_in,
  output reg [45:0] rdata_out
);

  reg [45:0] mem [0:31];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

module fakeregfile_64x64 (
  input wclk,
  input rclk,
  input wen_in,
  input [5:0] waddr_in,
  input [63:0] wdata_in,
  input [63:0] wmask_in,
  input ren_in,
  input [5:0] raddr_in,
  output reg [63:0] rdata_out
);

  reg [63:0] mem [0:63];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

module fakeregfile_128x64 (
  input wclk,
  input rclk,
  input wen_in,
  input [6:0] waddr_in,
  input [63:0] wdata_in,
  input [63:0] wmask_in,
  input ren_in,
  input [6:0] raddr_in,
  output reg [63:0] rdata_out
);

  reg [63:0] mem [0:127];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
