// ASAP7 register file macro selector

module sdf_asap7_regfile_macro #(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned WIDTH = 46,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [ WIDTH-1:0] wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [ WIDTH-1:0] rdata
);

  // Instantiate the platform macro of this size
  if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
      .wclk     (clk),
      .rclk     (clk),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ('1),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
      .wclk     (clk),
      .rclk     (clk),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ('1),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
      .wclk     (clk),
      .rclk     (clk),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ('1),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata)
    );
  end else begin : g_none
    $error("sdf_asap7_regfile_macro: no fakeregfile macro of this size");
  end

endmodule
