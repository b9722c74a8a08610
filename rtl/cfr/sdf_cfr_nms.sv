// CFR peak merge by non-maximum suppression

module sdf_cfr_nms #(
    parameter int unsigned LATENCY = 10
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  sdf_cfr_pkg::peak_cand_t     [  sdf_pkg::SAMPLES_PER_CLK-1:0] cand,
    input  logic                        [sdf_cfr_pkg::PULSE_LEN_MAX-1:0] window,
    output sdf_cfr_pkg::peak_survivor_t                                  survivor
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned SPAN = PULSE_LEN_MAX;
  localparam int unsigned DEPTH = SPAN / SAMPLES_PER_CLK + 1;
  localparam int unsigned RECENT = DEPTH * SAMPLES_PER_CLK;

  typedef peak_cand_t [SAMPLES_PER_CLK-1:0] cand2_t;
  typedef logic [SAMPLES_PER_CLK-1:0][SPAN-1:0] greater_t;

  // Hold the candidates of the window and the clock being decided
  cand2_t history[DEPTH+1];
  peak_power_t recent[RECENT];

  assign history[0] = cand;

  always_ff @(posedge clk) begin
    for (int age = 1; age <= DEPTH; age++) begin
      history[age] <= history[age-1];
    end
  end

  // Sample 2 * age + 1 - slot, newest first
  always_comb begin
    for (int age = 0; age < DEPTH; age++) begin
      for (int slot = 0; slot < SAMPLES_PER_CLK; slot++) begin
        recent[SAMPLES_PER_CLK*age+SAMPLES_PER_CLK-1-slot] = history[age][slot].power;
      end
    end
  end

  // Compare each new sample with the sixteen before it
  greater_t greater[DEPTH];

  always_ff @(posedge clk) begin
    for (int distance = 1; distance <= SPAN; distance++) begin
      greater[0][1][distance-1] <= recent[0] > recent[distance];
      greater[0][0][distance-1] <= recent[1] > recent[1+distance];
    end
    for (int age = 1; age < DEPTH; age++) begin
      greater[age] <= greater[age-1];
    end
  end

  // Keep a sample that beats every earlier one and ties or beats every later one in the window
  logic [SAMPLES_PER_CLK-1:0] before_ok;
  logic [SAMPLES_PER_CLK-1:0] after_ok;
  logic [SAMPLES_PER_CLK-1:0] survive;

  always_comb begin
    for (int slot = 0; slot < SAMPLES_PER_CLK; slot++) begin
      before_ok[slot] = &(greater[DEPTH-1][slot] | ~window);
      after_ok[slot]  = 1'b1;
      for (int distance = 1; distance <= SPAN; distance++) begin
        if (window[distance-1]
            && greater[DEPTH-1-((slot+distance)>>1)][(slot+distance)&1][distance-1]) begin
          after_ok[slot] = 1'b0;
        end
      end
      survive[slot] = history[DEPTH][slot].valid && before_ok[slot] && after_ok[slot];
    end
  end

  always_ff @(posedge clk) begin
    survivor.valid <= |survive;
    survivor.slot  <= survive[1];
    survivor.power <= survive[1] ? history[DEPTH][1].power : history[DEPTH][0].power;
    survivor.value <= survive[1] ? history[DEPTH][1].value : history[DEPTH][0].value;
  end

  if (LATENCY != DEPTH + 1) begin : g_latency_check
    $error("sdf_cfr_nms latency is the window depth plus one");
  end

`ifndef SYNTHESIS
  // The window always covers both neighbours of a sample in its own clock
  assert property (@(posedge clk) disable iff (!rst_n) window[1:0] == 2'b11)
  else $error("merge window shorter than two samples");

  // Two samples of one clock never both survive
  assert property (@(posedge clk) disable iff (!rst_n) !(survive[0] && survive[1]))
  else $error("two peaks in one clock");
`endif

endmodule
