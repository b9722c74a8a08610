// Capture buffer cover points

module sdf_capture_cover (
    input logic                      clk,
    input logic                      rst_n,
    input sdf_pkg::cap_state_e [1:0] state
);

  import sdf_pkg::*;

  localparam int unsigned BUFFERS = 2;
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

  // Bin 10 b + i is step i on buffer b
  covergroup capture_steps with function sample (int unsigned buffer_step);
    coverpoint buffer_step {bins step[] = {[0 : BUFFERS * STEPS - 1]};}
  endgroup

  capture_steps steps = new;

  // Take every legal step on both buffers
  always_ff @(posedge clk) begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned index = 0; index < STEPS; index++) begin
        if (rst_n && live_last && state_last[buffer] == FROM[index] && state[buffer] == TO[index]) begin
          steps.sample(buffer * STEPS + index);
        end
      end
    end
  end

endmodule
