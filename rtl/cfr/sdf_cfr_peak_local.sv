// CFR local maxima

module sdf_cfr_peak_local #(
    parameter int unsigned LATENCY = 5
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  sdf_cfr_pkg::peak_iq_t   [sdf_cfr_pkg::PEAK_POINTS-1:0] points,
    input  logic                                                   active,
    input  logic                    [     2*sdf_pkg::SAMPLE_W-1:0] threshold_sq,
    output sdf_cfr_pkg::peak_cand_t [sdf_pkg::SAMPLES_PER_CLK-1:0] cand
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned SLOT_POINTS = PEAK_POINTS / SAMPLES_PER_CLK;
  localparam int unsigned SQUARE_W = 2 * PEAK_VALUE_W;
  localparam int unsigned PAIRS = SLOT_POINTS * (SLOT_POINTS - 1) / 2;

  typedef logic [SQUARE_W-1:0] square_t;

  // Index of the point pair (first, second), first < second, within one sample
  function automatic int unsigned pair(int unsigned first, int unsigned second);
    int unsigned count;
    int unsigned result;
    count  = 0;
    result = 0;
    for (int unsigned a = 0; a < SLOT_POINTS; a++) begin
      for (int unsigned b = a + 1; b < SLOT_POINTS; b++) begin
        if (a == first && b == second) begin
          result = count;
        end
        count++;
      end
    end
    return result;
  endfunction

  // Square the components
  square_t square_i[PEAK_POINTS];
  square_t square_q[PEAK_POINTS];
  peak_iq_t [PEAK_POINTS-1:0] value_1;

  always_ff @(posedge clk) begin
    for (int q = 0; q < PEAK_POINTS; q++) begin
      square_i[q] <= square_t'(SQUARE_W'(points[q].i) * SQUARE_W'(points[q].i));
      square_q[q] <= square_t'(SQUARE_W'(points[q].q) * SQUARE_W'(points[q].q));
    end
    value_1 <= points;
  end

  // Add the squares
  peak_power_t power_2[PEAK_POINTS];
  peak_iq_t [PEAK_POINTS-1:0] value_2;

  always_ff @(posedge clk) begin
    for (int q = 0; q < PEAK_POINTS; q++) begin
      power_2[q] <= peak_power_t'(square_i[q]) + peak_power_t'(square_q[q]);
    end
    value_2 <= value_1;
  end

  // Keep the neighbours across both clock boundaries
  peak_power_t power_3[PEAK_POINTS];
  peak_power_t power_last;
  peak_iq_t [PEAK_POINTS-1:0] value_3;
  peak_power_t neighbour[PEAK_POINTS+2];

  always_ff @(posedge clk) begin
    power_3 <= power_2;
    power_last <= power_3[PEAK_POINTS-1];
    value_3 <= value_2;
  end

  always_comb begin
    neighbour[0] = power_last;
    for (int q = 0; q < PEAK_POINTS; q++) begin
      neighbour[q+1] = power_3[q];
    end
    neighbour[PEAK_POINTS+1] = power_2[0];
  end

  // Flag maxima above the threshold and rank the points of each sample
  logic [PEAK_POINTS-1:0] maximum_4;
  logic [SAMPLES_PER_CLK-1:0][PAIRS-1:0] not_less_4;
  peak_power_t power_4[PEAK_POINTS];
  peak_iq_t [PEAK_POINTS-1:0] value_4;

  always_ff @(posedge clk) begin
    for (int q = 0; q < PEAK_POINTS; q++) begin
      maximum_4[q] <= active
                    && neighbour[q+1] > neighbour[q]
                    && neighbour[q+1] >= neighbour[q+2]
                    && neighbour[q+1] > peak_power_t'(threshold_sq);
    end
    for (int slot = 0; slot < SAMPLES_PER_CLK; slot++) begin
      for (int a = 0; a < SLOT_POINTS; a++) begin
        for (int b = a + 1; b < SLOT_POINTS; b++) begin
          not_less_4[slot][pair(a, b)] <= power_3[slot*SLOT_POINTS+a] >=
              power_3[slot*SLOT_POINTS+b];
        end
      end
    end
    power_4 <= power_3;
    value_4 <= value_3;
  end

  // Pick the largest maximum of each sample, the earliest on a tie
  logic [SAMPLES_PER_CLK-1:0][SLOT_POINTS-1:0] pick;

  always_comb begin
    for (int slot = 0; slot < SAMPLES_PER_CLK; slot++) begin
      for (int a = 0; a < SLOT_POINTS; a++) begin
        pick[slot][a] = maximum_4[slot*SLOT_POINTS+a];
        for (int b = 0; b < SLOT_POINTS; b++) begin
          if (b < a && maximum_4[slot*SLOT_POINTS+b] && not_less_4[slot][pair(b, a)]) begin
            pick[slot][a] = 1'b0;
          end
          if (b > a && maximum_4[slot*SLOT_POINTS+b] && !not_less_4[slot][pair(a, b)]) begin
            pick[slot][a] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SAMPLES_PER_CLK; slot++) begin
      cand[slot] <= '0;
      for (int a = 0; a < SLOT_POINTS; a++) begin
        if (pick[slot][a]) begin
          cand[slot].valid <= 1'b1;
          cand[slot].power <= power_4[slot*SLOT_POINTS+a];
          cand[slot].value <= value_4[slot*SLOT_POINTS+a];
        end
      end
    end
  end

  if (LATENCY != 5) begin : g_latency_check
    $error("sdf_cfr_peak_local latency is five clocks");
  end

`ifndef SYNTHESIS
  // One pick per sample at most
  for (genvar slot = 0; slot < SAMPLES_PER_CLK; slot++) begin : g_pick
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[slot]))
    else $error("two local maxima picked for one sample");
  end

  // A candidate always clears the threshold
  for (genvar slot = 0; slot < SAMPLES_PER_CLK; slot++) begin : g_cand
    assert property (@(posedge clk) disable iff (!rst_n)
      cand[slot].valid |-> cand[slot].power > peak_power_t'($past(
        threshold_sq, 2
    )))
    else $error("candidate below the threshold");
  end
`endif

endmodule
