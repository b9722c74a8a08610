// Alignment capture reader

module sdf_align_reader #(
    parameter  type         req_t   = sdf_pkg::cap_rd_req_t,
    parameter  type         rsp_t   = sdf_pkg::cap_rd_rsp_t,
    localparam int unsigned INDEX_W = sdf_pkg::CAP_ADDR_W + 1
) (
    input  logic                       clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       flush,
    input  logic                       start,
    input  logic                       repeat_period,
    input  logic                       buffer,
    input  logic         [INDEX_W-1:0] x_first,
    input  logic         [INDEX_W-1:0] y_first,
    input  logic         [INDEX_W-1:0] count,
    input  logic                       pop,
    output logic                       ready,
    output sdf_pkg::iq_t               x_sample,
    output sdf_pkg::iq_t               y_sample,
    output req_t                       cap_req,
    input  rsp_t                       cap_rsp
);

  import sdf_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [SAMPLES_PER_CLK-1:0] mask_t;

  // Stream 0 is the reference and stream 1 the observation
  index_t [STREAMS-1:0] first;
  index_t [STREAMS-1:0] last;

  assign first[0] = x_first;
  assign first[1] = y_first;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      last[s] = first[s] + count - 1'b1;
    end
  end

  // Take the word range of each stream at start
  cap_addr_t [STREAMS-1:0] word_first;
  cap_addr_t [STREAMS-1:0] word_last;
  logic [STREAMS-1:0] skip_first;
  logic [STREAMS-1:0] skip_last;
  logic held_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_first  <= '0;
      word_last   <= '0;
      skip_first  <= '0;
      skip_last   <= '0;
      held_buffer <= 1'b0;
    end else if (start) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        word_first[s] <= first[s][INDEX_W-1:1];
        word_last[s]  <= last[s][INDEX_W-1:1];
        skip_first[s] <= first[s][0];
        skip_last[s]  <= !last[s][0];
      end
      held_buffer <= buffer;
    end
  end

  // Issue a read when both queues have room for a whole word
  logic active;
  cap_addr_t [STREAMS-1:0] pointer;
  logic [STREAMS-1:0] finished;
  level_t [STREAMS-1:0] space;
  logic issue;
  logic [STREAMS-1:0] at_last;
  mask_t [STREAMS-1:0] mask;
  logic period_end;

  always_comb begin
    issue = active && !(&finished);
    for (int unsigned s = 0; s < STREAMS; s++) begin
      issue = issue && space[s] >= level_t'(SAMPLES_PER_CLK);
      at_last[s] = pointer[s] == word_last[s];
      mask[s] = '0;
      if (!finished[s]) begin
        mask[s][0] = !(pointer[s] == word_first[s] && skip_first[s]);
        mask[s][1] = !(at_last[s] && skip_last[s]);
      end
    end
    period_end = (finished[0] || at_last[0]) && (finished[1] || at_last[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      pointer  <= '0;
      finished <= '0;
    end else if (flush) begin
      active   <= 1'b0;
      finished <= '0;
    end else if (start) begin
      active <= 1'b1;
      finished <= '0;
      pointer[0] <= first[0][INDEX_W-1:1];
      pointer[1] <= first[1][INDEX_W-1:1];
    end else if (issue) begin
      if (period_end) begin
        active   <= repeat_period;
        finished <= '0;
        pointer  <= word_first;
      end else begin
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (!finished[s]) begin
            finished[s] <= at_last[s];
            pointer[s]  <= at_last[s] ? pointer[s] : pointer[s] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_req <= '0;
    end else begin
      cap_req.valid <= issue && !flush;
      cap_req.buffer <= held_buffer;
      cap_req.ref_addr <= pointer[0];
      cap_req.obs_addr <= pointer[1];
    end
  end

  // Carry the push masks alongside the read
  mask_t [CAP_READ_LATENCY:0][STREAMS-1:0] mask_pipe;
  logic [CAP_READ_LATENCY:0] read_pipe;

  // A flush drops the masks of reads in flight, whose answers still arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_pipe <= '0;
      read_pipe <= '0;
    end else begin
      mask_pipe[0] <= (issue && !flush) ? mask : '0;
      read_pipe[0] <= issue && !flush;
      for (int unsigned stage = 1; stage <= CAP_READ_LATENCY; stage++) begin
        mask_pipe[stage] <= flush ? '0 : mask_pipe[stage-1];
        read_pipe[stage] <= read_pipe[stage-1];
      end
    end
  end

  // Queue the samples of each stream
  iq_t [STREAMS-1:0][DEPTH-1:0] queue;
  pointer_t [STREAMS-1:0] write_pointer;
  pointer_t [STREAMS-1:0] read_pointer;
  level_t [STREAMS-1:0] level;
  iq2_t [STREAMS-1:0] word;
  mask_t [STREAMS-1:0] push;
  logic take;

  assign word[0] = cap_rsp.ref_word;
  assign word[1] = cap_rsp.obs_word;
  assign push = mask_pipe[CAP_READ_LATENCY];
  assign take = pop && ready;

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      unique case (push[s])
        2'b11: begin
          queue[s][write_pointer[s]] <= word[s][0];
          queue[s][write_pointer[s]+1'b1] <= word[s][1];
        end
        2'b01: queue[s][write_pointer[s]] <= word[s][0];
        2'b10: queue[s][write_pointer[s]] <= word[s][1];
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      level <= '0;
      space <= '0;
    end else if (flush || start) begin
      write_pointer <= '0;
      read_pointer <= '0;
      level <= '0;
      space <= {STREAMS{level_t'(DEPTH)}};
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        write_pointer[s] <= write_pointer[s] + pointer_t'(push[s][0]) + pointer_t'(push[s][1]);
        read_pointer[s] <= read_pointer[s] + pointer_t'(take);
        level[s] <= level[s] + level_t'(push[s][0]) + level_t'(push[s][1]) - level_t'(take);
        space[s] <= space[s] + level_t'(take)
            - (issue ? level_t'(mask[s][0]) + level_t'(mask[s][1]) : level_t'(0));
      end
    end
  end

  assign ready = level[0] != '0 && level[1] != '0;
  assign x_sample = queue[0][read_pointer[0]];
  assign y_sample = queue[1][read_pointer[1]];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) cap_rsp.valid == read_pipe[CAP_READ_LATENCY])
  else $error("sdf_align_reader: capture response out of step with the reads");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active || flush)
  else $error("sdf_align_reader: start while reading");
  for (genvar s = 0; s < STREAMS; s++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) 32'(level[s]) <= DEPTH && 32'(space[s]) <= DEPTH)
    else $error("sdf_align_reader: queue %0d overflow", s);
    assert property (@(posedge clk) disable iff (!rst_n) 32'(level[s]) + 32'(space[s]) <= DEPTH)
    else $error("sdf_align_reader: queue %0d credit lost", s);
  end
`endif

endmodule
