// CFR peak detector

// The detector has no build-time option and keeps CFG for the common interface
/* verilator lint_off UNUSEDPARAM */
module sdf_cfr_peak_detect #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  sdf_pkg::iq2_t         x,
    input  sdf_pkg::iq2_t         x0,
    input  sdf_pkg::iq2_t         raw_x,
    input  sdf_pkg::iq2_t         raw_x0,
    input  logic           [15:0] threshold,
    input  logic           [ 4:0] pulse_len,
    output sdf_pkg::peak_t        peak
);

  import sdf_pkg::*;
  import sdf_cfr_pkg::*;

  localparam int unsigned INTERP_LATENCY = 5;
  localparam int unsigned LOCAL_LATENCY = 5;
  localparam int unsigned NMS_LATENCY = 10;
  localparam int unsigned EXCESS_LATENCY = 17;
  localparam int unsigned SPLIT_DELAY = INTERP_LATENCY + LOCAL_LATENCY + NMS_LATENCY;
  localparam int unsigned THRESHOLD_STAGE = 2;
  localparam int unsigned THRESHOLD_DELAY = LOCAL_LATENCY + NMS_LATENCY - THRESHOLD_STAGE;
  localparam int unsigned FLUSH_W = $clog2(PEAK_LATENCY + 1);
  localparam int unsigned PULSE_LEN_W = 5;
  localparam logic [PULSE_LEN_MAX-1:0] WINDOW_MIN = (1 << PULSE_LEN_MIN) - 1;

  typedef logic [FLUSH_W-1:0] flush_t;
  typedef logic [PULSE_LEN_W-1:0] pulse_len_t;

  // Count the flush after reset or clear
  flush_t flush_count;
  logic   open;

  assign open = flush_count == flush_t'(PEAK_LATENCY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count <= '0;
    end else if (clear) begin
      flush_count <= '0;
    end else if (!open) begin
      flush_count <= flush_count + flush_t'(1);
    end
  end

  // Register the settings
  logic [SAMPLE_W-1:0] threshold_reg;
  logic [2*SAMPLE_W-1:0] threshold_sq;
  logic active;
  logic [PULSE_LEN_MAX-1:0] window;
  pulse_len_t pulse_len_eff;

  always_comb begin
    pulse_len_eff = pulse_len;
    if (pulse_len < pulse_len_t'(PULSE_LEN_MIN)) begin
      pulse_len_eff = pulse_len_t'(PULSE_LEN_MIN);
    end else if (pulse_len > pulse_len_t'(PULSE_LEN_MAX)) begin
      pulse_len_eff = pulse_len_t'(PULSE_LEN_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_reg <= '0;
      threshold_sq <= '0;
      active <= 1'b0;
      window <= WINDOW_MIN;
    end else if (clear) begin
      threshold_reg <= '0;
      threshold_sq <= '0;
      active <= 1'b0;
      window <= WINDOW_MIN;
    end else begin
      threshold_reg <= threshold;
      threshold_sq <= threshold_reg * threshold_reg;
      active <= threshold_reg != '0 && threshold_reg != '1;
      for (int distance = 1; distance <= PULSE_LEN_MAX; distance++) begin
        window[distance-1] <= pulse_len_t'(distance) <= pulse_len_eff;
      end
    end
  end

  // Gate the input to zero while flushing
  iq2_t x_in;
  iq2_t x0_in;
  iq2_t raw_in;
  iq2_t raw0_in;

  always_ff @(posedge clk) begin
    x_in    <= clear || !open ? '0 : x;
    x0_in   <= clear || !open ? '0 : x0;
    raw_in  <= clear || !open ? '0 : raw_x;
    raw0_in <= clear || !open ? '0 : raw_x0;
  end

  // Interpolate and find the local maxima
  peak_iq_t [PEAK_POINTS-1:0] points;
  peak_cand_t [SAMPLES_PER_CLK-1:0] cand;
  peak_survivor_t survivor;

  sdf_cfr_interp #(
      .LATENCY(INTERP_LATENCY)
  ) u_interp (
      .clk   (clk),
      .rst_n (rst_n),
      .x     (x_in),
      .points(points)
  );

  sdf_cfr_peak_local #(
      .LATENCY(LOCAL_LATENCY)
  ) u_local (
      .clk         (clk),
      .rst_n       (rst_n),
      .points      (points),
      .active      (active),
      .threshold_sq(threshold_sq),
      .cand        (cand)
  );

  // Merge close peaks
  sdf_cfr_nms #(
      .LATENCY(NMS_LATENCY)
  ) u_nms (
      .clk     (clk),
      .rst_n   (rst_n),
      .cand    (cand),
      .window  (window),
      .survivor(survivor)
  );

  // Carry the qualifying threshold with the survivor
  // threshold_reg lines up with stage 2 of peak_local, which compares against its square
  // in stage 4. Delay it to the survivor so that every peak is sized with the threshold
  // that qualified it.
  logic [SAMPLE_W-1:0] threshold_peak;

  sdf_delay #(
      .T    (logic [SAMPLE_W-1:0]),
      .DELAY(THRESHOLD_DELAY)
  ) u_threshold_delay (
      .clk (clk),
      .din (threshold_reg),
      .dout(threshold_peak)
  );

  // Excess and split at the peak sample
  iq2_t  x_peak;
  iq2_t  x0_peak;
  iq2_t  raw_peak;
  iq2_t  raw0_peak;
  peak_t record;

  sdf_delay #(
      .T    (iq2_t),
      .DELAY(SPLIT_DELAY)
  ) u_x_delay (
      .clk (clk),
      .din (x_in),
      .dout(x_peak)
  );

  sdf_delay #(
      .T    (iq2_t),
      .DELAY(SPLIT_DELAY)
  ) u_x0_delay (
      .clk (clk),
      .din (x0_in),
      .dout(x0_peak)
  );

  sdf_delay #(
      .T    (iq2_t),
      .DELAY(SPLIT_DELAY)
  ) u_raw_delay (
      .clk (clk),
      .din (raw_in),
      .dout(raw_peak)
  );

  sdf_delay #(
      .T    (iq2_t),
      .DELAY(SPLIT_DELAY)
  ) u_raw0_delay (
      .clk (clk),
      .din (raw0_in),
      .dout(raw0_peak)
  );

  sdf_cfr_excess #(
      .LATENCY(EXCESS_LATENCY)
  ) u_excess (
      .clk      (clk),
      .rst_n    (rst_n),
      .survivor (survivor),
      .x        (x_peak),
      .x0       (x0_peak),
      .raw_x    (raw_peak),
      .raw_x0   (raw0_peak),
      .threshold(threshold_peak),
      .peak     (record)
  );

  // Hold the output quiet until the pipeline holds only flushed data
  assign peak = open ? record : '0;

  if (1 + INTERP_LATENCY + LOCAL_LATENCY + NMS_LATENCY + EXCESS_LATENCY != PEAK_LATENCY)
  begin : g_latency_check
    $error("PEAK_LATENCY does not match the detector pipeline");
  end

`ifndef SYNTHESIS
  // No record in the flush after clear
  assert property (@(posedge clk) disable iff (!rst_n) $past(clear) |-> !peak.valid)
  else $error("peak record right after clear");

  // A record always carries some excess
  assert property (@(posedge clk) disable iff (!rst_n)
    peak.valid |-> peak.alpha[0] != '0 || peak.alpha[1] != '0)
  else $error("peak record without excess");

  // Every survivor clears the threshold it carries
  assert property (@(posedge clk) disable iff (!rst_n || !open)
    survivor.valid |-> survivor.power > peak_power_t'(threshold_peak) * peak_power_t'(threshold_peak))
  else $error("survivor below its threshold");

  // The flush counter never passes the latency
  assert property (@(posedge clk) disable iff (!rst_n) flush_count <= flush_t'(PEAK_LATENCY))
  else $error("flush counter overran");
`endif

endmodule
