// CFR upconversion of one carrier pair

module sdf_pnr_cfr_upconvert #(
    localparam int unsigned CARRIERS = 2
) (
    input  logic                                            clk,
    input  sdf_pkg::cancel_iq_t              [CARRIERS-1:0] cancel,
    input  sdf_pkg::cfr_phase_t              [CARRIERS-1:0] phase,
    input  logic                             [CARRIERS-1:0] group,
    output sdf_cfr_stage_pkg::upconvert_iq_t                total,
    output sdf_cfr_stage_pkg::upconvert_iq_t                total_group0
);

  sdf_pkg::cancel_t cancel_all;
  sdf_pkg::cfr_phase_t [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::SAMPLES_PER_CLK-1:0] phase_all;
  logic [sdf_pkg::NUM_CARRIERS-1:0] group_all;

  // Sample 1 is not used
  /* verilator lint_off UNUSEDSIGNAL */
  sdf_cfr_stage_pkg::upconvert_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total_all;
  sdf_cfr_stage_pkg::upconvert_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total_group0_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drive carriers 0 and 1 at sample 0
  // The other carriers and sample 1 get zero pulses, which leave their
  // multipliers and sine and cosine generators without a load, so synthesis
  // removes them.
  always_comb begin
    cancel_all = '0;
    phase_all  = '0;
    group_all  = '0;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      cancel_all[carrier][0] = cancel[carrier];
      phase_all[carrier][0]  = phase[carrier];
      group_all[carrier]     = group[carrier];
    end
  end

  sdf_cfr_upconvert u_upconvert (
      .clk         (clk),
      .cancel      (cancel_all),
      .phase       (phase_all),
      .group       (group_all),
      .total       (total_all),
      .total_group0(total_group0_all)
  );

  assign total        = total_all[0];
  assign total_group0 = total_group0_all[0];

endmodule
