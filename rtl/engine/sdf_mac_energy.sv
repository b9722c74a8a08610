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

  // Accumulate the power
  logic signed [ACC_W-1:0] sum;

  sdf_split_acc #(
      .TERM_W(ACC_W),
      .ACC_W (ACC_W),
      .LOW_W (LOW_W)
  ) u_acc (
      .clk  (clk),
      .clear(clear),
      .add  (add),
      .term ($signed(power)),
      .sum  (sum)
  );

  assign energy = $unsigned(sum);

endmodule
