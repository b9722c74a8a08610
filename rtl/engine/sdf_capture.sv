// Capture buffers

module sdf_capture #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type start_t = sdf_pkg::eng_start_t,
    parameter type done_t = sdf_pkg::eng_done_t,
    parameter type rd_req_t = sdf_pkg::cap_rd_req_t,
    parameter type rd_rsp_t = sdf_pkg::cap_rd_rsp_t,
    parameter type host_req_t = sdf_pkg::mem_req_t,
    parameter type host_rsp_t = sdf_pkg::mem_rsp_t,
    localparam int unsigned NB = CFG.num_branches
) (
    input  logic                              clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The engine ports name the DPD input stream reference
    /* verilator lint_off SYMRSVDWORD */
    input  sdf_pkg::iq2_t      [NB-1:0]       reference,
    /* verilator lint_on SYMRSVDWORD */
    input  logic               [NB-1:0]       gain_unity,
    input  logic               [   1:0][31:0] obs_data,
    input  logic                              obs_valid,
    input  sdf_pkg::cap_cfg_t                 cfg,
    // A capture has no operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_t                            start,
    /* verilator lint_on UNUSEDSIGNAL */
    output done_t                             done,
    input  sdf_pkg::cap_ctrl_t                ctrl,
    output sdf_pkg::cap_stat_t                stat,
    input  rd_req_t                           rd_req,
    output rd_rsp_t                           rd_rsp,
    // The window is read only, so write data is never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_req_t                         host_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_rsp_t                         host_rsp
);

  import sdf_pkg::*;

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned DEPTH = CFG.max_capture / SAMPLES_PER_CLK;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned SAMPLE_INDEX_W = CAP_ADDR_W + 1;
  localparam int unsigned HOST_BUFFER_BIT = SAMPLE_INDEX_W + 1;
  localparam int unsigned HOST_STREAM_BIT = SAMPLE_INDEX_W;
  localparam int unsigned REF_STREAM = 0;
  localparam int unsigned OBS_STREAM = 1;

  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [CAP_ADDR_W:0] words_t;

  // Buffer state
  cap_state_e [BUFFERS-1:0] state;
  logic [BUFFERS-1:0][BRANCH_INDEX_W-1:0] buffer_branch;
  words_t [BUFFERS-1:0] buffer_words;

  // Check the start command
  logic busy;
  logic start_request;
  logic start_fits;
  logic accept;
  logic refuse;
  logic cancel_run;

  assign start_request = start.start && !start.cancel && !busy;
  assign start_fits = state[start.buffer] == CAP_FREE && 32'(start.branch) < NB &&
      start.capture_words != '0 && 32'(start.capture_words) <= DEPTH;
  assign accept = start_request && start_fits;
  assign refuse = start_request && !start_fits;
  assign cancel_run = start.cancel && busy;

  // Run the word counter
  logic running;
  logic buffer;
  logic [BRANCH_INDEX_W-1:0] branch;
  cap_addr_t word_index;
  cap_addr_t last_index;
  logic take;
  logic take_last;
  cap_addr_t take_index;
  logic [BRANCH_INDEX_W-1:0] branch_select;

  assign take = accept || (running && !start.cancel);
  assign take_index = accept ? '0 : word_index;
  assign take_last = accept ? start.capture_words == words_t'(1) : word_index == last_index;
  assign branch_select = busy ? branch : start.branch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      word_index <= '0;
      last_index <= '0;
      buffer <= 1'b0;
      branch <= '0;
    end else if (start.cancel) begin
      running <= 1'b0;
    end else if (accept) begin
      running <= start.capture_words != words_t'(1);
      word_index <= cap_addr_t'(1);
      last_index <= cap_addr_t'(start.capture_words - words_t'(1));
      buffer <= start.buffer;
      branch <= start.branch;
    end else if (running) begin
      running <= word_index != last_index;
      word_index <= word_index + cap_addr_t'(1);
    end
  end

  // Pad the branch inputs to the largest build
  iq2_t [MAX_BRANCHES-1:0] branch_reference;
  logic [MAX_BRANCHES-1:0] branch_unity;

  for (genvar b = 0; b < MAX_BRANCHES; b++) begin : g_branch
    if (b < NB) begin : g_present
      assign branch_reference[b] = reference[b];
      assign branch_unity[b] = gain_unity[b];
    end else begin : g_absent
      assign branch_reference[b] = '0;
      assign branch_unity[b] = 1'b0;
    end
  end

  // Register both streams every clock
  logic in_valid;
  logic in_last;
  cap_addr_t in_index;
  iq2_t in_ref;
  iq2_t in_obs;
  logic in_obs_bad;
  logic in_gain_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    in_last <= take_last;
    in_index <= take_index;
    in_ref <= branch_reference[branch_select];
    in_obs <= obs_data;
    in_obs_bad <= !obs_valid;
    in_gain_bad <= !branch_unity[branch_select];
  end

  // Check the capture
  logic finish;
  outcome_e check_outcome;

  sdf_capture_check u_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (accept),
      .clear   (start.cancel),
      .cfg     (cfg),
      .valid   (in_valid),
      .last    (in_last),
      .ref_word(in_ref),
      .obs_word(in_obs),
      .obs_bad (in_obs_bad),
      .gain_bad(in_gain_bad),
      .finish  (finish),
      .outcome (check_outcome)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (cancel_run || finish) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
    end
  end

  // Answer the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= '0;
    end else begin
      done.done <= (finish && !start.cancel) || refuse;
      if (refuse) begin
        done.outcome <= state[start.buffer] != CAP_FREE ? OUTCOME_NO_BUFFER : OUTCOME_BAD_SETTINGS;
      end else if (finish) begin
        done.outcome <= check_outcome;
      end
    end
  end

  // Step the buffer states
  for (genvar b = 0; b < BUFFERS; b++) begin : g_state
    cap_state_e current;
    cap_state_e released;
    cap_state_e next;
    logic [BRANCH_INDEX_W-1:0] last_branch;
    words_t last_words;

    assign released = cfg.hold ? CAP_HELD : CAP_FREE;

    always_comb begin
      next = current;
      if (buffer == b && current == CAP_FILLING) begin
        if (cancel_run) begin
          next = CAP_FREE;
        end else if (finish) begin
          next = check_outcome == OUTCOME_OK ? CAP_FULL : released;
        end
      end else if (accept && start.buffer == b) begin
        next = CAP_FILLING;
      end else if (ctrl.buffer == b) begin
        if (ctrl.consume && current == CAP_FULL) begin
          next = CAP_CONSUMING;
        end else if (ctrl.retire) begin
          unique case (current)
            CAP_FULL, CAP_CONSUMING: next = released;
            CAP_HELD: next = CAP_FREE;
            default: next = current;
          endcase
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current <= CAP_FREE;
        last_branch <= '0;
        last_words <= '0;
      end else begin
        current <= next;
        if (accept && start.buffer == b) begin
          last_branch <= start.branch;
          last_words  <= start.capture_words;
        end
      end
    end

    assign state[b] = current;
    assign buffer_branch[b] = last_branch;
    assign buffer_words[b] = last_words;
  end

  assign stat.state  = state;
  assign stat.branch = buffer_branch;

  // Decode a host access
  logic host_first;
  logic host_answer;
  logic host_accept;
  logic host_error;
  logic host_buffer;
  logic host_stream;
  logic [SAMPLE_INDEX_W-1:0] host_sample;

  assign host_buffer = host_req.addr[HOST_BUFFER_BIT];
  assign host_stream = host_req.addr[HOST_STREAM_BIT];
  assign host_sample = host_req.addr[SAMPLE_INDEX_W-1:0];
  assign host_accept = host_req.valid && !host_first && !host_answer;
  assign host_error = host_req.write || host_req.addr[MEM_ADDR_W-1:HOST_BUFFER_BIT+1] != '0 ||
      32'(host_sample) >= CFG.max_capture || state[host_buffer] != CAP_HELD;

  // Drive the memories by buffer state
  logic [BUFFERS-1:0][STREAMS-1:0] ram_enable;
  logic [BUFFERS-1:0] ram_write;
  ram_addr_t [BUFFERS-1:0][STREAMS-1:0] ram_addr;
  iq2_t [BUFFERS-1:0][STREAMS-1:0] ram_rdata;
  logic [BUFFERS-1:0] align_read;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    assign align_read[b] = rd_req.valid && rd_req.buffer == b && state[b] == CAP_CONSUMING;

    always_comb begin
      ram_write[b]  = 1'b0;
      ram_enable[b] = '0;
      ram_addr[b]   = '0;
      unique case (state[b])
        CAP_FILLING: begin
          ram_write[b] = 1'b1;
          ram_enable[b] = {STREAMS{in_valid && buffer == b}};
          ram_addr[b][REF_STREAM] = ram_addr_t'(in_index);
          ram_addr[b][OBS_STREAM] = ram_addr_t'(in_index);
        end
        CAP_CONSUMING: begin
          ram_enable[b] = {STREAMS{align_read[b]}};
          ram_addr[b][REF_STREAM] = ram_addr_t'(rd_req.ref_addr);
          ram_addr[b][OBS_STREAM] = ram_addr_t'(rd_req.obs_addr);
        end
        CAP_HELD: begin
          for (int s = 0; s < STREAMS; s++) begin
            ram_enable[b][s] = host_accept && !host_error && host_buffer == b &&
                host_stream == 1'(s);
          end
          ram_addr[b][REF_STREAM] = ram_addr_t'(host_sample >> 1);
          ram_addr[b][OBS_STREAM] = ram_addr_t'(host_sample >> 1);
        end
        default: begin
        end
      endcase
    end

    sdf_ram_sp #(
        .T    (iq2_t),
        .DEPTH(DEPTH)
    ) u_ref (
        .clk  (clk),
        .en   (ram_enable[b][REF_STREAM]),
        .we   (ram_write[b]),
        .addr (ram_addr[b][REF_STREAM]),
        .wdata(in_ref),
        .rdata(ram_rdata[b][REF_STREAM])
    );

    sdf_ram_sp #(
        .T    (iq2_t),
        .DEPTH(DEPTH)
    ) u_obs (
        .clk  (clk),
        .en   (ram_enable[b][OBS_STREAM]),
        .we   (ram_write[b]),
        .addr (ram_addr[b][OBS_STREAM]),
        .wdata(in_obs),
        .rdata(ram_rdata[b][OBS_STREAM])
    );
  end

  // Answer alignment reads
  logic read_valid;
  logic read_done;
  logic read_buffer;
  logic answer_valid;
  iq2_t answer_ref;
  iq2_t answer_obs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_done <= 1'b0;
      read_buffer <= 1'b0;
      answer_valid <= 1'b0;
    end else begin
      read_valid <= rd_req.valid;
      read_done <= |align_read;
      read_buffer <= rd_req.buffer;
      answer_valid <= read_valid;
    end
  end

  // Zero the words of a refused read because its memory was not accessed
  always_ff @(posedge clk) begin
    if (read_valid) begin
      answer_ref <= read_done ? ram_rdata[read_buffer][REF_STREAM] : '0;
      answer_obs <= read_done ? ram_rdata[read_buffer][OBS_STREAM] : '0;
    end
  end

  assign rd_rsp.valid = answer_valid;
  assign rd_rsp.ref_word = answer_ref;
  assign rd_rsp.obs_word = answer_obs;

  // Answer host reads two clocks after the request
  logic first_error;
  logic first_buffer;
  logic first_stream;
  logic first_odd;
  logic answer_error;
  logic [DATA_W-1:0] answer_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_first   <= 1'b0;
      host_answer  <= 1'b0;
      answer_error <= 1'b0;
      answer_data  <= '0;
    end else begin
      host_first  <= host_accept;
      host_answer <= host_first;
      if (host_first) begin
        answer_error <= first_error;
        answer_data  <= first_error ? '0 : ram_rdata[first_buffer][first_stream][first_odd];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      first_error <= host_error;
      first_buffer <= host_buffer;
      first_stream <= host_stream;
      first_odd <= host_sample[0];
    end
  end

  assign host_rsp.ready = host_answer;
  assign host_rsp.error = host_answer && answer_error;
  assign host_rsp.rdata = host_answer ? answer_data : '0;

