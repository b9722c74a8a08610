// Peak detector clear gating miter

module sdf_cfr_peak_miter (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input sdf_pkg::iq2_t        x,
    input sdf_pkg::iq2_t        x0,
    input sdf_pkg::iq2_t        raw_x,
    input sdf_pkg::iq2_t        raw_x0,
    input logic          [15:0] threshold,
    input logic          [ 4:0] pulse_len
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned SPLIT_DELAY = 20;
  localparam int unsigned DONE0_DELAY = 14;
  localparam int unsigned FLUSH_W = $clog2(PEAK_LATENCY + 1);

  peak_t peak_gold;
  peak_t peak_gate;
  logic  started = 1'b0;

  // Tree as built and planted copy
  sdf_cfr_peak_detect u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .x        (x),
      .x0       (x0),
      .raw_x    (raw_x),
      .raw_x0   (raw_x0),
      .threshold(threshold),
      .pulse_len(pulse_len),
      .peak     (peak_gold)
  );

  sdf_cfr_peak_detect_gate u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .x        (x),
      .x0       (x0),
      .raw_x    (raw_x),
      .raw_x0   (raw_x0),
      .threshold(threshold),
      .pulse_len(pulse_len),
      .peak     (peak_gate)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic [FLUSH_W-1:0] flush;

  assign flush = u_gold.flush_count;

`ifdef PROVE_COUNTER
  // Check that both flush counters run together
  always_comb begin
    if (rst_n && started) assert (u_gold.flush_count == u_gate.flush_count);
  end
`else
  // Check the outputs
  always_comb begin
    if (rst_n && started) assert (peak_gold == peak_gate);
  end

  // Let a difference at stage k of the x0 path exist only k clocks into a flush
  always_comb begin
    if (rst_n && started) begin
      if (u_gold.x0_in != u_gate.x0_in) assert (flush == '0);
      for (int stage = 0; stage < SPLIT_DELAY; stage++) begin
        if (u_gold.u_x0_delay.g_regs.stage[stage] != u_gate.u_x0_delay.g_regs.stage[stage]) begin
          assert (32'(flush) <= stage + 1);
        end
      end
      if (u_gold.u_excess.done0_1 != u_gate.u_excess.done0_1) begin
        assert (32'(flush) <= SPLIT_DELAY + 1);
      end
      for (int stage = 0; stage < DONE0_DELAY; stage++) begin
        if (u_gold.u_excess.u_done0_delay.g_regs.stage[stage] !=
            u_gate.u_excess.u_done0_delay.g_regs.stage[stage]) begin
          assert (32'(flush) <= SPLIT_DELAY + 2 + stage);
        end
      end
      if (u_gold.u_excess.less_done0_16 != u_gate.u_excess.less_done0_16 ||
          u_gold.u_excess.upper_16 != u_gate.u_excess.upper_16) begin
        assert (32'(flush) <= PEAK_LATENCY - 2);
      end
      if (u_gold.record != u_gate.record) assert (32'(flush) <= PEAK_LATENCY - 1);
    end
  end
`endif

endmodule
