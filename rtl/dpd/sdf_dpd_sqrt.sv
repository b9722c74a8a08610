// Pipelined integer square root

module sdf_dpd_sqrt #(
    parameter  int unsigned IN_W            = 32,
    parameter  int unsigned STEPS_PER_STAGE = 2,
    localparam int unsigned OUT_W           = IN_W / 2,
    localparam int unsigned STAGES          = OUT_W / STEPS_PER_STAGE
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] radicand,
    output logic [OUT_W-1:0] root
);

  // The remainder never exceeds twice the partial root, plus the two new bits
  localparam int unsigned REM_W = OUT_W + 4;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [ IN_W-1:0] radicand_in;
    logic [REM_W-1:0] remainder_in;
    logic [OUT_W-1:0] root_in;
    logic [ IN_W-1:0] radicand_next;
    logic [REM_W-1:0] remainder_next;
    logic [OUT_W-1:0] root_next;
    // The last stage uses only its root, and synthesis drops the rest
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ IN_W-1:0] radicand_q;
    logic [REM_W-1:0] remainder_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OUT_W-1:0] root_q;

    if (stage == 0) begin : g_first
      assign radicand_in = radicand;
      assign remainder_in = '0;
      assign root_in = '0;
    end else begin : g_next
      assign radicand_in = g_stage[stage-1].radicand_q;
      assign remainder_in = g_stage[stage-1].remainder_q;
      assign root_in = g_stage[stage-1].root_q;
    end

    // Resolve STEPS_PER_STAGE root bits, most significant first
    always_comb begin
      logic [REM_W-1:0] trial;
      radicand_next = radicand_in;
      remainder_next = remainder_in;
      root_next = root_in;
      for (int unsigned step = 0; step < STEPS_PER_STAGE; step++) begin
        remainder_next = {remainder_next[REM_W-3:0], radicand_next[IN_W-1-:2]};
        radicand_next = {radicand_next[IN_W-3:0], 2'b00};
        trial = REM_W'({root_next, 2'b01});
        if (remainder_next >= trial) begin
          remainder_next = remainder_next - trial;
          root_next = {root_next[OUT_W-2:0], 1'b1};
        end else begin
          root_next = {root_next[OUT_W-2:0], 1'b0};
        end
      end
    end

    always_ff @(posedge clk) begin
      radicand_q <= radicand_next;
      remainder_q <= remainder_next;
      root_q <= root_next;
    end
  end

  assign root = g_stage[STAGES-1].root_q;

`ifndef SYNTHESIS
  initial begin
    assert (IN_W % (2 * STEPS_PER_STAGE) == 0);
  end
`endif

endmodule
