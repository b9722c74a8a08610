// Pipelined adder tree

module sdf_comb_adder_tree #(
    parameter int unsigned NUM_INPUTS = 4,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STAGES = 1
) (
    input  logic                    clk,
    input  logic signed [WIDTH-1:0] terms[NUM_INPUTS],
    output logic signed [WIDTH-1:0] sum
);

  localparam int unsigned RADIX = 4;
  localparam int unsigned LEAVES = RADIX ** STAGES;
  localparam int unsigned NODES = (RADIX * LEAVES - 1) / (RADIX - 1);

  // Level 0 holds the leaves, and node n of level l sits at level_base(l) + n
  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned index = 0; index < level; index++) begin
      base += RADIX ** (STAGES - index);
    end
    return base;
  endfunction

  logic signed [WIDTH-1:0] node[NODES];

  // Pad the leaves with zeros
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_INPUTS) begin : g_term
      assign node[leaf] = terms[leaf];
    end else begin : g_pad
      assign node[leaf] = '0;
    end
  end

  // Add four nodes per stage as two levels
  for (genvar level = 1; level <= STAGES; level++) begin : g_level
    for (genvar index = 0; index < RADIX ** (STAGES - level); index++) begin : g_node
      localparam int unsigned CHILD = level_base(level - 1) + RADIX * index;

      always_ff @(posedge clk) begin
        node[level_base(level)+index] <= (node[CHILD] + node[CHILD+1]) +
            (node[CHILD+2] + node[CHILD+3]);
      end
    end
  end

  assign sum = node[NODES-1];

`ifndef SYNTHESIS
  initial begin
    assert (NUM_INPUTS <= LEAVES)
    else $fatal(1, "sdf_comb_adder_tree: %0d inputs exceed %0d stages", NUM_INPUTS, STAGES);
  end
`endif

endmodule
