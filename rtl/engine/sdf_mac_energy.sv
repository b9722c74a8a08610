// Energy accumulator

module sdf_mac_energy #(
    parameter int unsigned ACC_W = sdf_pkg::ENERGY_ACC_W,
    parameter int unsigned LOW_W = ACC_W / 2
) (
    input  logic             clk,
    input  logic             clear,
    input  logic             add,
    input  logic [ACC_W-1:0] power,
    output logic [ACC_W-1:0] energy
);

  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  // Accumulate in two halves, with the carry one clock behind
  logic [ACC_W-1:0] addend;
  logic [LOW_W-1:0] low;
  logic [HIGH_W-1:0] high;
  logic carry;
  logic [LOW_W:0] low_sum;

  assign addend = add ? power : '0;
  assign low_sum = {1'b0, low} + {1'b0, addend[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (clear) begin
      low <= '0;
      high <= '0;
      carry <= 1'b0;
    end else begin
      low <= low_sum[LOW_W-1:0];
      carry <= low_sum[LOW_W];
      high <= high + addend[ACC_W-1:LOW_W] + HIGH_W'(carry);
    end
  end

  assign energy = {high, low};

`ifndef SYNTHESIS
  // Arm the checks after two rising edges
  logic armed;

  sdf_check_arm u_arm (
      .clk  (clk),
      .armed(armed)
  );

  assert property (@(posedge clk) armed && clear |-> !add)
  else $error("sdf_mac_energy: clear and add together");
`endif

endmodule
