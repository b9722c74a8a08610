// CFR budget gate prediction and tries

module sdf_pnr_cfr_budget_predict #(
    localparam int unsigned CARRIERS = 2,
    localparam int unsigned INDEX_W  = sdf_cfr_stage_pkg::CPG_INDEX_W,
    localparam int unsigned TRIES    = sdf_cfr_stage_pkg::PART_TRIES
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [4:0] leak_shift,
    input logic [15:0] pulse_energy,
    input logic [CARRIERS-1:0][sdf_pkg::SPILL_W:0] spill_factor,
    input logic [CARRIERS-1:0][sdf_pkg::SPILL_W-1:0] cross_factor,
    input logic [CARRIERS-1:0] weak_pair,
    input logic feed,
    input logic feed_ahead,
    input sdf_pkg::energy_t energy,
    input sdf_pkg::charge_t spill_next,
    input sdf_pkg::cancel_iq_t gamma,
    input logic [CARRIERS-1:0] pulse_before,
    input logic [CARRIERS-1:0][sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_in,
    output logic [sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_out,
    input logic [INDEX_W-1:0] decide_index,
    output logic [TRIES-1:0] fits,
    output logic [TRIES-1:0] room_fits,
    output logic [TRIES-1:0] weak_fits,
    input logic [CARRIERS-1:0] admit_all,
    input logic peak_admit,
    input logic [TRIES-1:1] peak_at_least,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_in_next,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_out_next,
    input logic admit,
    output logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] admitted,
    output sdf_pkg::charge_t spill_charge
);

  localparam int unsigned NC = sdf_pkg::NUM_CARRIERS;

  logic [NC-1:0][sdf_pkg::SPILL_W:0] spill_factor_all;
  logic [NC-1:0][sdf_pkg::SPILL_W-1:0] cross_factor_all;
  logic [NC-1:0] weak_pair_all;
  logic [NC-1:0] pulse_before_all;
  logic [NC-1:0][sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_in_all;
  logic [NC-1:0] admit_all_all;

  // Connect carriers 0 and 1 and silence carriers 2 and 3
  // Zero spill and cross factors leave the silent carriers' multipliers and
  // sum operands constant. A zero budget and cancellation sum remove the
  // allowance and energy multipliers, which the meter job keeps.
  always_comb begin
    spill_factor_all = '0;
    cross_factor_all = '0;
    weak_pair_all = '0;
    pulse_before_all = '0;
    magnitude_in_all = '0;
    admit_all_all = '0;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      spill_factor_all[carrier] = spill_factor[carrier];
      cross_factor_all[carrier] = cross_factor[carrier];
      weak_pair_all[carrier] = weak_pair[carrier];
      pulse_before_all[carrier] = pulse_before[carrier];
      magnitude_in_all[carrier] = magnitude_in[carrier];
      admit_all_all[carrier] = admit_all[carrier];
    end
  end

  sdf_cfr_budget #(
      .CARRIER(0)
  ) u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .leak_shift    (leak_shift),
      .budget        ('0),
      .share         ('0),
      .pulse_energy  (pulse_energy),
      .spill_factor  (spill_factor_all),
      .cross_factor  (cross_factor_all),
      .cross_stale   ('0),
      .weak_pair     (weak_pair_all),
      .total         ('0),
      .feed          (feed),
      .feed_ahead    (feed_ahead),
      .energy        (energy),
      .spill_next    (spill_next),
      .gamma         (gamma),
      .pulse_before  (pulse_before_all),
      .magnitude_in  (magnitude_in_all),
      .magnitude_out (magnitude_out),
      .decide_index  (decide_index),
      .fits          (fits),
      .room_fits     (room_fits),
      .weak_fits     (weak_fits),
      .admit_all     (admit_all_all),
      .peak_admit    (peak_admit),
      .peak_at_least (peak_at_least),
      .carry_in_next (carry_in_next),
      .carry_out_next(carry_out_next),
      .admit         (admit),
      .admitted      (admitted),
      .spill_charge  (spill_charge)
  );

endmodule
