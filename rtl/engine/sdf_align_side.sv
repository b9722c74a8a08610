// Side-peak check of the integer pass

module sdf_align_side #(
    localparam int unsigned LANES   = sdf_pkg::ALIGN_LANES,
    localparam int unsigned POWER_W = 49
) (
    input  logic                     clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     clear,
    input  logic                     collect,
    input  logic                     power_valid,
    input  logic [$clog2(LANES)-1:0] power_lane,
    input  logic [      POWER_W-1:0] power_value,
    input  logic                     check,
    input  logic [$clog2(LANES)-1:0] best_lane,
    input  logic [      POWER_W-1:0] best_power,
    output logic                     ambiguous
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SPAN = 5;
  localparam int unsigned SIDES = 2 * SPAN;
  localparam int unsigned SIGNED_LANE_W = LANE_W + 2;
  localparam int unsigned SCALED_W = POWER_W + 3;

  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [SIGNED_LANE_W-1:0] signed_lane_t;

  // Keep M of every lane of the integer pass
  power_t [LANES-1:0] saved;
  logic   [LANES-1:0] written;

  always_ff @(posedge clk) begin
    if (collect && power_valid) begin
      saved[power_lane] <= power_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (clear) begin
      written <= '0;
    end else if (collect && power_valid) begin
      written[power_lane] <= 1'b1;
    end
  end

  // Pick each side lane and its neighbours
  logic [SIDES-1:0] side_inside;
  power_t [SIDES-1:0] side_before;
  power_t [SIDES-1:0] side_power;
  power_t [SIDES-1:0] side_after;
  logic [SCALED_W-1:0] seven_best;
  logic checking;

  function automatic logic lane_written(logic [LANES-1:0] mask, signed_lane_t lane);
    return lane >= 0 && lane < signed_lane_t'(LANES) && mask[unsigned'(lane[LANE_W-1:0])];
  endfunction

  always_ff @(posedge clk) begin
    for (int side = 0; side < int'(SIDES); side++) begin
      automatic
      signed_lane_t
      offset = signed_lane_t'(side < int'(SPAN) ? side - int'(SPAN) : side - int'(SPAN) + 1);
      automatic signed_lane_t lane = signed_lane_t'({2'b00, best_lane}) + offset;
      side_inside[side] <= lane_written(written, lane - 1'b1) && lane_written(written, lane + 1'b1);
      side_before[side] <= saved[LANE_W'(lane-1'b1)];
      side_power[side] <= saved[LANE_W'(unsigned'(lane))];
      side_after[side] <= saved[LANE_W'(lane+1'b1)];
    end
    seven_best <= (SCALED_W'(best_power) << 3) - SCALED_W'(best_power);
  end

  // Compare each side peak with 7/8 of the best
  logic [SIDES-1:0] side_high;
  logic compared;

  always_ff @(posedge clk) begin
    for (int side = 0; side < int'(SIDES); side++) begin
      side_high[side] <= side_inside[side] && side_before[side] < side_power[side]
          && side_power[side] >= side_after[side] && {side_power[side], 3'b000} >= seven_best;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking  <= 1'b0;
      compared  <= 1'b0;
      ambiguous <= 1'b0;
    end else if (clear) begin
      checking  <= 1'b0;
      compared  <= 1'b0;
      ambiguous <= 1'b0;
    end else begin
      checking <= check;
      compared <= checking;
      if (compared) begin
        ambiguous <= side_high != '0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) check |-> !power_valid && written[best_lane])
  else $error("sdf_align_side: check of lane %0d, which the walk did not reach", best_lane);
`endif

endmodule
