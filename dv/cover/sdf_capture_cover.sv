// Capture buffer cover points

module sdf_capture_cover (
    input logic                      clk,
    input logic                      rst_n,
    input sdf_pkg::cap_state_e [1:0] state
);

  import sdf_pkg::*;

  localparam int unsigned STEPS = 10;

  typedef cap_state_e [STEPS-1:0] step_list_t;

  // List the steps from the last one, because a packed pattern fills the top index first
  localparam step_list_t FROM = '{
      CAP_HELD,
      CAP_CONSUMING,
      CAP_CONSUMING,
      CAP_FULL,
      CAP_FULL,
      CAP_FULL,
      CAP_FILLING,
      CAP_FILLING,
      CAP_FILLING,
      CAP_FREE
  };
  localparam step_list_t TO = '{
      CAP_FREE,
      CAP_HELD,
      CAP_FREE,
      CAP_HELD,
      CAP_FREE,
      CAP_CONSUMING,
      CAP_HELD,
      CAP_FREE,
      CAP_FULL,
      CAP_FILLING
  };

  cap_state_e [1:0] state_last;
  logic live_last;

  always_ff @(posedge clk) begin
    state_last <= state;
    live_last  <= rst_n;
  end

  // Take every legal step on both buffers
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar index = 0; index < STEPS; index++) begin : g_step
      c_step :
      cover property (@(posedge clk) disable iff (!rst_n)
          live_last && state_last[buffer] == FROM[index] && state[buffer] == TO[index]);
    end
  end

endmodule
