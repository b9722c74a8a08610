// Carrier combiner

module sdf_combiner #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input logic clk,
    // Assertions across clocks sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear,
    input sdf_pkg::cadence_t cadence,
    input logic [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
    input logic [sdf_pkg::NUM_CARRIERS-1:0] s_axis_tvalid,
    output logic [sdf_pkg::NUM_CARRIERS-1:0] s_axis_tready,
    input sdf_pkg::carrier_cfg_t [sdf_pkg::NUM_CARRIERS-1:0] carrier_cfg,
    input sdf_pkg::group_limit_cfg_t group_limit_cfg,
    input logic [sdf_pkg::NUM_GROUPS-1:0] group_trip_clear,
    input logic [sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::NCO_W-1:0] nco_phase,
    input logic [sdf_pkg::NUM_CARRIERS-1:0] nco_sync,
    output sdf_pkg::comb_out_t out,
    output logic [sdf_pkg::NUM_CARRIERS-1:0] underflow,
    output logic sum_saturation,
    output logic [sdf_pkg::NUM_GROUPS-1:0] group_trip,
    output logic [sdf_pkg::NUM_CARRIERS-1:0][31:0] carrier_power,
    output logic [sdf_pkg::NUM_GROUPS-1:0][31:0] group_power,
    output logic [sdf_pkg::NUM_GROUPS-1:0] group_tripped
);

  import sdf_pkg::*;

  localparam int unsigned CARRIERS = NUM_CARRIERS;
  localparam int unsigned SAMPLES = SAMPLES_PER_CLK;
  localparam int unsigned MIXED_W = SAMPLE_W + 3;
  localparam int unsigned MIXED_STAGE = 16;
  localparam int unsigned SUM_W = MIXED_W + 2;
  localparam int unsigned SQUARE_W = 2 * MIXED_W;
  localparam int unsigned ENERGY_SUM_W = SQUARE_W + 2;
  localparam int unsigned ENERGY_SHIFT = 2;

  // Accepting clock to out: carrier pipeline, gate, sum and output register
  localparam int unsigned LATENCY = MIXED_STAGE + 3;

  // The NCO runs this many clocks ahead of out, so it leaves its hold early
  localparam int unsigned NCO_LEAD = SINCOS_LATENCY + 5;
  localparam int unsigned FLUSH_CLOCKS = LATENCY + 3;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CLOCKS + 1);

  typedef logic signed [MIXED_W-1:0] mixed_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic [ENERGY_SUM_W-1:0] energy_sum_t;

  // Flush after reset and clear
  logic [FLUSH_W-1:0] flush_count;
  logic flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count <= FLUSH_W'(FLUSH_CLOCKS);
    end else if (clear) begin
      flush_count <= FLUSH_W'(FLUSH_CLOCKS);
    end else if (flush_count != '0) begin
      flush_count <= flush_count - 1'b1;
    end
  end

  assign flush = clear || flush_count != '0;

  // Take phase syncs, which clear overrides
  logic [CARRIERS-1:0] nco_load;
  logic [CARRIERS-1:0][NCO_W-1:0] nco_load_phase;
  logic [CARRIERS-1:0] nco_synced;
  logic [CARRIERS-1:0] nco_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_load   <= '0;
      nco_synced <= '0;
    end else begin
      nco_load   <= clear ? '0 : nco_sync;
      nco_synced <= clear ? '0 : nco_synced | nco_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      if (nco_sync[carrier]) begin
        nco_load_phase[carrier] <= nco_phase[carrier];
      end
    end
  end

  // Keep a phase loaded during the flush instead of restarting it from zero
  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      nco_hold[carrier] = clear ||
          (flush_count > FLUSH_W'(NCO_LEAD) && !nco_synced[carrier] && !nco_load[carrier]);
    end
  end

  // Carrier channels
  mixed_t [CARRIERS-1:0][SAMPLES-1:0] mixed_i;
  mixed_t [CARRIERS-1:0][SAMPLES-1:0] mixed_q;
  cfr_phase_t [CARRIERS-1:0][SAMPLES-1:0] mixed_phase;
  logic [CARRIERS-1:0] mixed_enable;
  logic [CARRIERS-1:0] mixed_group;

  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_carrier
    sdf_carrier #(
        .CFG        (CFG),
        .MIXED_W    (MIXED_W),
        .MIXED_STAGE(MIXED_STAGE)
    ) u_carrier (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (flush),
        .nco_hold      (nco_hold[carrier]),
        .nco_load      (nco_load[carrier]),
        .nco_load_phase(nco_load_phase[carrier]),
        .cadence       (cadence),
        .tdata         (s_axis_tdata[carrier]),
        .tvalid        (s_axis_tvalid[carrier]),
        .tready        (s_axis_tready[carrier]),
        .cfg           (carrier_cfg[carrier]),
        .mixed_i       (mixed_i[carrier]),
        .mixed_q       (mixed_q[carrier]),
        .phase         (mixed_phase[carrier]),
        .enable        (mixed_enable[carrier]),
        .group         (mixed_group[carrier]),
        .underflow     (underflow[carrier]),
        .power         (carrier_power[carrier])
    );
  end

  // Gate disabled carriers and tripped groups
  mixed_t [CARRIERS-1:0][SAMPLES-1:0] gated_i;
  mixed_t [CARRIERS-1:0][SAMPLES-1:0] gated_q;
  cfr_phase_t [CARRIERS-1:0][SAMPLES-1:0] gated_phase;
  logic [CARRIERS-1:0] gated_enable;
  logic [CARRIERS-1:0] gated_group;

  always_ff @(posedge clk) begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int slot = 0; slot < SAMPLES; slot++) begin
        if (mixed_enable[carrier] && !group_tripped[mixed_group[carrier]]) begin
          gated_i[carrier][slot] <= mixed_i[carrier][slot];
          gated_q[carrier][slot] <= mixed_q[carrier][slot];
        end else begin
          gated_i[carrier][slot] <= '0;
          gated_q[carrier][slot] <= '0;
        end
      end
    end
    gated_phase <= mixed_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated_enable <= '0;
      gated_group  <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        gated_enable[carrier] <= mixed_enable[carrier] && !group_tripped[mixed_group[carrier]];
      end
      gated_group <= mixed_group;
    end
  end

  // Sum the carriers and saturate
  function automatic sample_t saturate(sum_t value);
    if (value > sum_t'((1 << (SAMPLE_W - 1)) - 1)) begin
      return sample_t'((1 << (SAMPLE_W - 1)) - 1);
    end else if (value < -sum_t'(1 << (SAMPLE_W - 1))) begin
      return sample_t'(-(1 << (SAMPLE_W - 1)));
    end
    return sample_t'(value);
  endfunction

  function automatic logic saturates(sum_t value);
    return value != sum_t'(saturate(value));
  endfunction

  sum_t sum_i [SAMPLES];
  sum_t sum_q [SAMPLES];
  sum_t sum0_i[SAMPLES];
  sum_t sum0_q[SAMPLES];

  always_comb begin
    for (int slot = 0; slot < SAMPLES; slot++) begin
      sum_t term_i [CARRIERS];
      sum_t term_q [CARRIERS];
      sum_t term0_i[CARRIERS];
      sum_t term0_q[CARRIERS];
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        term_i[carrier]  = sum_t'(gated_i[carrier][slot]);
        term_q[carrier]  = sum_t'(gated_q[carrier][slot]);
        term0_i[carrier] = gated_group[carrier] ? '0 : term_i[carrier];
        term0_q[carrier] = gated_group[carrier] ? '0 : term_q[carrier];
      end
      sum_i[slot]  = (term_i[0] + term_i[1]) + (term_i[2] + term_i[3]);
      sum_q[slot]  = (term_q[0] + term_q[1]) + (term_q[2] + term_q[3]);
      sum0_i[slot] = (term0_i[0] + term0_i[1]) + (term0_i[2] + term0_i[3]);
      sum0_q[slot] = (term0_q[0] + term0_q[1]) + (term0_q[2] + term0_q[3]);
    end
  end

  iq2_t composite;
  iq2_t composite0;
  logic saturation;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SAMPLES; slot++) begin
      composite[slot].i  <= saturate(sum_i[slot]);
      composite[slot].q  <= saturate(sum_q[slot]);
      composite0[slot].i <= saturate(sum0_i[slot]);
      composite0[slot].q <= saturate(sum0_q[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturation <= 1'b0;
    end else begin
      saturation <= 1'b0;
      for (int slot = 0; slot < SAMPLES; slot++) begin
        if (saturates(
                sum_i[slot]
            ) || saturates(
                sum_q[slot]
            ) || saturates(
                sum0_i[slot]
            ) || saturates(
                sum0_q[slot]
            )) begin
          saturation <= 1'b1;
        end
      end
    end
  end

  // Square each carrier's own samples
  square_t square[CARRIERS][SAMPLES][2];
  cfr_phase_t [CARRIERS-1:0][SAMPLES-1:0] square_phase;
  logic [CARRIERS-1:0] square_enable;
  logic [CARRIERS-1:0] square_group;

  always_ff @(posedge clk) begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int slot = 0; slot < SAMPLES; slot++) begin
        square[carrier][slot][0] <= square_t'(gated_i[carrier][slot])
                                    * square_t'(gated_i[carrier][slot]);
        square[carrier][slot][1] <= square_t'(gated_q[carrier][slot])
                                    * square_t'(gated_q[carrier][slot]);
      end
    end
    square_phase <= gated_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_enable <= '0;
      square_group  <= '0;
    end else begin
      square_enable <= gated_enable;
      square_group  <= gated_group;
    end
  end

  // Register the output, forced to zero while the flush runs
  energy_t [CARRIERS-1:0] energy;
  logic live;

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      energy_sum_t total;
      total = (energy_sum_t'(unsigned'(square[carrier][0][0]))
             + energy_sum_t'(unsigned'(square[carrier][0][1])))
            + (energy_sum_t'(unsigned'(square[carrier][1][0]))
             + energy_sum_t'(unsigned'(square[carrier][1][1])));
      total = total >> ENERGY_SHIFT;
      energy[carrier] = (total > energy_sum_t'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(total);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
      sum_saturation <= 1'b0;
      live <= 1'b0;
    end else if (flush) begin
      out <= '0;
      sum_saturation <= 1'b0;
      live <= 1'b0;
    end else begin
      out.x <= composite;
      out.x0 <= composite0;
      out.phase <= square_phase;
      out.energy <= energy;
      out.enable <= square_enable;
      out.group <= square_group;
      sum_saturation <= saturation;
      live <= 1'b1;
    end
  end

  // Group power limiter on the output
  sdf_comb_group_limit #(
      .CFG(CFG)
  ) u_group_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .live      (live),
      .x         (out.x),
      .x0        (out.x0),
      .cfg       (group_limit_cfg),
      .trip_clear(group_trip_clear),
      .trip      (group_trip),
      .tripped   (group_tripped),
      .power     (group_power)
  );

`ifndef SYNTHESIS
  // Build size and the handshake rules
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS && NUM_CARRIERS == 4)
    else $fatal(1, "sdf_combiner: sums are built for four carriers");
  end

  assert property (@(posedge clk) disable iff (!rst_n) flush |-> s_axis_tready == '0)
  else $error("sdf_combiner: tready during flush or clear");
  assert property (@(posedge clk) disable iff (!rst_n) cadence != '0 |-> s_axis_tready == '0)
  else $error("sdf_combiner: tready off the accepting clock");
  assert property (@(posedge clk) disable iff (!rst_n) (underflow & ~$past(s_axis_tready)) == '0)
  else $error("sdf_combiner: underflow without an accepting clock");
  assert property (@(posedge clk) disable iff (!rst_n) !live |-> out == '0)
  else $error("sdf_combiner: output not zero during flush");
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> nco_load == '0 && nco_synced == '0)
  else $error("sdf_combiner: phase sync taken during clear");
`endif

endmodule
