// CFR budget gate meters and allowance

module sdf_pnr_cfr_budget_meter #(
    localparam int unsigned INDEX_W = sdf_cfr_stage_pkg::CPG_INDEX_W,
    localparam int unsigned TRIES   = sdf_cfr_stage_pkg::PART_TRIES
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [4:0] leak_shift,
    input logic [15:0] budget,
    input logic [sdf_cfr_stage_pkg::SHARE_W-1:0] share,
    input logic [sdf_pkg::SPILL_W:0] spill_factor,
    input logic weak_pair,
    input sdf_cfr_stage_pkg::total_iq_t [sdf_pkg::SAMPLES_PER_CLK-1:0] total,
    input logic feed,
    input logic feed_ahead,
    input sdf_pkg::energy_t energy,
    input sdf_pkg::charge_t spill_next,
    input logic [1:0] pulse_before,
    input logic [sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_in,
    output logic fits,
    output logic room_fits,
    output logic weak_fits,
    input logic [1:0] admit_all,
    input logic peak_admit,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_in_next,
    input logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] carry_out_next,
    input logic admit,
    output sdf_pkg::charge_t spill_charge
);

  localparam int unsigned NC = sdf_pkg::NUM_CARRIERS;

  logic [NC-1:0][sdf_pkg::SPILL_W:0] spill_factor_all;
  logic [NC-1:0] weak_pair_all;
  logic [NC-1:0] pulse_before_all;
  logic [NC-1:0][sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_in_all;
  logic [NC-1:0] admit_all_all;

  // The tries of the smaller parts and the prediction outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRIES-1:0] fits_all;
  logic [TRIES-1:0] room_fits_all;
  logic [TRIES-1:0] weak_fits_all;
  logic [sdf_cfr_stage_pkg::MAGNITUDE_W-1:0] magnitude_out;
  logic [sdf_cfr_stage_pkg::PREDICT_W-1:0] admitted;
  /* verilator lint_on UNUSEDSIGNAL */

  // Connect the spill of carrier 1 into carrier 0
  // The gate's own pulse stays at zero, and carriers 2 and 3 are silent, so
  // synthesis removes the prediction multipliers and the bank. The spill of
  // carrier 1 keeps the spill charge and the last operand of the measured
  // energy adder.
  always_comb begin
    spill_factor_all = '0;
    weak_pair_all = '0;
    pulse_before_all = '0;
    magnitude_in_all = '0;
    admit_all_all = '0;
    spill_factor_all[1] = spill_factor;
    weak_pair_all[1] = weak_pair;
    pulse_before_all[1:0] = pulse_before;
    magnitude_in_all[1] = magnitude_in;
    admit_all_all[1:0] = admit_all;
  end

  // Try the whole part only
  sdf_cfr_budget #(
      .CARRIER(0)
  ) u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .leak_shift    (leak_shift),
      .budget        (budget),
      .share         (share),
      .pulse_energy  ('0),
      .spill_factor  (spill_factor_all),
      .cross_factor  ('0),
      .cross_stale   ('0),
      .weak_pair     (weak_pair_all),
      .total         (total),
      .feed          (feed),
      .feed_ahead    (feed_ahead),
      .energy        (energy),
      .spill_next    (spill_next),
      .gamma         ('0),
      .pulse_before  (pulse_before_all),
      .magnitude_in  (magnitude_in_all),
      .magnitude_out (magnitude_out),
      .decide_index  (INDEX_W'(0)),
      .fits          (fits_all),
      .room_fits     (room_fits_all),
      .weak_fits     (weak_fits_all),
      .admit_all     (admit_all_all),
      .peak_admit    (peak_admit),
      .peak_at_least ('0),
      .carry_in_next (carry_in_next),
      .carry_out_next(carry_out_next),
      .admit         (admit),
      .admitted      (admitted),
      .spill_charge  (spill_charge)
  );

  assign fits      = fits_all[0];
  assign room_fits = room_fits_all[0];
  assign weak_fits = weak_fits_all[0];

endmodule
