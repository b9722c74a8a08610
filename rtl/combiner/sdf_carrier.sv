// Carrier channel

module sdf_carrier #(
    // The build configuration has no option that changes a carrier channel
    /* verilator lint_off UNUSEDPARAM */
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned MIXED_W = 19,
    parameter int unsigned MIXED_STAGE = 16
) (
    input  logic                                                              clk,
    // Assertions across clocks sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                              flush,
    input  logic                                                              nco_hold,
    input  logic                                                              nco_load,
    input  logic                  [          sdf_pkg::NCO_W-1:0]              nco_load_phase,
    input  sdf_pkg::cadence_t                                                 cadence,
    input  logic                  [         sdf_pkg::DATA_W-1:0]              tdata,
    input  logic                                                              tvalid,
    output logic                                                              tready,
    // The CFR fields of the carrier configuration are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::carrier_cfg_t                                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed           [sdf_pkg::SAMPLES_PER_CLK-1:0][MIXED_W-1:0] mixed_i,
    output logic signed           [sdf_pkg::SAMPLES_PER_CLK-1:0][MIXED_W-1:0] mixed_q,
    output sdf_pkg::cfr_phase_t   [sdf_pkg::SAMPLES_PER_CLK-1:0]              phase,
    output logic                                                              enable,
    output logic                                                              group,
    output logic                                                              underflow,
    output logic                  [                        31:0]              power
);

  import sdf_pkg::*;
  import sdf_comb_table_pkg::*;

  localparam int unsigned SAMPLES = SAMPLES_PER_CLK;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 14;
  localparam int unsigned PRODUCT_W = SAMPLE_W + GAIN_W + 1;
  localparam int unsigned HB_LINE = 2 * HB_PAIRS;
  localparam int unsigned HB_CENTRE_TAP = HB_PAIRS;
  localparam int unsigned PRE_W = FILTER_IN_W[0];
  localparam int unsigned U_W = FILTER_IN_W[1];
  localparam int unsigned U_LINE = P3_TAPS + 1;
  localparam int unsigned Y_W = 18;
  localparam int unsigned MIX_PRODUCT_W = Y_W + SINCOS_W;
  localparam int unsigned MIX_SHIFT = SINCOS_W - 1;
  localparam int unsigned METER_COUNT_W = 15;
  localparam int unsigned METER_ACC_W = 2 * SAMPLE_W + METER_COUNT_W;
  localparam int unsigned METER_SHIFT_W = 4;
  localparam int unsigned POWER_W = $bits(power);

  // Cadence values seen by each step for the sample accepted on cadence 0
  localparam cadence_t CAD_ACCEPT = cadence_t'(0);
  localparam cadence_t CAD_I = cadence_t'(0);
  localparam cadence_t CAD_Q = cadence_t'(1);
  localparam cadence_t CAD_SHIFT = cadence_t'(2);
  localparam cadence_t CAD_HB_I = cadence_t'(1);
  localparam cadence_t CAD_PAIR_0 = cadence_t'(1);
  localparam cadence_t CAD_PAIR_1 = cadence_t'(2);

  // Delays that line up enable, group and phase with the mixer output
  localparam int unsigned P3_STAGES = FILTER_TREE_STAGES[1];
  localparam int unsigned META_DELAY = MIXED_STAGE - 1;
  localparam int unsigned PHASE_DELAY = SINCOS_LATENCY + 2;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [2*SAMPLE_W-1:0] square_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [MIX_PRODUCT_W-1:0] mix_product_t;
  typedef logic signed [MIXED_W-1:0] mixed_t;
  typedef logic signed [SINCOS_W-1:0] sincos_t;

  // Input acceptance
  logic accept;
  sample_t in_i;
  sample_t in_q;
  logic [GAIN_W-1:0] gain;
  logic enable_in;
  logic group_in;
  logic live_in;

  assign tready = (cadence == CAD_ACCEPT) && cfg.enable && !flush;
  assign accept = tready && tvalid;

  always_ff @(posedge clk) begin
    if (cadence == CAD_ACCEPT) begin
      in_i <= accept ? sample_t'(tdata[SAMPLE_W-1:0]) : '0;
      in_q <= accept ? sample_t'(tdata[DATA_W-1:SAMPLE_W]) : '0;
      gain <= cfg.gain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_in <= 1'b0;
      group_in  <= 1'b0;
      live_in   <= 1'b0;
      underflow <= 1'b0;
    end else begin
      if (cadence == CAD_ACCEPT) begin
        enable_in <= tready;
        group_in  <= cfg.group;
        live_in   <= !flush;
      end
      underflow <= tready && !tvalid;
    end
  end

  // Gain product
  product_t product_i;
  product_t product_q;

  always_ff @(posedge clk) begin
    product_i <= product_t'(in_i) * product_t'({1'b0, gain});
    product_q <= product_t'(in_q) * product_t'({1'b0, gain});
  end

  // Round, saturate and shift into the half-band line
  localparam product_t SAMPLE_MAX = product_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam product_t SAMPLE_MIN = -product_t'(1 << (SAMPLE_W - 1));

  function automatic sample_t scale(product_t product);
    product_t rounded;
    rounded = (product + product_t'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC;
    if (rounded > SAMPLE_MAX) begin
      return sample_t'(SAMPLE_MAX);
    end else if (rounded < SAMPLE_MIN) begin
      return sample_t'(SAMPLE_MIN);
    end
    return sample_t'(rounded);
  endfunction

  sample_t line_i[HB_LINE];
  sample_t line_q[HB_LINE];

  always_ff @(posedge clk) begin
    if (flush) begin
      for (int tap = 0; tap < HB_LINE; tap++) begin
        line_i[tap] <= '0;
        line_q[tap] <= '0;
      end
    end else if (cadence == CAD_SHIFT) begin
      line_i[0] <= scale(product_i);
      line_q[0] <= scale(product_q);
      for (int tap = 1; tap < HB_LINE; tap++) begin
        line_i[tap] <= line_i[tap-1];
        line_q[tap] <= line_q[tap-1];
      end
    end
  end

  // Pre-add symmetric pairs, I on cadence 0 and Q on cadence 1
  pre_t pre[HB_PAIRS];
  u_t hb_out;
  u_t hb_hold_i;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < HB_PAIRS; pair++) begin
      if (cadence == CAD_Q) begin
        pre[pair] <= pre_t'(line_q[pair]) + pre_t'(line_q[HB_LINE-1-pair]);
      end else begin
        pre[pair] <= pre_t'(line_i[pair]) + pre_t'(line_i[HB_LINE-1-pair]);
      end
    end
  end

  sdf_comb_fir #(
      .FILTER  (0),
      .NUM_TAPS(HB_PAIRS),
      .OUT_W   (U_W)
  ) u_half_band (
      .clk   (clk),
      .taps  (pre),
      .result(hb_out)
  );

  // Shift both half-band outputs into the 3x line. The odd output is the
  // centre tap, which has moved one place further by the time the line shifts.
  u_t line3_i[U_LINE];
  u_t line3_q[U_LINE];

  always_ff @(posedge clk) begin
    if (cadence == CAD_HB_I) begin
      hb_hold_i <= hb_out;
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      for (int tap = 0; tap < U_LINE; tap++) begin
        line3_i[tap] <= '0;
        line3_q[tap] <= '0;
      end
    end else if (cadence == CAD_SHIFT) begin
      line3_i[0] <= u_t'(line_i[HB_CENTRE_TAP]);
      line3_q[0] <= u_t'(line_q[HB_CENTRE_TAP]);
      line3_i[1] <= hb_hold_i;
      line3_q[1] <= hb_out;
      for (int tap = 2; tap < U_LINE; tap++) begin
        line3_i[tap] <= line3_i[tap-2];
        line3_q[tap] <= line3_q[tap-2];
      end
    end
  end

  // Select each phase filter's window: the even sample uses taps 1 to 7,
  // the odd sample taps 0 to 6
  logic [P3_PHASES-1:0] odd_window;
  u_t window_i[P3_PHASES][P3_TAPS];
  u_t window_q[P3_PHASES][P3_TAPS];
  y_t phase_i[P3_PHASES];
  y_t phase_q[P3_PHASES];

  assign odd_window[0] = cadence == cadence_t'(1);
  assign odd_window[1] = cadence == cadence_t'(2);
  assign odd_window[2] = cadence == cadence_t'(2);

  for (genvar unit = 0; unit < P3_PHASES; unit++) begin : g_phase
    always_ff @(posedge clk) begin
      for (int tap = 0; tap < P3_TAPS; tap++) begin
        window_i[unit][tap] <= odd_window[unit] ? line3_i[tap] : line3_i[tap+1];
        window_q[unit][tap] <= odd_window[unit] ? line3_q[tap] : line3_q[tap+1];
      end
    end

    sdf_comb_fir #(
        .FILTER  (1 + unit),
        .NUM_TAPS(P3_TAPS),
        .OUT_W   (Y_W)
    ) u_phase_i (
        .clk   (clk),
        .taps  (window_i[unit]),
        .result(phase_i[unit])
    );

    sdf_comb_fir #(
        .FILTER  (1 + unit),
        .NUM_TAPS(P3_TAPS),
        .OUT_W   (Y_W)
    ) u_phase_q (
        .clk   (clk),
        .taps  (window_q[unit]),
        .result(phase_q[unit])
    );
  end

  // Order the phase outputs into sample pairs
  y_t y_i[SAMPLES];
  y_t y_q[SAMPLES];

  always_ff @(posedge clk) begin
    case (cadence)
      CAD_PAIR_0: begin
        y_i[0] <= phase_i[0];
        y_q[0] <= phase_q[0];
        y_i[1] <= phase_i[1];
        y_q[1] <= phase_q[1];
      end
      CAD_PAIR_1: begin
        y_i[0] <= phase_i[2];
        y_q[0] <= phase_q[2];
        y_i[1] <= phase_i[0];
        y_q[1] <= phase_q[0];
      end
      default: begin
        y_i[0] <= phase_i[1];
        y_q[0] <= phase_q[1];
        y_i[1] <= phase_i[2];
        y_q[1] <= phase_q[2];
      end
    endcase
  end

  // NCO and sine generators
  logic [SAMPLES-1:0][NCO_W-1:0] nco_phase;
  cfr_phase_t [SAMPLES-1:0] mixer_phase;
  sincos_t cosine[SAMPLES];
  sincos_t sine[SAMPLES];

  sdf_comb_nco u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (nco_hold),
      .load      (nco_load),
      .load_phase(nco_load_phase),
      .freq      (cfg.freq),
      .phase     (nco_phase)
  );

  for (genvar slot = 0; slot < SAMPLES; slot++) begin : g_slot
    assign mixer_phase[slot] = nco_phase[slot][NCO_W-1-:CFR_PHASE_W];

    sdf_sincos u_sincos (
        .clk    (clk),
        .phase  (mixer_phase[slot]),
        .cos_out(cosine[slot]),
        .sin_out(sine[slot])
    );
  end

  sdf_delay #(
      .T    (cfr_phase_t[SAMPLES-1:0]),
      .DELAY(PHASE_DELAY)
  ) u_phase_delay (
      .clk (clk),
      .din (mixer_phase),
      .dout(phase)
  );

  // Complex mixer: multiply, then combine and round
  mix_product_t product_ic[SAMPLES];
  mix_product_t product_qs[SAMPLES];
  mix_product_t product_is[SAMPLES];
  mix_product_t product_qc[SAMPLES];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SAMPLES; slot++) begin
      product_ic[slot] <= mix_product_t'(y_i[slot]) * mix_product_t'(cosine[slot]);
      product_qs[slot] <= mix_product_t'(y_q[slot]) * mix_product_t'(sine[slot]);
      product_is[slot] <= mix_product_t'(y_i[slot]) * mix_product_t'(sine[slot]);
      product_qc[slot] <= mix_product_t'(y_q[slot]) * mix_product_t'(cosine[slot]);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SAMPLES; slot++) begin
      mixed_i[slot] <= mixed_t'((product_ic[slot] - product_qs[slot]
                                   + mix_product_t'(1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT);
      mixed_q[slot] <= mixed_t'((product_is[slot] + product_qc[slot]
                                   + mix_product_t'(1 << (MIX_SHIFT - 1))) >>> MIX_SHIFT);
    end
  end

  // Carry enable and group with the sample
  sdf_delay_rst #(
      .T    (logic [1:0]),
      .DELAY(META_DELAY)
  ) u_meta_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({enable_in, group_in}),
      .dout ({enable, group})
  );

  // Power meter over 2**meter_window samples after the gain
  localparam int unsigned METER_LIVE_DELAY = 3;

  logic meter_live;
  square_t square_i;
  square_t square_q;
  logic [2*SAMPLE_W-1:0] sample_power;
  logic [METER_ACC_W-1:0] meter_acc;
  logic [METER_ACC_W-1:0] meter_total;
  logic [METER_COUNT_W-1:0] meter_count;
  logic [METER_SHIFT_W-1:0] meter_shift;
  logic [METER_SHIFT_W-1:0] publish_shift;
  logic publish;
  logic window_last;

  sdf_delay_rst #(
      .T    (logic),
      .DELAY(METER_LIVE_DELAY)
  ) u_live_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (live_in),
      .dout (meter_live)
  );

  always_ff @(posedge clk) begin
    if (cadence == CAD_I) begin
      square_i <= square_t'(line_i[0]) * square_t'(line_i[0]);
      square_q <= square_t'(line_q[0]) * square_t'(line_q[0]);
    end
    if (cadence == CAD_Q) begin
      sample_power <= unsigned'(square_i) + unsigned'(square_q);
    end
  end

  assign window_last = meter_count == METER_COUNT_W'((1 << meter_shift) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_acc <= '0;
      meter_total <= '0;
      meter_count <= '0;
      meter_shift <= '0;
      publish_shift <= '0;
      publish <= 1'b0;
      power <= '0;
    end else if (flush) begin
      meter_acc <= '0;
      meter_total <= '0;
      meter_count <= '0;
      meter_shift <= cfg.meter_window;
      publish_shift <= '0;
      publish <= 1'b0;
      power <= '0;
    end else begin
      publish <= 1'b0;
      if (cadence == CAD_SHIFT && meter_live) begin
        if (window_last) begin
          meter_total <= meter_acc + METER_ACC_W'(sample_power);
          meter_acc <= '0;
          meter_count <= '0;
          publish_shift <= meter_shift;
          meter_shift <= cfg.meter_window;
          publish <= 1'b1;
        end else begin
          meter_acc   <= meter_acc + METER_ACC_W'(sample_power);
          meter_count <= meter_count + 1'b1;
        end
      end
      if (publish) begin
        power <= POWER_W'(meter_total >> publish_shift);
      end
    end
  end

`ifndef SYNTHESIS
  // Handshake only on the accepting clock
  assert property (@(posedge clk) disable iff (!rst_n) tready |-> cadence == CAD_ACCEPT)
  else $error("sdf_carrier: tready off cadence");
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !tready)
  else $error("sdf_carrier: tready during flush");
  assert property (@(posedge clk) disable iff (!rst_n) underflow |-> $past(tready))
  else $error("sdf_carrier: underflow without an accepting clock");
  assert property (@(posedge clk) disable iff (!rst_n)
                   {1'b0, meter_count} < (METER_COUNT_W + 1)'(1 << meter_shift))
  else $error("sdf_carrier: meter count past its window");

  initial begin
    assert (P3_STAGES == 3 && FILTER_TREE_STAGES[0] == 3)
    else $fatal(1, "sdf_carrier: cadence schedule assumes three tree stages");
  end
`endif

endmodule
