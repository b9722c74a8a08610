// Group power limiter

module sdf_comb_group_limit #(
    // The build configuration has no option that changes the limiter
    /* verilator lint_off UNUSEDPARAM */
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                      clk,
    // Assertions across clocks sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                      flush,
    input  logic                                                      live,
    input  sdf_pkg::iq2_t                                             x,
    input  sdf_pkg::iq2_t                                             x0,
    input  sdf_pkg::group_limit_cfg_t                                 cfg,
    input  logic                      [sdf_pkg::NUM_GROUPS-1:0]       trip_clear,
    output logic                      [sdf_pkg::NUM_GROUPS-1:0]       trip,
    output logic                      [sdf_pkg::NUM_GROUPS-1:0]       tripped,
    output logic                      [sdf_pkg::NUM_GROUPS-1:0][31:0] power
);

  import sdf_pkg::*;

  localparam int unsigned SAMPLES = SAMPLES_PER_CLK;
  localparam int unsigned PART_W = SAMPLE_W + 1;
  localparam int unsigned SQUARE_W = 2 * PART_W;
  localparam int unsigned CLOCK_POWER_W = 2 * SAMPLE_W + 3;
  localparam int unsigned WINDOW_MIN = 1;
  localparam int unsigned WINDOW_MAX = 20;
  localparam int unsigned WINDOW_W = 5;
  localparam int unsigned COUNT_W = WINDOW_MAX - 1;
  localparam int unsigned ACC_W = CLOCK_POWER_W + COUNT_W;
  localparam int unsigned POWER_W = 32;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic [CLOCK_POWER_W-1:0] clock_power_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [WINDOW_W-1:0] window_t;

  // Split the composite into the two group parts
  part_t part_i[NUM_GROUPS][SAMPLES];
  part_t part_q[NUM_GROUPS][SAMPLES];

  always_comb begin
    for (int slot = 0; slot < SAMPLES; slot++) begin
      part_i[0][slot] = part_t'(x0[slot].i);
      part_q[0][slot] = part_t'(x0[slot].q);
      part_i[1][slot] = part_t'(x[slot].i) - part_t'(x0[slot].i);
      part_q[1][slot] = part_t'(x[slot].q) - part_t'(x0[slot].q);
    end
  end

  // Clamp the window to the supported range
  window_t window_log2;

  always_comb begin
    if (cfg.window_log2 < window_t'(WINDOW_MIN)) begin
      window_log2 = window_t'(WINDOW_MIN);
    end else if (cfg.window_log2 > window_t'(WINDOW_MAX)) begin
      window_log2 = window_t'(WINDOW_MAX);
    end else begin
      window_log2 = cfg.window_log2;
    end
  end

  // Square, then sum the clock's two samples
  square_t square[NUM_GROUPS][SAMPLES][2];
  clock_power_t clock_power[NUM_GROUPS];
  logic live_square;
  logic live_power;

  always_ff @(posedge clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int slot = 0; slot < SAMPLES; slot++) begin
        square[group][slot][0] <= square_t'(part_i[group][slot]) * square_t'(part_i[group][slot]);
        square[group][slot][1] <= square_t'(part_q[group][slot]) * square_t'(part_q[group][slot]);
      end
      clock_power[group] <= (clock_power_t'(unsigned'(square[group][0][0]))
                           + clock_power_t'(unsigned'(square[group][0][1])))
                          + (clock_power_t'(unsigned'(square[group][1][0]))
                           + clock_power_t'(unsigned'(square[group][1][1])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_square <= 1'b0;
      live_power  <= 1'b0;
    end else begin
      live_square <= live && !flush;
      live_power  <= live_square && !flush;
    end
  end

  // Accumulate both groups over one shared window count
  logic [COUNT_W-1:0] count;
  window_t shift;
  window_t publish_shift;
  logic window_last;
  logic publish;
  logic compare;
  acc_t acc[NUM_GROUPS];
  acc_t total[NUM_GROUPS];

  assign window_last = count == COUNT_W'((1 << (shift - 1)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      shift <= window_t'(WINDOW_MIN);
      publish_shift <= window_t'(WINDOW_MIN);
      publish <= 1'b0;
      compare <= 1'b0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        acc[group]   <= '0;
        total[group] <= '0;
      end
    end else if (flush) begin
      count <= '0;
      shift <= window_log2;
      publish_shift <= window_t'(WINDOW_MIN);
      publish <= 1'b0;
      compare <= 1'b0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        acc[group]   <= '0;
        total[group] <= '0;
      end
    end else begin
      publish <= 1'b0;
      compare <= publish;
      if (live_power) begin
        if (window_last) begin
          count <= '0;
          shift <= window_log2;
          publish_shift <= shift;
          publish <= 1'b1;
          for (int group = 0; group < NUM_GROUPS; group++) begin
            total[group] <= acc[group] + acc_t'(clock_power[group]);
            acc[group]   <= '0;
          end
        end else begin
          count <= count + 1'b1;
          for (int group = 0; group < NUM_GROUPS; group++) begin
            acc[group] <= acc[group] + acc_t'(clock_power[group]);
          end
        end
      end
    end
  end

  // Publish the mean, then compare it with the limit. A trip wins over a clear in the clock
  // of its decision and in the clock of its pulse.
  logic [NUM_GROUPS-1:0] trip_now;
  logic [NUM_GROUPS-1:0][POWER_W-1:0] mean;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      acc_t shifted;
      shifted = total[group] >> publish_shift;
      mean[group] = (shifted > acc_t'({POWER_W{1'b1}})) ? '1 : POWER_W'(shifted);
      trip_now[group] = compare && !tripped[group] && cfg.limit[group] != '0
                     && power[group] > cfg.limit[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power <= '0;
      trip <= '0;
      tripped <= '0;
    end else if (flush) begin
      power <= '0;
      trip <= '0;
      tripped <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (publish) begin
          power[group] <= mean[group];
        end
        trip[group] <= trip_now[group];
        if (trip_now[group]) begin
          tripped[group] <= 1'b1;
        end else if (trip_clear[group] && !trip[group]) begin
          tripped[group] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // A trip pulse lasts one clock and leaves the group tripped
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) trip[group] |=> !trip[group])
    else $error("sdf_comb_group_limit: trip longer than one clock");
    assert property (@(posedge clk) disable iff (!rst_n) trip[group] |-> tripped[group])
    else $error("sdf_comb_group_limit: trip did not latch");
  end
`endif

endmodule
