// Two-port RAM stand-in for proofs

// The proofs hold for any contents, so the read word is left undriven and
// the proof script makes it a free input with setundef.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
module sdf_ram_1r1w #(
    parameter  type         T      = logic                           [31:0],
    parameter  int unsigned DEPTH  = 256,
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
endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