`ifndef SYNTHESIS
  function automatic logic legal_step(cap_state_e from, cap_state_e to);
    unique case (from)
      CAP_FREE: return to == CAP_FILLING;
      CAP_FILLING: return to inside {CAP_FULL, CAP_FREE, CAP_HELD};
      CAP_FULL: return to inside {CAP_CONSUMING, CAP_FREE, CAP_HELD};
      CAP_CONSUMING: return to inside {CAP_FREE, CAP_HELD};
      CAP_HELD: return to == CAP_FREE;
      default: return 1'b0;
    endcase
  endfunction

  for (genvar b = 0; b < BUFFERS; b++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        |ram_enable[b] && ram_write[b] |-> state[b] == CAP_FILLING)
    else $error("sdf_capture: buffer %0d written while not filling", b);
    assert property (@(posedge clk) disable iff (!rst_n)
        state[b] inside {CAP_FULL, CAP_CONSUMING, CAP_HELD} |-> !(|ram_enable[b] && ram_write[b]))
    else $error("sdf_capture: buffer %0d written before it was retired", b);
    assert property (@(posedge clk) disable iff (!rst_n)
        |ram_enable[b] && !ram_write[b] |-> state[b] inside {CAP_CONSUMING, CAP_HELD})
    else $error("sdf_capture: buffer %0d read while neither consuming nor held", b);
    assert property (@(posedge clk) disable iff (!rst_n) state[b] inside {CAP_FREE, CAP_FILLING,
        CAP_FULL, CAP_CONSUMING, CAP_HELD})
    else $error("sdf_capture: buffer %0d in an illegal state", b);
    assert property (@(posedge clk) disable iff (!rst_n) state[b] != $past(
        state[b]
    ) |-> legal_step(
        $past(state[b]), state[b]
    ))
    else $error("sdf_capture: buffer %0d took an illegal step", b);
  end

  assert property (@(posedge clk) disable iff (!rst_n) NB <= MAX_BRANCHES)
  else $error("sdf_capture: more branches than the capture selects from");
  assert property (@(posedge clk) disable iff (!rst_n) CFG.max_capture <= MAX_CAPTURE_LIMIT)
  else $error("sdf_capture: buffers longer than the read port addresses");
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.valid |->
      state[rd_req.buffer] == CAP_CONSUMING && words_t'(rd_req.ref_addr) < buffer_words[rd_req.buffer] &&
      words_t'(rd_req.obs_addr) < buffer_words[rd_req.buffer])
  else $error("sdf_capture: read of a buffer that is not consuming, or beyond its capture");
  assert property (@(posedge clk) disable iff (!rst_n) start.start && !start.cancel |-> !busy)
  else $error("sdf_capture: start while a capture is running");
  assert property (@(posedge clk) disable iff (!rst_n) start.start && !start.cancel |-> start_fits)
  else $error("sdf_capture: start into a buffer that is not free, or with bad settings");
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.consume |-> state[ctrl.buffer] == CAP_FULL)
  else $error("sdf_capture: consume of a buffer that is not full");
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.retire |->
      state[ctrl.buffer] inside {CAP_FULL, CAP_CONSUMING, CAP_HELD})
  else $error("sdf_capture: retire of a buffer that is free or filling");
  assert property (@(posedge clk) disable iff (!rst_n) !(ctrl.consume && ctrl.retire))
  else $error("sdf_capture: consume and retire in one clock");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.valid && !host_rsp.ready |=> host_req.valid && $stable(
      host_req.addr
  ) && $stable(
      host_req.write
  ))
  else $error("sdf_capture: host request changed before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_req.valid)
  else $error("sdf_capture: host request held after its answer");
`endif

endmodule
