// CFR cancellation pulse generator

module sdf_cfr_cpg #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        clear,
    input  logic                                                        start,
    input  logic                                                        start_slot,
    input  logic                                                        load,
    input  sdf_pkg::cancel_iq_t             [sdf_pkg::NUM_CARRIERS-1:0] gamma_in,
    input  sdf_pkg::pulse_table_t                                       pulse_table,
    output logic                                                        active,
    output sdf_cfr_stage_pkg::cpg_product_t                             product
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned ENTRY_W = $clog2(PULSE_HALF);
  localparam int signed SPAN_START = -int'(PULSE_HALF);

  typedef logic signed [COUNT_W+2:0] offset_t;

  logic [COUNT_W-1:0] count;
  logic slot;
  logic last;
  offset_t [SAMPLES_PER_CLK-1:0] offset;
  logic [SAMPLES_PER_CLK-1:0][ENTRY_W-1:0] entry;
  logic [SAMPLES_PER_CLK-1:0] entry_valid;
  logic [SAMPLES_PER_CLK-1:0] tap_valid;
  pulse_coef_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] tap;
  cancel_iq_t [NUM_CARRIERS-1:0] gamma;

  assign last = count == COUNT_W'(HOLD_CLOCKS) + COUNT_W'(slot);

  // Step through the span
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count  <= '0;
      slot   <= 1'b0;
      active <= 1'b0;
    end else if (clear) begin
      count  <= '0;
      slot   <= 1'b0;
      active <= 1'b0;
    end else if (start) begin
      count  <= '0;
      slot   <= start_slot;
      active <= 1'b1;
    end else if (active) begin
      count <= count + 1'b1;
      if (last) begin
        active <= 1'b0;
      end
    end
  end

  // Find each sample's offset from the peak
  always_comb begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
      offset[sample] = offset_t'(2 * count) + offset_t'(sample) + offset_t'(SPAN_START)
                     - offset_t'(slot);
    end
  end

  // Register the table index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry <= '0;
      entry_valid <= '0;
    end else begin
      for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
        entry[sample] <= (offset[sample] < 0) ? ENTRY_W'(-offset[sample])
                                               : ENTRY_W'(offset[sample]);
        entry_valid[sample] <= active && !clear
                             && offset[sample] > -offset_t'(PULSE_HALF)
                             && offset[sample] < offset_t'(PULSE_HALF);
      end
    end
  end

  // Read the table
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
        tap[carrier][sample] <= entry_valid[sample] ? pulse_table[carrier][entry[sample]] : '0;
      end
    end
  end

  // Qualify the taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid <= '0;
    end else begin
      tap_valid <= entry_valid;
    end
  end

  // Take the coefficients two clocks after the start
  always_ff @(posedge clk) begin
    if (load) begin
      gamma <= gamma_in;
    end
  end

  // Scale the pulse and clear it outside the span
  // Clear rather than multiply by a zero tap, because gamma of a generator that
  // was never loaded is X in a 4-state or gate-level run and X times zero is X.
  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      for (int unsigned sample = 0; sample < SAMPLES_PER_CLK; sample ++) begin
        if (tap_valid[sample]) begin
          product[carrier][sample].i <= gamma[carrier].i * tap[carrier][sample];
          product[carrier][sample].q <= gamma[carrier].q * tap[carrier][sample];
        end else begin
          product[carrier][sample] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS);
    assert (CFG.pulse_span == PULSE_SPAN);
  end

  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !active || last)
  else $error("sdf_cfr_cpg: started while busy");
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    active |-> count <= COUNT_W'(SPAN_CLOCKS))
  else $error("sdf_cfr_cpg: count past the span");
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |=> ##1 load)
  else $error("sdf_cfr_cpg: coefficients not loaded after the start");
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid == '0 |=> product == '0)
  else $error("sdf_cfr_cpg: product outside the span");
`endif

endmodule
