// Branch event flags, counters and interrupt

module sdf_ctrl_events (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  sdf_pkg::branch_evt_t                                       evt,
    input  sdf_pkg::eng_branch_evt_t                                   eng_evt,
    input  sdf_ctrl_pkg::evt_vector_t                                  flag_clear,
    input  sdf_ctrl_pkg::evt_vector_t                                  enable,
    input  logic                      [sdf_ctrl_pkg::NUM_COUNTERS-1:0] count_clear,
    output sdf_ctrl_pkg::evt_vector_t                                  flag,
    output sdf_ctrl_pkg::count_t      [sdf_ctrl_pkg::NUM_COUNTERS-1:0] count,
    output logic                                                       irq
);

  import sdf_pkg::*;
  import sdf_ctrl_pkg::*;

  evt_vector_t event_q;
  logic [NUM_COUNTERS-1:0] counted;

  // Register the strobes where they arrive from the branch and the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= evt_vector(evt, eng_evt);
    end
  end

  // Set wins over a clear in the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag <= '0;
    end else begin
      flag <= ((flag & ~flag_clear) | event_q) & EVT_DEFINED;
    end
  end

  // Count the repeating events
  assign counted = counted_events(event_q);

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    sdf_event_counter #(
        .WIDTH(COUNT_W)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(counted[index]),
        .clear    (count_clear[index]),
        .count    (count[index])
    );
  end

  // Drive the level interrupt from registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(flag & enable);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) (flag & ~EVT_DEFINED) == '0)
  else $error("sdf_ctrl_events: reserved flag set");
  assert property (@(posedge clk) disable iff (!rst_n) event_q != '0 |=> (flag & $past(
      event_q
  )) == $past(
      event_q
  ))
  else $error("sdf_ctrl_events: event lost");
`endif

endmodule
