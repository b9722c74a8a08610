// Basis term generator

module sdf_basis_gen #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.max_basis
) (
    input  logic                                                                clk,
    input  sdf_pkg::iq_t                                                        x,
    input  logic         [                  NB-1:0][        sdf_pkg::LAG_W-1:0] mem_lag,
    input  logic         [                  NB-1:0][        sdf_pkg::LAG_W-1:0] env_lag,
    input  logic         [                  NB-1:0][sdf_pkg::BASIS_POWER_W-1:0] power,
    input  logic         [                  NB-1:0]                             silent,
    output sdf_pkg::iq_t [                  NB-1:0]                             phi,
    output logic         [sdf_basis_pkg::AMP_W-1:0]                             amplitude
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  localparam int unsigned RADICAND_W = 2 * SAMPLE_W;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned SQRT_STEPS = 2;
  localparam int unsigned SQRT_LATENCY = ROOT_W / SQRT_STEPS;
  localparam int unsigned NP = NUM_POWERS;
  localparam int unsigned HISTORY = MEM_DEPTH;
  localparam int unsigned RAW_POWER_W = POWER_W + AMP_W;
  localparam int unsigned PHI_PRODUCT_W = SAMPLE_W + POWER_W;

  // Register stages after the input, counted from 1
  localparam int unsigned STAGE_AMP = 3 + SQRT_LATENCY;
  localparam int unsigned STAGE_POWERS = STAGE_AMP + 2 * (NP - 2);
  localparam int unsigned STAGE_SELECT = STAGE_POWERS + 1;

  localparam logic [POWER_W-1:0] UNITY = POWER_W'(1) << POWER_FRAC_W;
  localparam logic [RAW_POWER_W-1:0] POWER_HALF = RAW_POWER_W'(1) << (POWER_ROUND_SHIFT - 1);
  localparam logic signed [PHI_PRODUCT_W:0] PHI_HALF = (PHI_PRODUCT_W + 1)'(1) << (POWER_FRAC_W - 1);
  localparam logic [ROOT_W-1:0] AMP_MAX = ROOT_W'((1 << AMP_W) - 1);

  typedef logic [POWER_W-1:0] power_t;
  typedef logic [AMP_W-1:0] amp_t;
  typedef logic signed [PHI_PRODUCT_W-1:0] phi_product_t;

  // Square and sum
  logic signed [RADICAND_W-1:0] square_i;
  logic signed [RADICAND_W-1:0] square_q;
  logic [RADICAND_W-1:0] radicand;
  logic [ROOT_W-1:0] root;

  always_ff @(posedge clk) begin
    square_i <= x.i * x.i;
    square_q <= x.q * x.q;
    radicand <= $unsigned(square_i) + $unsigned(square_q);
  end

  sdf_dpd_sqrt #(
      .IN_W           (RADICAND_W),
      .STEPS_PER_STAGE(SQRT_STEPS)
  ) u_sqrt (
      .clk     (clk),
      .radicand(radicand),
      .root    (root)
  );

  // Clamp the amplitude to 15 bits
  always_ff @(posedge clk) begin
    amplitude <= (root > AMP_MAX) ? AMP_MAX[AMP_W-1:0] : root[AMP_W-1:0];
  end

  // Form the powers by rounded products, two stages each
  amp_t [NP-2:1] amp_pipe;
  power_t [NP-1:1] power_raw;
  logic [NP-1:2][RAW_POWER_W-1:0] power_product;

  // The first rounded product of 131072 and a leaves no remainder, so p_1 is
  // 4a and needs no multiplier.
  assign amp_pipe[1]  = amplitude;
  assign power_raw[1] = {1'b0, amplitude, 2'b00};

  for (genvar k = 2; k < NP; k++) begin : g_power
    always_ff @(posedge clk) begin
      power_product[k] <= power_raw[k-1] * amp_pipe[k-1];
      power_raw[k] <= power_t'((power_product[k] + POWER_HALF) >> POWER_ROUND_SHIFT);
    end

    if (k < NP - 1) begin : g_amp
      amp_t [1:0] amp_delayed;

      always_ff @(posedge clk) begin
        amp_delayed <= {amp_delayed[0], amp_pipe[k-1]};
      end

      assign amp_pipe[k] = amp_delayed[1];
    end
  end

  // Align every power with the last one
  power_t [NP-1:0] powers;

  assign powers[0] = UNITY;

  for (genvar k = 1; k < NP; k++) begin : g_align
    localparam int unsigned READY = (k == 1) ? STAGE_AMP : STAGE_AMP + 2 * (k - 1);

    if (READY < STAGE_POWERS) begin : g_delay
      sdf_delay #(
          .T    (power_t),
          .DELAY(STAGE_POWERS - READY)
      ) u_delay (
          .clk (clk),
          .din (power_raw[k]),
          .dout(powers[k])
      );
    end else begin : g_ready
      assign powers[k] = power_raw[k];
    end
  end

  // Keep the samples and powers of the last four samples
  iq_t x_aligned;

  sdf_delay #(
      .T    (iq_t),
      .DELAY(STAGE_POWERS)
  ) u_x_delay (
      .clk (clk),
      .din (x),
      .dout(x_aligned)
  );

  iq_t [HISTORY-1:0] x_history;
  power_t [HISTORY-1:0][NP-1:0] power_history;
  iq_t [HISTORY-1:1] x_held;
  power_t [HISTORY-1:1][NP-1:0] power_held;

  always_ff @(posedge clk) begin
    x_held[1] <= x_aligned;
    power_held[1] <= powers;
    for (int unsigned lag = 2; lag < HISTORY; lag++) begin
      x_held[lag] <= x_held[lag-1];
      power_held[lag] <= power_held[lag-1];
    end
  end

  always_comb begin
    x_history[0] = x_aligned;
    power_history[0] = powers;
    for (int unsigned lag = 1; lag < HISTORY; lag++) begin
      x_history[lag] = x_held[lag];
      power_history[lag] = power_held[lag];
    end
  end

  // Pick, multiply and round every term
  for (genvar t = 0; t < NB; t++) begin : g_term
    iq_t x_pick;
    power_t power_pick;
    logic silent_pick;
    phi_product_t product_i;
    phi_product_t product_q;
    logic silent_product;

    always_ff @(posedge clk) begin
      x_pick <= x_history[mem_lag[t]];
      power_pick <= power_history[env_lag[t]][power[t]];
      silent_pick <= silent[t];
    end

    always_ff @(posedge clk) begin
      product_i <= x_pick.i * $signed({1'b0, power_pick});
      product_q <= x_pick.q * $signed({1'b0, power_pick});
      silent_product <= silent_pick;
    end

    always_ff @(posedge clk) begin
      if (silent_product) begin
        phi[t] <= '0;
      end else begin
        phi[t].i <= sample_t'((PHI_HALF + product_i) >>> POWER_FRAC_W);
        phi[t].q <= sample_t'((PHI_HALF + product_q) >>> POWER_FRAC_W);
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (STAGE_SELECT + 2 == GEN_LATENCY)
    else $error("sdf_basis_gen: GEN_LATENCY does not match the pipeline");
    assert (STAGE_AMP == AMP_LATENCY)
    else $error("sdf_basis_gen: AMP_LATENCY does not match the pipeline");
  end
`endif

endmodule
