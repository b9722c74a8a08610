// DPD actuator

module sdf_dpd_actuator #(
  parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
  input  logic                                             clk,
  input  logic                                             rst_n,
  input  logic                                             clear,
  input  sdf_pkg::iq2_t                                    x,
  input  sdf_pkg::dpd_term_cfg_t [sdf_pkg::DPD_TERMS-1:0]  term_cfg,
  output sdf_pkg::lut_rd_req_t                             lut_req,
  input  sdf_pkg::lut_rd_rsp_t                             lut_rsp,
  output sdf_pkg::iq2_t                                    u,
  output logic                                             saturation
);

  import sdf_pkg::*;

  // Placeholder until the actuator lands
  always_ff @(posedge clk) begin
    u <= x;
  end

  assign lut_req = '0;
  assign saturation = 1'b0;

endmodule
