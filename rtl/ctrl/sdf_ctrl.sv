// Register file

module sdf_ctrl #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
  localparam int unsigned NB = CFG.num_branches
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic [CFG.apb_addr_w-1:0]            paddr,
  input  logic                                 psel,
  input  logic                                 penable,
  input  logic                                 pwrite,
  input  logic [sdf_pkg::DATA_W-1:0]           pwdata,
  input  logic [3:0]                           pstrb,
  input  logic [2:0]                           pprot,
  output logic                                 pready,
  output logic [sdf_pkg::DATA_W-1:0]           prdata,
  output logic                                 pslverr,
  output sdf_pkg::branch_cfg_t [NB-1:0]        branch_cfg,
  output sdf_pkg::branch_cmd_t [NB-1:0]        branch_cmd,
  input  sdf_pkg::branch_evt_t [NB-1:0]        branch_evt,
  input  sdf_pkg::branch_stat_t [NB-1:0]       branch_stat,
  output sdf_pkg::mem_req_t [NB-1:0]           pulse_req,
  input  sdf_pkg::mem_rsp_t [NB-1:0]           pulse_rsp,
  output sdf_pkg::mem_req_t [NB-1:0]           lut_req,
  input  sdf_pkg::mem_rsp_t [NB-1:0]           lut_rsp,
  output logic [NB-1:0]                        irq
);

  import sdf_pkg::*;

  // Placeholder until the register file lands
  assign pready = 1'b0;
  assign prdata = '0;
  assign pslverr = 1'b0;
  assign branch_cfg = '0;
  assign branch_cmd = '0;
  assign pulse_req = '0;
  assign lut_req = '0;
  assign irq = '0;

endmodule
