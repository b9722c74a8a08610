// Split accumulator

module sdf_split_acc #(
    parameter int unsigned TERM_W = 34,
    parameter int unsigned ACC_W  = 48,
    parameter int unsigned LOW_W  = ACC_W / 2
) (
    input  logic                     clk,
    input  logic                     clear,
    input  logic                     add,
    input  logic signed [TERM_W-1:0] term,
    output logic signed [ ACC_W-1:0] sum
);

  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  // Sign-extend the term
  logic signed [ACC_W-1:0] extended;

  if (TERM_W < ACC_W) begin : g_extend
    assign extended = {{(ACC_W - TERM_W) {term[TERM_W-1]}}, term};
  end else begin : g_same
    assign extended = term;
  end

  // Accumulate in two halves
  // The low half's carry enters the high half one clock later, so a sum is
  // complete one clock after its last addend.
  logic signed [ACC_W-1:0] addend;
  logic [LOW_W-1:0] low;
  logic signed [HIGH_W-1:0] high;
  logic carry;
  logic [LOW_W:0] low_sum;

  assign addend  = add ? extended : '0;
  assign low_sum = {1'b0, low} + {1'b0, addend[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (clear) begin
      low   <= '0;
      carry <= 1'b0;
      high  <= '0;
    end else begin
      low   <= low_sum[LOW_W-1:0];
      carry <= low_sum[LOW_W];
      high  <= high + addend[ACC_W-1:LOW_W] + HIGH_W'(carry);
    end
  end

  assign sum = {high, low};

`ifndef SYNTHESIS
  // Arm the checks after two rising edges
  logic armed;

  sdf_check_arm u_arm (
      .clk  (clk),
      .armed(armed)
  );

  initial begin
    assert (TERM_W <= ACC_W);
  end

  assert property (@(posedge clk) armed && clear |-> !add)
  else $error("sdf_split_acc: clear and add together");
`endif

endmodule
