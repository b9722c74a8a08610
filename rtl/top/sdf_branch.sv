// One transmit branch

module sdf_branch #(
    parameter sdf_pkg::cfg_t CFG         = sdf_pkg::CFG_DEFAULT,
    parameter type           pulse_req_t = sdf_pkg::mem_req_t,
    parameter type           pulse_rsp_t = sdf_pkg::mem_rsp_t
) (
    input  logic                                                                    clk,
    input  logic                                                                    rst_n,
    input  sdf_pkg::cadence_t                                                       cadence,
    input  logic                   [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
    input  logic                   [sdf_pkg::NUM_CARRIERS-1:0]                      s_axis_tvalid,
    output logic                   [sdf_pkg::NUM_CARRIERS-1:0]                      s_axis_tready,
    output sdf_pkg::iq2_t                                                           dac_data,
    output logic                                                                    dac_valid,
    input  sdf_pkg::branch_cfg_t                                                    cfg,
    input  sdf_pkg::branch_cmd_t                                                    cmd,
    output sdf_pkg::branch_evt_t                                                    evt,
    output sdf_pkg::branch_stat_t                                                   stat,
    input  pulse_req_t                                                              pulse_req,
    output pulse_rsp_t                                                              pulse_rsp,
    input  sdf_pkg::mem_req_t                                                       lut_req,
    output sdf_pkg::mem_rsp_t                                                       lut_rsp,
    // The DPD input is the engine's reference stream
    /* verilator lint_off SYMRSVDWORD */
    output sdf_pkg::iq2_t                                                           reference,
    /* verilator lint_on SYMRSVDWORD */
    input  logic                                                                    engine_own,
    input  sdf_pkg::eng_bank_cmd_t                                                  engine_cmd,
    input  sdf_pkg::mem_req_t                                                       engine_req,
    output sdf_pkg::mem_rsp_t                                                       engine_rsp
);

  import sdf_pkg::*;

  logic clear;
  comb_out_t comb_out;
  cfr_bus_t [NUM_CFR_STAGES:0] cfr_bus;
  pulse_table_t pulse_table;
  lut_rd_req_t lut_rd_req;
  lut_rd_rsp_t lut_rd_rsp;
  iq2_t dpd_out;

  // Hold the datapath in soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b1;
      dac_valid <= 1'b0;
    end else begin
      clear <= cfg.soft_reset;
      dac_valid <= !clear;
    end
  end

  // Carrier combiner
  sdf_combiner #(
      .CFG(CFG)
  ) u_combiner (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .cadence         (cadence),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .carrier_cfg     (cfg.carrier),
      .group_limit_cfg (cfg.group_limit),
      .group_trip_clear(cmd.group_trip_clear),
      .nco_phase       (cfg.nco_phase),
      .nco_sync        (cmd.nco_sync),
      .out             (comb_out),
      .underflow       (evt.underflow),
      .sum_saturation  (evt.sum_saturation),
      .group_trip      (evt.group_trip),
      .carrier_power   (stat.carrier_power),
      .group_power     (stat.group_power),
      .group_tripped   (stat.group_tripped)
  );

  // Stage 1 sees no earlier cancellation
  always_comb begin
    cfr_bus[0].raw.x  = comb_out.x;
    cfr_bus[0].raw.x0 = comb_out.x0;
    cfr_bus[0].main   = comb_out;
    cfr_bus[0].cancel = '0;
    cfr_bus[0].charge = '0;
    cfr_bus[0].spill  = '0;
  end

  // Pulse shapes shared by both stages
  sdf_pulse_table #(
      .CFG  (CFG),
      .req_t(pulse_req_t),
      .rsp_t(pulse_rsp_t)
  ) u_pulse_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pulse_req),
      .rsp        (pulse_rsp),
      .pulse_table(pulse_table)
  );

  // CFR stages
  for (genvar stage = 0; stage < NUM_CFR_STAGES; stage++) begin : g_cfr
    sdf_cfr_stage #(
        .CFG  (CFG),
        .STAGE(stage)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .stage_cfg     (cfg.cfr[stage]),
        .carrier_cfg   (cfg.carrier),
        .pulse_table   (pulse_table),
        .spill_table   (cfg.cfr_spill),
        .spill_stale   (cfg.cfr_spill_stale),
        .in            (cfr_bus[stage]),
        .out           (cfr_bus[stage+1]),
        .peak_drop     (evt.peak_drop[stage]),
        .budget_refusal(evt.budget_refusal[stage])
    );
  end

  // Tap the DPD input for the engine
  assign reference = cfr_bus[NUM_CFR_STAGES].main.x;

  // DPD actuator and its coefficient bank
  sdf_dpd_actuator #(
      .CFG(CFG)
  ) u_actuator (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .x         (cfr_bus[NUM_CFR_STAGES].main.x),
      .term_cfg  (cfg.dpd_term),
      .lut_req   (lut_rd_req),
      .lut_rsp   (lut_rd_rsp),
      .u         (dpd_out),
      .saturation(evt.dpd_saturation)
  );

  // Merge the engine strobes into the bank
  // The register file refuses a software swap or rollback while the engine
  // owns the branch, which keeps the two sources apart.
  sdf_coef_bank #(
      .CFG         (CFG),
      .access_req_t(mem_req_t),
      .access_rsp_t(mem_rsp_t),
      .lut_req_t   (lut_rd_req_t),
      .lut_rsp_t   (lut_rd_rsp_t)
  ) u_coef_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (lut_req),
      .host_rsp       (lut_rsp),
      .swap           (cmd.swap || engine_cmd.swap),
      .rollback       (cmd.rollback || engine_cmd.rollback),
      .engine_own     (engine_own),
      .engine_req     (engine_req),
      .engine_rsp     (engine_rsp),
      .lut_req        (lut_rd_req),
      .lut_rsp        (lut_rd_rsp),
      .busy           (stat.swap_busy),
      .active_bank    (stat.active_bank),
      .bypass         (stat.bypass),
      .rollback_valid (stat.rollback_valid),
      .rollback_bypass(stat.rollback_bypass),
      .swap_done      (evt.swap_done)
  );

  // Power monitor and PA protection
  sdf_power_protect #(
      .CFG(CFG)
  ) u_protect (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .u         (dpd_out),
      .cfg       (cfg.protect),
      .trip_clear(cmd.trip_clear),
      .dac       (dac_data),
      .trip      (evt.trip),
      .tripped   (stat.tripped),
      .gain_unity(stat.gain_unity),
      .mean_power(stat.mean_power),
      .peak_power(stat.peak_power)
  );

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS);
    assert (CFG.num_cfr_stages == NUM_CFR_STAGES);
    assert (CFG.num_cpg == NUM_CPG);
    assert (CFG.pulse_span == PULSE_SPAN);
    assert (CFG.dpd_terms == DPD_TERMS);
    assert (CFG.mem_depth == MEM_DEPTH);
    assert (CFG.lut_entries == LUT_ENTRIES);
  end

  assert property (@(posedge clk) disable iff (!rst_n) clear && $past(clear) |-> dac_data == '0)
  else $error("sdf_branch: DAC output not zero in soft reset");
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> s_axis_tready == '0)
  else $error("sdf_branch: carrier accepted in soft reset");
`endif

endmodule
