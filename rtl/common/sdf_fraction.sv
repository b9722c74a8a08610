// Pipelined fraction by restoring division

module sdf_fraction #(
    parameter int unsigned DEN_W = 32,
    parameter int unsigned QUOT_W = 18,
    parameter int unsigned BITS_PER_STAGE = 2,
    parameter int unsigned LATENCY = 9
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ DEN_W-1:0] numerator,
    input  logic [ DEN_W-1:0] denominator,
    output logic [QUOT_W-1:0] quotient
);

  localparam int unsigned STAGES = QUOT_W / BITS_PER_STAGE;

  typedef logic [DEN_W-1:0] den_t;
  typedef logic [DEN_W:0] twice_t;
  typedef logic [QUOT_W-1:0] quot_t;

  den_t  remainder[  STAGES];
  den_t  divisor  [  STAGES];
  quot_t partial  [STAGES+1];

  assign remainder[0] = numerator;
  assign divisor[0]   = denominator;
  assign partial[0]   = '0;

  // Take BITS_PER_STAGE quotient bits per clock
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    den_t  remainder_next;
    quot_t partial_next;

    always_comb begin
      twice_t twice;
      remainder_next = remainder[stage];
      partial_next   = partial[stage];
      for (int step = 0; step < BITS_PER_STAGE; step++) begin
        twice = {remainder_next, 1'b0};
        partial_next = partial_next << 1;
        if (twice >= twice_t'(divisor[stage])) begin
          twice = twice - twice_t'(divisor[stage]);
          partial_next[0] = 1'b1;
        end
        remainder_next = den_t'(twice);
      end
    end

    always_ff @(posedge clk) begin
      partial[stage+1] <= partial_next;
    end

    // Drop the remainder after the last stage
    if (stage + 1 < STAGES) begin : g_carry
      always_ff @(posedge clk) begin
        remainder[stage+1] <= remainder_next;
        divisor[stage+1]   <= divisor[stage];
      end
    end
  end

  assign quotient = partial[STAGES];

  if (LATENCY != STAGES || STAGES * BITS_PER_STAGE != QUOT_W) begin : g_latency_check
    $error("sdf_fraction takes BITS_PER_STAGE quotient bits per clock");
  end

`ifndef SYNTHESIS
  // The quotient fits only when the numerator is below the denominator
  assert property (@(posedge clk) disable iff (!rst_n) numerator < denominator)
  else $error("fraction numerator not below denominator");
`endif

endmodule
