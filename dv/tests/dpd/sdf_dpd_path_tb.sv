// DPD path testbench wrapper

module sdf_dpd_path_tb (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear,
    input  logic                                           bank_hold,
    input  logic [              $bits(sdf_pkg::iq2_t)-1:0] x,
    input  logic [sdf_pkg::DPD_TERMS*2*sdf_pkg::LAG_W-1:0] term_cfg,
    input  logic                                           host_valid,
    input  logic                                           host_write,
    input  logic [                sdf_pkg::MEM_ADDR_W-1:0] host_addr,
    input  logic [                    sdf_pkg::DATA_W-1:0] host_wdata,
    output logic                                           host_ready,
    output logic                                           host_error,
    output logic [                    sdf_pkg::DATA_W-1:0] host_rdata,
    input  logic                                           engine_own,
    input  logic                                           engine_valid,
    input  logic                                           engine_write,
    input  logic [                sdf_pkg::MEM_ADDR_W-1:0] engine_addr,
    input  logic [                    sdf_pkg::DATA_W-1:0] engine_wdata,
    output logic                                           engine_ready,
    output logic                                           engine_error,
    input  logic                                           swap,
    input  logic                                           rollback,
    input  logic [      $bits(sdf_pkg::protect_cfg_t)-1:0] protect_cfg,
    input  logic                                           trip_clear,
    output logic [              $bits(sdf_pkg::iq2_t)-1:0] u,
    output logic [              $bits(sdf_pkg::iq2_t)-1:0] dac,
    output logic                                           saturation,
    output logic                                           busy,
    output logic                                           active_bank,
    output logic                                           bypass,
    output logic                                           rollback_valid,
    output logic                                           rollback_bypass,
    output logic                                           swap_done,
    output logic                                           rsp_bank,
    output logic                                           trip,
    output logic                                           tripped,
    output logic [                                   31:0] mean_power,
    output logic [                                   31:0] peak_power
);

  import sdf_pkg::*;

  lut_rd_req_t lut_rd_req;
  lut_rd_rsp_t lut_rd_rsp;
  mem_rsp_t host_rsp;
  mem_rsp_t engine_rsp;
  iq2_t dpd_out;
  iq2_t dac_out;

  sdf_dpd_actuator #(
      .CFG(CFG_DEFAULT)
  ) u_actuator (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .x         (iq2_t'(x)),
      .term_cfg  (term_cfg),
      .lut_req   (lut_rd_req),
      .lut_rsp   (lut_rd_rsp),
      .u         (dpd_out),
      .saturation(saturation)
  );

  // Keep the bank out of reset so the actuator can restart on a loaded table
  sdf_coef_bank #(
      .CFG         (CFG_DEFAULT),
      .access_req_t(mem_req_t),
      .access_rsp_t(mem_rsp_t),
      .lut_req_t   (lut_rd_req_t),
      .lut_rsp_t   (lut_rd_rsp_t)
  ) u_coef_bank (
      .clk(clk),
      .rst_n(rst_n || bank_hold),
      .host_req('{valid: host_valid, write: host_write, addr: host_addr, wdata: host_wdata}),
      .host_rsp(host_rsp),
      .swap(swap),
      .rollback(rollback),
      .engine_own(engine_own),
      .engine_req(
      '{valid: engine_valid, write: engine_write, addr: engine_addr, wdata: engine_wdata}
      ),
      .engine_rsp(engine_rsp),
      .lut_req(lut_rd_req),
      .lut_rsp(lut_rd_rsp),
      .busy(busy),
      .active_bank(active_bank),
      .bypass(bypass),
      .rollback_valid(rollback_valid),
      .rollback_bypass(rollback_bypass),
      .swap_done(swap_done)
  );

  sdf_power_protect #(
      .CFG(CFG_DEFAULT)
  ) u_protect (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .u         (dpd_out),
      .cfg       (protect_cfg),
      .trip_clear(trip_clear),
      .dac       (dac_out),
      .trip      (trip),
      .tripped   (tripped),
      .gain_unity(),
      .mean_power(mean_power),
      .peak_power(peak_power)
  );

  assign host_ready = host_rsp.ready;
  assign host_error = host_rsp.error;
  assign host_rdata = host_rsp.rdata;
  assign engine_ready = engine_rsp.ready;
  assign engine_error = engine_rsp.error;
  assign u = dpd_out;
  assign dac = dac_out;
  assign rsp_bank = lut_rd_rsp.bank;

endmodule
