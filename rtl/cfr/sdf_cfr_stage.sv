// CFR stage

module sdf_cfr_stage #(
    parameter sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    parameter int unsigned   STAGE = 0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                clear,
    input  sdf_pkg::cfr_stage_cfg_t                             stage_cfg,
    input  sdf_pkg::carrier_cfg_t   [sdf_pkg::NUM_CARRIERS-1:0] carrier_cfg,
    input  sdf_pkg::pulse_table_t                               pulse_table,
    input  sdf_pkg::spill_table_t                               spill_table,
    input  logic                    [sdf_pkg::NUM_CARRIERS-1:0] spill_stale,
    input  sdf_pkg::cfr_bus_t                                   in,
    output sdf_pkg::cfr_bus_t                                   out,
    output logic                    [  sdf_pkg::NUM_GROUPS-1:0] peak_drop,
    output logic                    [sdf_pkg::NUM_CARRIERS-1:0] budget_refusal
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned NC = NUM_CARRIERS;
  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned REQUEST_DEPTH = GRANT_DELAY;
  localparam int unsigned GAMMA_HOLD = GRANT_DELAY - GAMMA_LATENCY;
  localparam int unsigned GAMMA_TO_BUDGET = GAMMA_HOLD - PREDICT_LATENCY;
  localparam int unsigned WEIGHTED_W = GAMMA_W + 17;
  localparam int unsigned ROTATED_W = GAMMA_W + SINCOS_W;
  localparam int unsigned TAP_PHASE = TAP_CANCEL - SINCOS_LATENCY;
  localparam int unsigned TAP_SUBTRACT = TAP_CANCEL + 3;
  localparam int unsigned TAP_RELEASE = TAP_CARRY + CARRY_HOLD;
  localparam int unsigned LIVE_W = (STAGE > 0) ? TAP_RELEASE : TAP_SUBTRACT;
  localparam int unsigned EMPTY_DEPTH = GAMMA_LATENCY - 1;
  localparam int unsigned CHARGE_DELAY = TAP_SUBTRACT - TAP_PEAK - GRANT_DELAY - 1;
  localparam int unsigned SPILL_DELAY = CHARGE_DELAY - SPILL_FEED_DELAY;
  localparam bit LAST_STAGE = STAGE == NUM_CFR_STAGES - 1;
  localparam logic [SHARE_W-1:0] SHARE_FULL = SHARE_W'(FULL_SHARE);

  typedef struct packed {
    logic valid;
    logic slot;
    logic owner;
    logic [NC-1:0] enable;
    logic [NC-1:0] group;
  } request_t;

  // Main path without the raw composite, which has its own delay
  typedef struct packed {
    comb_out_t main;
    cancel_t   cancel;
  } path_t;

  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic signed [ROTATED_W-1:0] rotated_t;
  typedef charge_t [NC-1:0] charges_t;

  // Stage 0 takes its own input as the raw composite and leaves in.raw unread
  /* verilator lint_off UNUSEDSIGNAL */
  cfr_bus_t in_gated;
  /* verilator lint_on UNUSEDSIGNAL */
  path_t path_in;
  cfr_raw_t raw_in;
  cfr_raw_t raw_subtract;
  path_t tap_peak;
  path_t tap_phase;
  path_t tap_enable;
  path_t tap_cancel;
  comb_out_t tap_group;
  comb_out_t tap_subtract;
  logic [LIVE_W-1:0] live;
  logic live_peak;
  logic live_subtract;

  peak_t peak;
  logic peak_valid;
  request_t [REQUEST_DEPTH-1:0] request;
  cancel_iq_t [NC-1:0] alpha;
  cfr_phase_t [NC-1:0] peak_phase;
  logic signed [NC-1:0][SINCOS_W-1:0] peak_cos;
  logic signed [NC-1:0][SINCOS_W-1:0] peak_sin;
  weighted_t [NC-1:0][1:0] weighted;
  cancel_iq_t [NC-1:0][2:0] scaled;
  rotated_t [NC-1:0][3:0] rotated;
  cancel_iq_t [NC-1:0][GAMMA_HOLD:0] gamma;
  // The group bits of a request are used only by the empty test
  /* verilator lint_off UNUSEDSIGNAL */
  request_t granted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NC-1:0] carries_pulse;
  logic [NUM_GROUPS-1:0] group_pulse;
  logic request_owner;

  logic grant;
  logic [CPG_INDEX_W-1:0] grant_index;
  logic [NC-1:0] decide;
  logic [NC-1:0] admit;
  logic [NC-1:0] refuse;
  logic [NC-1:0][PART_TRIES-1:0] fits;
  logic [NC-1:0][PART_TRIES-1:0] passes;
  logic [NC-1:0][PART_TRIES-1:1] own_at_least;
  logic [PART_TRIES-1:1] peak_at_least;
  logic [PART_SHIFT_W-1:0] peak_shift;
  logic peak_admit;
  // The last stage sends no charge on and leaves the admitted energies unread
  /* verilator lint_off UNUSEDSIGNAL */
  charges_t admitted;
  /* verilator lint_on UNUSEDSIGNAL */
  charges_t carry_in_next;
  charges_t carry_out_next;
  charges_t charge_out;
  charges_t spill_out;
  // The last stage feeds its spill into its own buckets only
  /* verilator lint_off UNUSEDSIGNAL */
  charges_t spill_charge;
  /* verilator lint_on UNUSEDSIGNAL */
  charges_t spill_next;
  logic feed_ahead;
  logic [NC-1:0] pulse_before;
  spill_table_t spill_entry;
  logic [NC-1:0][NC-1:0][SPILL_W:0] spill_sum;
  logic [NC-1:0][NC-1:0] spill_weak;
  logic [NC-1:0][NC-1:0] spill_nonzero;
  logic [NC-1:0][MAGNITUDE_W-1:0] magnitudes;
  logic [NC-1:0][NC-1:0][SPILL_W:0] spill_from;
  logic [NC-1:0][NC-1:0][SPILL_W-1:0] cross_into;
  logic [NC-1:0][NC-1:0] stale_into;
  logic [NC-1:0][NC-1:0] weak_into;
  logic [NC-1:0][PART_TRIES-1:0] room_fits;
  logic [NC-1:0][PART_TRIES-1:0] weak_fits;
  logic [NC-1:0][NC-1:0] neighbour;
  logic [NC-1:0][NC-1:0][PART_TRIES-1:0] meets;
  logic [NC-1:0][PART_TRIES-1:0] neighbour_fits;
  logic [PART_SHIFT_W-1:0] load_shift;
  logic [1:0] load_valid;
  logic [1:0][CPG_INDEX_W-1:0] load_index;
  cancel_iq_t [1:0][NC-1:0] load_gamma;
  logic [NUM_CPG-1:0] cpg_busy;
  logic [NUM_CPG-1:0] cpg_active;
  cpg_product_t [NUM_CPG-1:0] cpg_product;

  cancel_t own_cancel;
  total_iq_t [NC-1:0][NS-1:0] total;
  cancel_t cancel_sum;
  cancel_t cancel_out;
  upconvert_iq_t [NS-1:0] upconverted;
  upconvert_iq_t [NS-1:0] upconverted_group0;
  cfr_bus_t result;

  // Gate the input in soft reset
  assign in_gated = clear ? '0 : in;
  assign path_in.main = in_gated.main;
  assign path_in.cancel = in_gated.cancel;

  // Take the raw composite, which is the input itself in the first stage
  if (STAGE == 0) begin : g_raw_first
    assign raw_in.x = in_gated.main.x;
    assign raw_in.x0 = in_gated.main.x0;
    assign raw_subtract.x = tap_subtract.x;
    assign raw_subtract.x0 = tap_subtract.x0;
  end else begin : g_raw_later
    assign raw_in = in_gated.raw;

    sdf_cfr_delay #(
        .T    (cfr_raw_t),
        .DELAY(TAP_SUBTRACT)
    ) u_delay_raw (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (raw_in),
        .dout (raw_subtract)
    );
  end

  // Delay the main path, with taps for each consumer. The two long
  // segments sit in register files.
  sdf_cfr_delay #(
      .T    (path_t),
      .DELAY(TAP_PEAK)
  ) u_delay_peak (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (path_in),
      .dout (tap_peak)
  );

  sdf_cfr_delay #(
      .T    (path_t),
      .DELAY(TAP_PHASE - TAP_PEAK)
  ) u_delay_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (tap_peak),
      .dout (tap_phase)
  );

  sdf_delay #(
      .T    (path_t),
      .DELAY(TAP_CANCEL - 1 - TAP_PHASE)
  ) u_delay_enable (
      .clk (clk),
      .din (tap_phase),
      .dout(tap_enable)
  );

  sdf_delay #(
      .T    (path_t),
      .DELAY(1)
  ) u_delay_cancel (
      .clk (clk),
      .din (tap_enable),
      .dout(tap_cancel)
  );

  sdf_delay #(
      .T    (comb_out_t),
      .DELAY(1)
  ) u_delay_group (
      .clk (clk),
      .din (tap_cancel.main),
      .dout(tap_group)
  );

  sdf_delay #(
      .T    (comb_out_t),
      .DELAY(TAP_SUBTRACT - TAP_CANCEL - 1)
  ) u_delay_subtract (
      .clk (clk),
      .din (tap_group),
      .dout(tap_subtract)
  );

  // Track which delayed samples were taken outside reset and soft reset.
  // Soft reset empties the whole track, so no sample from before it leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (clear) begin
      live <= '0;
    end else begin
      live <= {live[LIVE_W-2:0], 1'b1};
    end
  end

  assign live_peak = live[TAP_PEAK-1];
  assign live_subtract = live[TAP_SUBTRACT-1];

  // Find peaks
  sdf_cfr_peak_detect #(
      .CFG(CFG)
  ) u_peak_detect (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .x        (in_gated.main.x),
      .x0       (in_gated.main.x0),
      .raw_x    (raw_in.x),
      .raw_x0   (raw_in.x0),
      .threshold(stage_cfg.threshold),
      .pulse_len(stage_cfg.pulse_len),
      .peak     (peak)
  );

  assign peak_valid = peak.valid && live_peak && !clear;

  // Carry the peak's control fields to the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
    end else if (clear) begin
      request <= '0;
    end else begin
      request[0].valid  <= peak_valid;
      request[0].slot   <= peak.slot;
      request[0].owner  <= peak.owner;
      request[0].enable <= tap_peak.main.enable;
      request[0].group  <= tap_peak.main.group;
      for (int unsigned depth = 1; depth < REQUEST_DEPTH; depth++) begin
        request[depth] <= request[depth-1];
      end
      request[EMPTY_DEPTH+1].valid <= request[EMPTY_DEPTH].valid && carries_pulse != '0;
      request[EMPTY_DEPTH+1].owner <= request_owner;
    end
  end

  assign granted = request[REQUEST_DEPTH-1];

  // Pick each carrier's group share and phase at the peak sample
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      alpha[carrier] <= peak.alpha[tap_peak.main.group[carrier]];
      peak_phase[carrier] <= tap_peak.main.phase[carrier][peak.slot];
    end
  end

  for (genvar carrier = 0; carrier < NC; carrier++) begin : g_peak_sincos
    sdf_sincos u_sincos (
        .clk    (clk),
        .phase  (peak_phase[carrier]),
        .cos_out(peak_cos[carrier]),
        .sin_out(peak_sin[carrier])
    );
  end

  // Weight each share, gamma = alpha * w * conj(e^{j theta})
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      weighted[carrier][0] <= alpha[carrier].i * signed'({1'b0, carrier_cfg[carrier].cfr_weight});
      weighted[carrier][1] <= alpha[carrier].q * signed'({1'b0, carrier_cfg[carrier].cfr_weight});
      scaled[carrier][0].i <= saturate_cancel(
          (64'(weighted[carrier][0]) + 64'(2 ** (WEIGHT_FRAC - 1))) >>> WEIGHT_FRAC
      );
      scaled[carrier][0].q <= saturate_cancel(
          (64'(weighted[carrier][1]) + 64'(2 ** (WEIGHT_FRAC - 1))) >>> WEIGHT_FRAC
      );
      scaled[carrier][1] <= scaled[carrier][0];
      scaled[carrier][2] <= scaled[carrier][1];
      rotated[carrier][0] <= scaled[carrier][2].i * signed'(peak_cos[carrier]);
      rotated[carrier][1] <= scaled[carrier][2].q * signed'(peak_sin[carrier]);
      rotated[carrier][2] <= scaled[carrier][2].q * signed'(peak_cos[carrier]);
      rotated[carrier][3] <= scaled[carrier][2].i * signed'(peak_sin[carrier]);
      gamma[carrier][0].i <= saturate_cancel(
          (64'(rotated[carrier][0]) + 64'(rotated[carrier][1]) + 64'(2 ** (SINCOS_FRAC - 1)))
          >>> SINCOS_FRAC
      );
      gamma[carrier][0].q <= saturate_cancel(
          (64'(rotated[carrier][2]) - 64'(rotated[carrier][3]) + 64'(2 ** (SINCOS_FRAC - 1)))
          >>> SINCOS_FRAC
      );
      for (int unsigned depth = 1; depth <= GAMMA_HOLD; depth++) begin
        gamma[carrier][depth] <= gamma[carrier][depth-1];
      end
    end
  end

  // Remove a peak whose parts are all disabled or at most one LSB before it takes a generator
  always_comb begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      carries_pulse[carrier] = request[EMPTY_DEPTH].enable[carrier] && !faint(gamma[carrier][0]);
    end
  end

  // Hand a peak to the other group when only that group's parts carry a pulse
  always_comb begin
    group_pulse = '0;
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      if (carries_pulse[carrier]) begin
        group_pulse[request[EMPTY_DEPTH].group[carrier]] = 1'b1;
      end
    end
    request_owner = request[EMPTY_DEPTH].owner;
    if (!group_pulse[request_owner]) begin
      request_owner = !request_owner;
    end
  end

  // Assign generators
  sdf_cfr_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .guaranteed   (stage_cfg.guaranteed),
      .request      (request[REQUEST_DEPTH-2].valid),
      .request_owner(request[REQUEST_DEPTH-2].owner),
      .request_slot (request[REQUEST_DEPTH-2].slot),
      .grant        (grant),
      .grant_index  (grant_index),
      .drop         (peak_drop),
      .busy         (cpg_busy)
  );

  // Mark the parts that carry a pulse two clocks before the decision
  always_comb begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      pulse_before[carrier] = request[REQUEST_DEPTH-3].enable[carrier] &&
          !faint(gamma[carrier][GAMMA_HOLD-2]);
    end
  end

  // Charge a pair at full scale while either carrier's entries are stale
  always_comb begin
    for (int unsigned source = 0; source < NC; source++) begin
      for (int unsigned target = 0; target < NC; target++) begin
        spill_entry[source][target] = spill_table[source][target];
        if (spill_stale[source] || spill_stale[target]) begin
          spill_entry[source][target] = '1;
        end
      end
    end
  end

  // Add each pair's spill and cross-term bound once and mark the weak and the nonzero pairs, since
  // the table only changes with the detectors off. The neighbour test reads the stale marks through
  // this register too, to keep the late ports off the decision, which the 8 clocks that a mark may
  // take to settle allow.
  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < NC; source++) begin
      for (int unsigned target = 0; target < NC; target++) begin
        spill_nonzero[source][target] <= spill_entry[source][target] != '0;
        spill_sum[source][target] <= (SPILL_W + 1)'(spill_entry[source][target].spill)
                                   + (SPILL_W + 1)'(spill_entry[source][target].cross_bound);
        spill_weak[source][target] <= (SPILL_W + 1)'(spill_entry[source][target].spill)
            + (SPILL_W + 1)'(spill_entry[source][target].cross_bound)
            < (SPILL_W + 1)'(WEAK_PAIR_LIMIT);
      end
    end
  end

  // Route each part's spill to the carrier it lands in, and each test of it back to the part. The
  // cross-term bounds go out with their stale marks, which the gate applies after its multipliers
  // because the marks come late from the register file.
  always_comb begin
    for (int unsigned source = 0; source < NC; source++) begin
      for (int unsigned target = 0; target < NC; target++) begin
        spill_from[target][source] = spill_sum[source][target];
        cross_into[target][source] = spill_table[source][target].cross_bound;
        stale_into[target][source] = spill_stale[source] || spill_stale[target];
        weak_into[target][source]  = spill_weak[source][target];
      end
    end
  end

  // Let a weak part meet a carrier through the weak test once the carrier's room test fails at
  // every shift
  always_comb begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      for (int unsigned other = 0; other < NC; other++) begin
        meets[carrier][other] = room_fits[other] | ({PART_TRIES{spill_weak[carrier][other]
            && !room_fits[other][PART_TRIES-1]}} & weak_fits[other]);
      end
    end
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      neighbour_fits[carrier] = '1;
      for (int unsigned other = 0; other < NC; other++) begin
        neighbour[carrier][other] = other != carrier && granted.enable[other]
                                 && spill_nonzero[carrier][other];
        if (neighbour[carrier][other]) begin
          neighbour_fits[carrier] &= meets[carrier][other];
        end
      end
    end
  end

  // Find each part's own shift, the smallest at which its own test passes and it meets every
  // neighbour. The stage decides here rather than in the gates, so that the other gates' tests
  // cross a gate's ports only once on their way to the peak's shift.
  always_comb begin
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      passes[carrier] = fits[carrier] & neighbour_fits[carrier];
      admit[carrier]  = decide[carrier] && passes[carrier] != '0;
      for (int unsigned part = 1; part < PART_TRIES; part++) begin
        own_at_least[carrier][part] = admit[carrier]
            && (passes[carrier] & PART_TRIES'((1 << part) - 1)) == '0;
      end
    end
  end

  // Admit every part with an own shift at the largest of them, and count a fraction as a refusal
  always_comb begin
    peak_admit = admit != '0;
    peak_at_least = '0;
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      peak_at_least |= own_at_least[carrier];
    end
    peak_shift = '0;
    for (int unsigned part = 1; part < PART_TRIES; part++) begin
      if (peak_at_least[part]) begin
        peak_shift = PART_SHIFT_W'(part);
      end
    end
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      refuse[carrier] = decide[carrier] && (!admit[carrier] || peak_at_least[1]);
    end
  end

  // Flag the measured energy's feed two clocks ahead of the bucket, since the gate registers it
  assign feed_ahead = live[TAP_SUBTRACT-3];

  // Gate each carrier's part against its budget
  for (genvar carrier = 0; carrier < NC; carrier++) begin : g_budget
    assign decide[carrier] = grant && granted.enable[carrier] && !faint(gamma[carrier][GAMMA_HOLD]);

    sdf_cfr_budget #(
        .CFG    (CFG),
        .CARRIER(carrier)
    ) u_budget (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .leak_shift    (stage_cfg.leak_shift),
        .budget        (carrier_cfg[carrier].evm_budget),
        .share         ((STAGE == 0) ? SHARE_W'(stage_cfg.budget_share) : SHARE_FULL),
        .pulse_energy  (carrier_cfg[carrier].pulse_energy),
        .spill_factor  (spill_from[carrier]),
        .cross_factor  (cross_into[carrier]),
        .cross_stale   (stale_into[carrier]),
        .weak_pair     (weak_into[carrier]),
        .total         (total[carrier]),
        .feed          (live_subtract),
        .feed_ahead    (feed_ahead),
        .energy        (tap_subtract.energy[carrier]),
        .spill_next    (spill_next[carrier]),
        .gamma         (gamma[carrier][GAMMA_TO_BUDGET]),
        .pulse_before  (pulse_before),
        .magnitude_in  (magnitudes),
        .magnitude_out (magnitudes[carrier]),
        .decide_index  (grant_index),
        .fits          (fits[carrier]),
        .room_fits     (room_fits[carrier]),
        .weak_fits     (weak_fits[carrier]),
        .admit_all     (admit),
        .peak_admit    (peak_admit),
        .peak_at_least (peak_at_least),
        .carry_in_next (carry_in_next[carrier]),
        .carry_out_next(carry_out_next[carrier]),
        .admit         (admit[carrier]),
        .admitted      (admitted[carrier]),
        .spill_charge  (spill_charge[carrier])
    );
  end

  // Carry the earlier stages' charge of each sample into the gate and out again, tapped a clock
  // early because the gate registers it
  if (STAGE > 0) begin : g_carry
    charges_t carry_enter;
    charges_t carry_leave;

    sdf_cfr_delay #(
        .T    (charges_t),
        .DELAY(TAP_CARRY - 1)
    ) u_delay_carry_in (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (in_gated.charge),
        .dout (carry_enter)
    );

    sdf_cfr_delay #(
        .T    (charges_t),
        .DELAY(CARRY_HOLD)
    ) u_delay_carry_out (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (carry_enter),
        .dout (carry_leave)
    );

    // Count only charges of samples taken since the last reset or soft reset
    assign carry_in_next  = live[TAP_CARRY-2] ? carry_enter : '0;
    assign carry_out_next = live[TAP_RELEASE-2] ? carry_leave : '0;

    // Feed the earlier stages' spill with the energies of its sample
    sdf_cfr_delay #(
        .T    (charges_t),
        .DELAY(TAP_SUBTRACT - 2)
    ) u_delay_spill (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (in_gated.spill),
        .dout (spill_next)
    );
  end else begin : g_no_carry
    assign carry_in_next  = '0;
    assign carry_out_next = '0;
    assign spill_next     = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_refusal <= '0;
    end else begin
      budget_refusal <= clear ? '0 : refuse;
    end
  end

  // Send this stage's charge and spill on with the peak sample, except from the last stage
  if (LAST_STAGE) begin : g_charge_last
    assign charge_out = '0;
    assign spill_out  = '0;
  end else begin : g_charge_send
    charges_t own_charge_late;
    charges_t own_total;
    charges_t own_spill;
    charges_t own_charge_out;
    charges_t own_spill_out;

    // Add the spill that the peak's other parts put into each carrier, which is known a clock later
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_charge_late <= '0;
        own_total <= '0;
        own_spill <= '0;
      end else if (clear) begin
        own_charge_late <= '0;
        own_total <= '0;
        own_spill <= '0;
      end else begin
        own_charge_late <= admitted;
        for (int unsigned carrier = 0; carrier < NC; carrier++) begin
          own_total[carrier] <= saturate_charge(own_charge_late[carrier], spill_charge[carrier]);
        end
        own_spill <= spill_charge;
      end
    end

    sdf_delay #(
        .T    (charges_t),
        .DELAY(SPILL_DELAY)
    ) u_delay_charge (
        .clk (clk),
        .din (own_total),
        .dout(own_charge_out)
    );

    sdf_delay #(
        .T    (charges_t),
        .DELAY(SPILL_DELAY)
    ) u_delay_own_spill (
        .clk (clk),
        .din (own_spill),
        .dout(own_spill_out)
    );

    if (STAGE > 0) begin : g_charge_sum
      charges_t charge_earlier;
      charges_t spill_earlier;

      sdf_cfr_delay #(
          .T    (charges_t),
          .DELAY(TAP_SUBTRACT)
      ) u_delay_charge_earlier (
          .clk  (clk),
          .rst_n(rst_n),
          .din  (in_gated.charge),
          .dout (charge_earlier)
      );

      sdf_delay #(
          .T    (charges_t),
          .DELAY(2)
      ) u_delay_spill_earlier (
          .clk (clk),
          .din (spill_next),
          .dout(spill_earlier)
      );

      always_comb begin
        for (int unsigned carrier = 0; carrier < NC; carrier++) begin
          charge_out[carrier] = saturate_charge(charge_earlier[carrier], own_charge_out[carrier]);
          spill_out[carrier]  = saturate_charge(spill_earlier[carrier], own_spill_out[carrier]);
        end
      end
    end else begin : g_charge_first
      assign charge_out = own_charge_out;
      assign spill_out  = own_spill_out;
    end
  end

  // Hand the admitted coefficients to the generator two clocks after its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= '0;
      load_index <= '0;
    end else if (clear) begin
      load_valid <= '0;
      load_index <= '0;
    end else begin
      load_valid <= {load_valid[0], grant};
      load_index <= {load_index[0], grant_index};
    end
  end

  // Scale each admitted coefficient down to the peak's fraction
  always_ff @(posedge clk) begin
    load_shift <= peak_shift;
    for (int unsigned carrier = 0; carrier < NC; carrier++) begin
      load_gamma[0][carrier]   <= admit[carrier] ? gamma[carrier][GAMMA_HOLD] : '0;
      load_gamma[1][carrier].i <= shift_toward_zero(load_gamma[0][carrier].i, load_shift);
      load_gamma[1][carrier].q <= shift_toward_zero(load_gamma[0][carrier].q, load_shift);
    end
  end

  // Pulse generators
  for (genvar index = 0; index < NUM_CPG; index++) begin : g_cpg
    sdf_cfr_cpg #(
        .CFG(CFG)
    ) u_cpg (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .start      (grant && grant_index == index),
        .start_slot (granted.slot),
        .load       (load_valid[1] && load_index[1] == index),
        .gamma_in   (load_gamma[1]),
        .pulse_table(pulse_table),
        .active     (cpg_active[index]),
        .product    (cpg_product[index])
    );
  end

  // Sum the generators and add the earlier stages' cancellation
  sdf_cfr_cancel_sum #(
      .CFG  (CFG),
      .STAGE(STAGE)
  ) u_cancel_sum (
      .clk    (clk),
      .product(cpg_product),
      .enable (tap_enable.main.enable),
      .earlier(tap_cancel.cancel),
      .own    (own_cancel),
      .total  (total),
      .sum    (cancel_sum)
  );

  sdf_delay #(
      .T    (cancel_t),
      .DELAY(TAP_SUBTRACT - TAP_CANCEL - 1)
  ) u_delay_cancel_sum (
      .clk (clk),
      .din (cancel_sum),
      .dout(cancel_out)
  );

  // Move each carrier's cancellation to its frequency
  sdf_cfr_upconvert #(
      .CFG(CFG)
  ) u_upconvert (
      .clk         (clk),
      .cancel      (own_cancel),
      .phase       (tap_phase.main.phase),
      .group       (tap_group.group),
      .total       (upconverted),
      .total_group0(upconverted_group0)
  );

  // Subtract from the delayed composite and group-0 composite
  always_comb begin
    result.raw    = raw_subtract;
    result.main   = tap_subtract;
    result.cancel = cancel_out;
    result.charge = charge_out;
    result.spill  = spill_out;
    for (int unsigned sample = 0; sample < NS; sample ++) begin
      result.main.x[sample].i =
          saturate_sample(64'(tap_subtract.x[sample].i) - 64'(upconverted[sample].i));
      result.main.x[sample].q =
          saturate_sample(64'(tap_subtract.x[sample].q) - 64'(upconverted[sample].q));
      result.main.x0[sample].i =
          saturate_sample(64'(tap_subtract.x0[sample].i) - 64'(upconverted_group0[sample].i));
      result.main.x0[sample].q =
          saturate_sample(64'(tap_subtract.x0[sample].q) - 64'(upconverted_group0[sample].q));
    end
  end

  // Zero the output until the delay holds samples taken after reset or soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      out <= (live_subtract && !clear) ? result : '0;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS);
    assert (CFG.num_cpg == NUM_CPG);
    assert (CFG.pulse_span == PULSE_SPAN);
    assert (STAGE < NUM_CFR_STAGES);
  end

  // Grants follow requests by one clock
  assert property (@(posedge clk) disable iff (!rst_n || clear) grant |-> granted.valid)
  else $error("sdf_cfr_stage: grant without a request");
  assert property (@(posedge clk) disable iff (!rst_n || clear) (refuse | admit) != '0 |-> grant)
  else $error("sdf_cfr_stage: budget decision without a grant");
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    granted.valid |-> grant || peak_drop != '0)
  else $error("sdf_cfr_stage: request neither granted nor dropped");

  assert property (@(posedge clk) disable iff (!rst_n || clear)
    granted.valid && !grant |-> peak_drop[granted.owner])
  else $error("sdf_cfr_stage: drop charged to the wrong group");
  assert property (@(posedge clk) disable iff (!rst_n) TAP_SUBTRACT + 1 == STAGE_LATENCY)
  else $error("sdf_cfr_stage: output register off the stage latency");

  // Allocator and generators agree on the busy state
  for (genvar index = 0; index < NUM_CPG; index++) begin : g_busy
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      cpg_busy[index] |-> cpg_active[index] || (grant && grant_index == index))
    else $error("sdf_cfr_stage: generator %0d busy but idle", index);
  end

  // A granted generator starts
  for (genvar index = 0; index < NUM_CPG; index++) begin : g_start
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      grant && grant_index == index |=> cpg_active[index])
    else $error("sdf_cfr_stage: generator %0d did not start", index);
  end

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> out == '0)
  else $error("sdf_cfr_stage: output not zero in soft reset");

  // Admitted parts pass their tests at the peak's shift, and meet a carrier that they are strong
  // towards only through its full room test
  for (genvar carrier = 0; carrier < NC; carrier++) begin : g_admit_check
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      admit[carrier] |-> fits[carrier][peak_shift] && neighbour_fits[carrier][peak_shift])
    else $error("sdf_cfr_stage: part %0d admitted past a test at the peak's shift", carrier);
    for (genvar other = 0; other < NC; other++) begin : g_strong
      assert property (@(posedge clk) disable iff (!rst_n || clear)
        admit[carrier] && neighbour[carrier][other] && !spill_weak[carrier][other]
            |-> room_fits[other][peak_shift])
      else $error("sdf_cfr_stage: part %0d admitted past the room of carrier %0d", carrier, other);
    end
  end
`endif

endmodule
