// CFR pulse table

module sdf_pulse_table #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  sdf_pkg::mem_req_t     req,
  output sdf_pkg::mem_rsp_t     rsp,
  output sdf_pkg::pulse_table_t pulse_table
);

  import sdf_pkg::*;

  // Placeholder until the table lands
  assign rsp = '{ready: req.valid, error: 1'b0, rdata: '0};
  assign pulse_table = '0;

endmodule
