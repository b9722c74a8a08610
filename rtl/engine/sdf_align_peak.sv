// Correlation peak search

module sdf_align_peak #(
    localparam int unsigned LANES   = sdf_pkg::ALIGN_LANES,
    localparam int unsigned ACC_W   = sdf_pkg::ALIGN_ACC_W,
    localparam int unsigned INDEX_W = 9,
    localparam int unsigned POWER_W = 49
) (
    input  logic                                         clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         flush,
    input  logic                                         load,
    input  logic                                         restart,
    input  logic                                         envelope,
    input  logic        [  $clog2(LANES)-1:0]            first,
    input  logic        [$clog2(LANES+1)-1:0]            count,
    input  logic        [  $clog2(LANES)-1:0]            pick_low,
    input  logic        [  $clog2(LANES)-1:0]            pick_high,
    input  logic        [        INDEX_W-1:0]            base,
    input  logic signed [          LANES-1:0][ACC_W-1:0] sum_re,
    input  logic signed [          LANES-1:0][ACC_W-1:0] sum_im,
    output logic                                         finished,
    output logic                                         power_valid,
    output logic        [  $clog2(LANES)-1:0]            power_lane,
    output logic        [        POWER_W-1:0]            power_value,
    output logic        [  $clog2(LANES)-1:0]            best_lane,
    output logic        [        INDEX_W-1:0]            best_index,
    output logic        [        POWER_W-1:0]            best_power,
    output logic signed [          ACC_W-1:0]            best_re,
    output logic signed [          ACC_W-1:0]            best_im
);

  import sdf_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned DROP = 20;
  localparam int unsigned ENVELOPE_DROP = 17;
  localparam int unsigned MAG_W = 24;
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned PART_W = MAG_W + HALF_W;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned LATENCY = 4;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Hold the sums of the last pass
  acc_t [LANES-1:0] hold_re;
  acc_t [LANES-1:0] hold_im;
  logic [INDEX_W-1:0] held_base;
  logic [COUNT_W-1:0] held_end;
  lane_t held_pick_low;
  lane_t held_pick_high;
  logic held_envelope;

  always_ff @(posedge clk) begin
    if (load) begin
      hold_re <= sum_re;
      hold_im <= sum_im;
    end
  end

  // Walk the lanes, one per clock
  logic walking;
  lane_t lane;
  logic [LATENCY-1:0] walk_valid;
  logic [LATENCY-1:0] walk_last;
  lane_t [LATENCY-1:0] walk_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      lane <= '0;
      held_base <= '0;
      held_end <= '0;
      held_pick_low <= '0;
      held_pick_high <= '0;
      held_envelope <= 1'b0;
      walk_valid <= '0;
      walk_last <= '0;
      walk_lane <= '0;
    end else if (flush) begin
      walking <= 1'b0;
      walk_valid <= '0;
      walk_last <= '0;
    end else begin
      if (load) begin
        walking <= 1'b1;
        lane <= first;
        held_base <= base;
        held_end <= COUNT_W'(first) + count;
        held_pick_low <= pick_low;
        held_pick_high <= pick_high;
        held_envelope <= envelope;
      end else if (walking) begin
        lane <= lane + 1'b1;
        walking <= COUNT_W'(lane) + 1'b1 < held_end;
      end
      walk_valid <= {walk_valid[LATENCY-2:0], walking};
      walk_last  <= {walk_last[LATENCY-2:0], walking && COUNT_W'(lane) + 1'b1 == held_end};
      walk_lane  <= {walk_lane[LATENCY-2:0], lane};
    end
  end

  // Form M = (C.re >> 20)^2 + (C.im >> 20)^2, or with a shift of 17 for the envelope
  acc_t shifted_re;
  acc_t shifted_im;
  mag_t mag_re;
  mag_t mag_im;
  part_t low_re;
  part_t high_re;
  part_t low_im;
  part_t high_im;
  square_t square_re;
  square_t square_im;
  power_t power;

  assign shifted_re = hold_re[lane] >>> (held_envelope ? ENVELOPE_DROP : DROP);
  assign shifted_im = hold_im[lane] >>> (held_envelope ? ENVELOPE_DROP : DROP);

  always_ff @(posedge clk) begin
    mag_re <= shifted_re[ACC_W-1] ? MAG_W'(-shifted_re) : MAG_W'(shifted_re);
    mag_im <= shifted_im[ACC_W-1] ? MAG_W'(-shifted_im) : MAG_W'(shifted_im);
  end

  always_ff @(posedge clk) begin
    low_re  <= mag_re * PART_W'(mag_re[HALF_W-1:0]);
    high_re <= mag_re * PART_W'(mag_re[MAG_W-1:HALF_W]);
    low_im  <= mag_im * PART_W'(mag_im[HALF_W-1:0]);
    high_im <= mag_im * PART_W'(mag_im[MAG_W-1:HALF_W]);
  end

  always_ff @(posedge clk) begin
    square_re <= SQUARE_W'(low_re) + (SQUARE_W'(high_re) << HALF_W);
    square_im <= SQUARE_W'(low_im) + (SQUARE_W'(high_im) << HALF_W);
  end

  always_ff @(posedge clk) begin
    power <= POWER_W'(square_re) + POWER_W'(square_im);
  end

  assign power_valid = walk_valid[LATENCY-1];
  assign power_lane  = walk_lane[LATENCY-1];
  assign power_value = power;

  // Keep the first largest value among the lanes that may be picked
  logic found;
  logic pickable;

  assign pickable = walk_lane[LATENCY-1] >= held_pick_low && walk_lane[LATENCY-1] <= held_pick_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found <= 1'b0;
      best_power <= '0;
      best_lane <= '0;
      best_index <= '0;
      finished <= 1'b0;
    end else if (flush) begin
      found <= 1'b0;
      finished <= 1'b0;
    end else begin
      finished <= walk_valid[LATENCY-1] && walk_last[LATENCY-1];
      if (load && restart) begin
        found <= 1'b0;
      end else if (walk_valid[LATENCY-1] && pickable) begin
        if (!found || power > best_power) begin
          found <= 1'b1;
          best_power <= power;
          best_lane <= walk_lane[LATENCY-1];
          best_index <= held_base + INDEX_W'(walk_lane[LATENCY-1]);
        end
      end
    end
  end

  assign best_re = hold_re[best_lane];
  assign best_im = hold_im[best_lane];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !walking && walk_valid == '0)
  else $error("sdf_align_peak: new sums before the last walk ended");
  assert property (@(posedge clk) disable iff (!rst_n) load |-> count != '0
      && 32'(first) + 32'(count) <= LANES)
  else $error("sdf_align_peak: walk of %0d lanes from lane %0d", count, first);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> pick_low >= first && pick_low <= pick_high
      && 32'(pick_high) < 32'(first) + 32'(count))
  else $error("sdf_align_peak: lanes %0d to %0d to pick outside the walk", pick_low, pick_high);
  assert property (@(posedge clk) disable iff (!rst_n) walking && held_envelope |-> hold_im[lane] == '0
      && !hold_re[lane][ACC_W-1])
  else $error("sdf_align_peak: envelope sum with an imaginary part or a sign");
`endif

endmodule
