// DPD coefficient bank

module sdf_coef_bank #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  sdf_pkg::mem_req_t    host_req,
  output sdf_pkg::mem_rsp_t    host_rsp,
  input  logic                 swap,
  input  logic                 rollback,
  input  logic                 engine_own,
  input  sdf_pkg::mem_req_t    engine_req,
  output sdf_pkg::mem_rsp_t    engine_rsp,
  input  sdf_pkg::lut_rd_req_t lut_req,
  output sdf_pkg::lut_rd_rsp_t lut_rsp,
  output logic                 busy,
  output logic                 active_bank,
  output logic                 bypass,
  output logic                 rollback_valid,
  output logic                 rollback_bypass,
  output logic                 swap_done
);

  import sdf_pkg::*;

  // Placeholder until the bank lands
  assign host_rsp = '{ready: host_req.valid, error: 1'b0, rdata: '0};
  assign engine_rsp = '{ready: engine_req.valid, error: 1'b1, rdata: '0};
  assign lut_rsp = '{entry: '0, bypass: 1'b1, bank: 1'b0};
  assign busy = 1'b0;
  assign active_bank = 1'b0;
  assign bypass = 1'b1;
  assign rollback_valid = 1'b0;
  assign rollback_bypass = 1'b0;
  assign swap_done = 1'b0;

endmodule
