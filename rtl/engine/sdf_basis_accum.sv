// Basis and correlation accumulator

module sdf_basis_accum #(
    parameter  sdf_pkg::cfg_t CFG        = sdf_pkg::CFG_DEFAULT,
    parameter  type           start_t    = sdf_pkg::eng_start_t,
    parameter  type           done_t     = sdf_pkg::eng_done_t,
    parameter  type           settings_t = sdf_pkg::eng_cfg_t,
    parameter  type           term_cfg_t = sdf_pkg::dpd_term_cfg_t,
    parameter  type           stream_t   = sdf_pkg::aligned_t,
    parameter  type           ws_req_t   = sdf_pkg::ws_req_t,
    parameter  type           ws_rsp_t   = sdf_pkg::ws_rsp_t,
    parameter  type           result_t   = sdf_pkg::accum_result_t,
    localparam int unsigned   NT         = sdf_pkg::DPD_TERMS,
    localparam int unsigned   WS_PORTS   = sdf_pkg::WS_BANKS
) (
    input  logic                     clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that the accumulator uses are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_t                   start,
    output done_t                    done,
    input  settings_t                settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  term_cfg_t [      NT-1:0] term_cfg,
    output logic                     pass_request,
    input  stream_t                  stream,
    output ws_req_t   [WS_PORTS-1:0] ws_req,
    // The accumulator only writes the workspace
    /* verilator lint_off UNUSEDSIGNAL */
    input  ws_rsp_t                  ws_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output result_t                  result
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  localparam int unsigned NB = CFG.max_basis;
  localparam int unsigned NL = CFG.mac_lanes;
  localparam int unsigned SEL_W = $clog2(NB + 1);
  localparam int unsigned PAIRS = NL / 2;
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned WARMUP_W = $clog2(WARMUP + 1);
  localparam int unsigned POS_W = $clog2(ACC_W);

  // Tag stages counted from the sample register
  localparam int unsigned TAG_PRE = GEN_LATENCY - 1;
  localparam int unsigned TAG_ACC = GEN_LATENCY + LANE_LATENCY;
  localparam int unsigned TAG_TRANSFER = TAG_ACC + 2;
  localparam int unsigned TAG_ENERGY = 2;

  localparam int unsigned X_SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned E_SQUARE_W = 2 * ERROR_W;

  typedef logic [SEL_W-1:0] select_t;
  typedef logic [BASIS_INDEX_W-1:0] index_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STREAM,
    ST_DRAIN
  } state_e;

  typedef struct packed {
    logic write;
    logic diagonal;
    index_t row;
    ws_addr_t addr;
  } write_meta_t;

  state_e state;
  logic running;
  logic cancel;
  logic settings_ok;
  logic accept;
  logic flush;

  // Take the settings at start
  logic [BASIS_COUNT_W-1:0] basis_count;
  logic [NB-1:0][LAG_W-1:0] mem_lag;
  logic [NB-1:0][LAG_W-1:0] env_lag;
  logic [NB-1:0][BASIS_POWER_W-1:0] power;
  logic [NB-1:0] silent;

  assign running = state != ST_IDLE;
  assign cancel = start.cancel && running;
  assign settings_ok = settings.basis_count != '0 && 32'(settings.basis_count) <= NB;
  assign accept = start.start && !running && settings_ok;
  assign flush = cancel || (start.start && !running);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_count <= '0;
      mem_lag <= '0;
      env_lag <= '0;
      power <= '0;
      silent <= '0;
    end else if (start.start && !running) begin
      basis_count <= settings.basis_count;
      for (int unsigned t = 0; t < NB; t++) begin
        if (32'(settings.basis[t].term) < NT) begin
          mem_lag[t] <= term_cfg[settings.basis[t].term].mem_lag;
          env_lag[t] <= term_cfg[settings.basis[t].term].env_lag;
          silent[t]  <= 1'b0;
        end else begin
          mem_lag[t] <= '0;
          env_lag[t] <= '0;
          silent[t]  <= 1'b1;
        end
        power[t] <= settings.basis[t].power;
      end
    end
  end

  // Register the stream and mark the warm-up samples
  tag_t [TAG_TRANSFER:0] tag;
  iq_t x_sample;
  error_iq_t e_sample;
  logic [WARMUP_W-1:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag  <= '0;
      seen <= '0;
    end else if (flush) begin
      tag  <= '0;
      seen <= '0;
    end else begin
      tag[0].valid <= stream.valid;
      tag[0].first <= stream.valid && stream.first;
      tag[0].last <= stream.valid && stream.last;
      tag[0].use_sample <= stream.valid && !stream.first && 32'(seen) >= WARMUP;
      for (int unsigned stage = 1; stage <= TAG_TRANSFER; stage++) begin
        tag[stage] <= tag[stage-1];
      end
      if (stream.valid) begin
        if (stream.first) begin
          seen <= WARMUP_W'(1);
        end else if (32'(seen) < WARMUP) begin
          seen <= seen + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    x_sample <= stream.x;
    e_sample <= stream.e;
  end

  // Sum the energies of x and e
  logic [  X_SQUARE_W-1:0] x_square_i;
  logic [  X_SQUARE_W-1:0] x_square_q;
  logic [  E_SQUARE_W-1:0] e_square_i;
  logic [  E_SQUARE_W-1:0] e_square_q;
  logic [ENERGY_ACC_W-1:0] x_power;
  logic [ENERGY_ACC_W-1:0] e_power;
  logic [ENERGY_ACC_W-1:0] x_energy;
  logic [ENERGY_ACC_W-1:0] e_energy;

  always_ff @(posedge clk) begin
    x_square_i <= x_sample.i * x_sample.i;
    x_square_q <= x_sample.q * x_sample.q;
    e_square_i <= e_sample.i * e_sample.i;
    e_square_q <= e_sample.q * e_sample.q;
  end

  always_ff @(posedge clk) begin
    x_power <= ENERGY_ACC_W'(x_square_i) + ENERGY_ACC_W'(x_square_q);
    e_power <= ENERGY_ACC_W'(e_square_i) + ENERGY_ACC_W'(e_square_q);
  end

  sdf_mac_energy u_x_energy (
      .clk   (clk),
      .clear (tag[TAG_ENERGY].first),
      .add   (tag[TAG_ENERGY].use_sample),
      .power (x_power),
      .energy(x_energy)
  );

  sdf_mac_energy u_e_energy (
      .clk   (clk),
      .clear (tag[TAG_ENERGY].first),
      .add   (tag[TAG_ENERGY].use_sample),
      .power (e_power),
      .energy(e_energy)
  );

  // Form the basis terms and delay x and e to match
  iq_t [NB-1:0] phi;
  // Only the LUT index of the amplitude is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AMP_W-1:0] amplitude;
  /* verilator lint_on UNUSEDSIGNAL */
  iq_t x_phi;
  error_iq_t e_phi;

  sdf_basis_gen #(
      .CFG(CFG)
  ) u_gen (
      .clk      (clk),
      .x        (x_sample),
      .mem_lag  (mem_lag),
      .env_lag  (env_lag),
      .power    (power),
      .silent   (silent),
      .phi      (phi),
      .amplitude(amplitude)
  );

  sdf_delay #(
      .T    (iq_t),
      .DELAY(GEN_LATENCY)
  ) u_x_delay (
      .clk (clk),
      .din (x_sample),
      .dout(x_phi)
  );

  sdf_delay #(
      .T    (error_iq_t),
      .DELAY(GEN_LATENCY)
  ) u_e_delay (
      .clk (clk),
      .din (e_sample),
      .dout(e_phi)
  );

  // Track the largest LUT index of the stream
  lut_index_t amplitude_node;
  lut_index_t peak_node;

  assign amplitude_node = amplitude[AMP_W-1-:LUT_ADDR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_node <= '0;
    end else if (start.start && !running) begin
      peak_node <= '0;
    end else if (tag[AMP_LATENCY].valid && amplitude_node > peak_node) begin
      peak_node <= amplitude_node;
    end
  end

  // Fill the lane selects of the next pass, two lanes per clock
  sum_entry_t [1:0] fill_entry;
  logic fill_exhausted;
  logic fill_run;
  logic [PAIR_W-1:0] fill_count;
  logic fill_start;
  logic select_load;
  logic last_pass;
  select_t [NL-1:0] a_shadow;
  select_t [NL-1:0] b_shadow;
  select_t [NL-1:0] a_select;
  select_t [NL-1:0] b_select;
  select_t [1:0] a_next;
  select_t [1:0] b_next;

  /* verilator lint_off PINCONNECTEMPTY */
  sdf_basis_schedule u_fill (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (accept),
      .step       (fill_run),
      .basis_count(basis_count),
      .entry      (fill_entry),
      .diagonal   (),
      .writes     (),
      .more       (),
      .exhausted  (fill_exhausted)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      unique case (fill_entry[slot].kind)
        SUM_GRAM: begin
          a_next[slot] = select_t'(fill_entry[slot].row);
          b_next[slot] = select_t'(fill_entry[slot].column);
        end
        SUM_CORR: begin
          a_next[slot] = select_t'(fill_entry[slot].row);
          b_next[slot] = select_t'(NB);
        end
        SUM_GAIN: begin
          a_next[slot] = select_t'(NB);
          b_next[slot] = select_t'(fill_entry[slot].row);
        end
        default: begin
          a_next[slot] = '0;
          b_next[slot] = '0;
        end
      endcase
    end
  end

  assign select_load = tag[TAG_PRE].first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_run   <= 1'b0;
      fill_count <= '0;
      last_pass  <= 1'b0;
    end else if (cancel) begin
      fill_run   <= 1'b0;
      fill_count <= '0;
      last_pass  <= 1'b0;
    end else begin
      if (fill_start) begin
        fill_run   <= 1'b1;
        fill_count <= '0;
      end else if (fill_run) begin
        fill_count <= fill_count + 1'b1;
        if (32'(fill_count) == PAIRS - 1) begin
          fill_run <= 1'b0;
        end
      end
      if (select_load) begin
        last_pass <= fill_exhausted;
      end
    end
  end

  assign fill_start = accept || (select_load && !fill_exhausted);

  always_ff @(posedge clk) begin
    if (fill_run) begin
      for (int unsigned lane = 0; lane + 2 < NL; lane++) begin
        a_shadow[lane] <= a_shadow[lane+2];
        b_shadow[lane] <= b_shadow[lane+2];
      end
      a_shadow[NL-1-:2] <= a_next;
      b_shadow[NL-1-:2] <= b_next;
    end
    if (select_load) begin
      a_select <= a_shadow;
      b_select <= b_shadow;
    end
  end

  // Run the MAC lanes
  acc_iq_t [NL-1:0] sum;

  for (genvar lane = 0; lane < NL; lane++) begin : g_lane
    sdf_mac_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk     (clk),
        .phi     (phi),
        .x       (x_phi),
        .e       (e_phi),
        .a_select(a_select[lane]),
        .b_select(b_select[lane]),
        .clear   (tag[TAG_ACC].first),
        .add     (tag[TAG_ACC].use_sample),
        .sum     (sum[lane])
    );
  end

  // Hold the finished sums and write them out one pair of lanes per clock
  acc_iq_t [NL-1:0] hold;
  logic transfer;
  logic drain_run;
  logic [PAIR_W-1:0] drain_count;
  logic drain_half;
  logic drain_split;
  logic pair_done;
  logic drain_last;
  logic final_pass;
  sum_entry_t [1:0] drain_entry;
  logic [1:0] drain_diagonal;
  logic [1:0] drain_writes;
  logic drain_more;
  write_meta_t [WS_PORTS-1:0] drain_meta;

  assign transfer = tag[TAG_TRANSFER].last;

  /* verilator lint_off PINCONNECTEMPTY */
  sdf_basis_schedule u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (accept),
      .step       (drain_run && pair_done),
      .basis_count(basis_count),
      .entry      (drain_entry),
      .diagonal   (drain_diagonal),
      .writes     (drain_writes),
      .more       (drain_more),
      .exhausted  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Write two words of one bank in two clocks, the lower sum first
  assign drain_split = drain_writes[0] && drain_writes[1]
      && drain_entry[0].addr[0] == drain_entry[1].addr[0];
  assign pair_done = !drain_split || drain_half;

  always_ff @(posedge clk) begin
    if (transfer) begin
      hold <= sum;
    end else if (drain_run && pair_done) begin
      for (int unsigned lane = 0; lane + 2 < NL; lane++) begin
        hold[lane] <= hold[lane+2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_run   <= 1'b0;
      drain_count <= '0;
      drain_half  <= 1'b0;
      final_pass  <= 1'b0;
    end else if (cancel) begin
      drain_run   <= 1'b0;
      drain_count <= '0;
      drain_half  <= 1'b0;
      final_pass  <= 1'b0;
    end else if (transfer) begin
      drain_run   <= 1'b1;
      drain_count <= '0;
      drain_half  <= 1'b0;
      final_pass  <= state == ST_DRAIN;
    end else if (drain_run) begin
      drain_half <= !pair_done;
      if (pair_done) begin
        drain_count <= drain_count + 1'b1;
      end
      if (drain_last) begin
        drain_run <= 1'b0;
      end
    end
  end

  // Stop after the last workspace word, because every later sum of the
  // accumulation is an energy or unused.
  assign drain_last = drain_run && pair_done
      && (32'(drain_count) == PAIRS - 1 || !drain_writes[1] || !drain_more);

  always_comb begin
    for (int unsigned port = 0; port < WS_PORTS; port++) begin
      drain_meta[port].row = drain_entry[port].row;
      drain_meta[port].addr = drain_entry[port].addr;
      drain_meta[port].diagonal = drain_diagonal[port];
    end
    drain_meta[0].write = drain_run && drain_writes[0] && !drain_half;
    drain_meta[1].write = drain_run && drain_writes[1] && (drain_half || !drain_split);
  end

  // Convert and write
  fp32_t [WS_PORTS-1:0] result_re;
  fp32_t [WS_PORTS-1:0] result_im;
  logic [WS_PORTS-1:0][POS_W-1:0] leading;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WS_PORTS-1:0][POS_W-1:0] leading_im;
  /* verilator lint_on UNUSEDSIGNAL */
  write_meta_t [CONVERT_LATENCY:1][WS_PORTS-1:0] write_meta;
  write_meta_t [WS_PORTS-1:0] write_out;
  logic [CONVERT_LATENCY:1] finish;

  for (genvar port = 0; port < WS_PORTS; port++) begin : g_port
    sdf_basis_convert u_convert_re (
        .clk    (clk),
        .value  (hold[port].re),
        .result (result_re[port]),
        .leading(leading[port])
    );

    sdf_basis_convert u_convert_im (
        .clk    (clk),
        .value  (hold[port].im),
        .result (result_im[port]),
        .leading(leading_im[port])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_meta <= '0;
      finish <= '0;
    end else if (cancel) begin
      write_meta <= '0;
      finish <= '0;
    end else begin
      write_meta[1] <= drain_meta;
      finish[1] <= drain_last && final_pass;
      for (int unsigned stage = 2; stage <= CONVERT_LATENCY; stage++) begin
        write_meta[stage] <= write_meta[stage-1];
        finish[stage] <= finish[stage-1];
      end
    end
  end

  assign write_out = write_meta[CONVERT_LATENCY];

  always_comb begin
    ws_req = '0;
    for (int unsigned port = 0; port < WS_PORTS; port++) begin
      ws_req[port].valid = write_out[port].write;
      ws_req[port].write = write_out[port].write;
      ws_req[port].addr = write_out[port].addr;
      ws_req[port].wdata.re = result_re[port];
      ws_req[port].wdata.im = result_im[port];
    end
  end

  // Record the leading one of every diagonal sum
  logic [MAX_BASIS_LIMIT-1:0][FLOOR_LOG2_W-1:0] diag_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_log2 <= '0;
    end else if (start.start && !running) begin
      diag_log2 <= '0;
    end else begin
      for (int unsigned port = 0; port < WS_PORTS; port++) begin
        if (write_out[port].write && write_out[port].diagonal) begin
          diag_log2[write_out[port].row] <= leading[port];
        end
      end
    end
  end

  // Sequence the passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass_request <= 1'b0;
      done <= '0;
      result <= '0;
    end else begin
      pass_request <= 1'b0;
      done <= '0;
      if (cancel) begin
        state <= ST_IDLE;
      end else begin
        unique case (state)
          ST_IDLE: begin
            if (start.start && settings_ok) begin
              pass_request <= 1'b1;
              state <= ST_STREAM;
            end else if (start.start) begin
              done.done <= 1'b1;
              done.outcome <= OUTCOME_BAD_SETTINGS;
              result <= '0;
            end
          end
          ST_STREAM: begin
            if (stream.valid && stream.last && !last_pass) begin
              pass_request <= 1'b1;
            end
            if (tag[0].last && last_pass) begin
              state <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (finish[CONVERT_LATENCY]) begin
              state <= ST_IDLE;
              done.done <= 1'b1;
              done.outcome <= OUTCOME_OK;
              result.x_energy <= x_energy;
              result.e_energy <= e_energy;
              result.diag_log2 <= diag_log2;
              result.peak_node <= peak_node;
            end
          end
          default: begin
            state <= ST_IDLE;
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // The first pass is requested in the clock after start, so its selects
  // must be filled before its first sample can reach the lanes.
  initial begin
    assert (NL % 2 == 0 && PAIRS <= TAG_PRE && WS_PORTS == 2)
    else $error("sdf_basis_accum: lane count not supported");
  end

  assert property (@(posedge clk) disable iff (!rst_n) stream.valid |-> state == ST_STREAM)
  else $error("sdf_basis_accum: stream sample outside a pass");
  assert property (@(posedge clk) disable iff (!rst_n) tag[0].last |=> !tag[0].first)
  else $error("sdf_basis_accum: next pass began in the clock after the last sample");
  assert property (@(posedge clk) disable iff (!rst_n) tag[0].last |=> !tag[0].valid)
  else $error("sdf_basis_accum: sample after the last one of a pass");
  assert property (@(posedge clk) disable iff (!rst_n) tag[0].valid && !tag[0].last && !flush |=> tag[0].valid)
  else $error("sdf_basis_accum: gap in the stream");
  assert property (@(posedge clk) disable iff (!rst_n) select_load |-> !fill_run)
  else $error("sdf_basis_accum: selects loaded before the pass was filled");
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> !drain_run)
  else $error("sdf_basis_accum: pass ended before the previous one was written");
  assert property (@(posedge clk) disable iff (!rst_n) tag[TAG_ACC].first |-> !tag[TAG_ACC+1].last)
  else $error("sdf_basis_accum: accumulators cleared before the sums were held");
  assert property (@(posedge clk) disable iff (!rst_n) (ws_req[0].valid || ws_req[1].valid) |-> running)
  else $error("sdf_basis_accum: workspace write while not running");
  assert property (@(posedge clk) disable iff (!rst_n) ws_req[0].valid && ws_req[1].valid
      |-> ws_req[0].addr[0] != ws_req[1].addr[0])
  else $error("sdf_basis_accum: two workspace writes in one bank");
  assert property (@(posedge clk) disable iff (!rst_n) ws_req[0].valid && ws_req[1].valid
      |-> ws_req[0].addr < ws_req[1].addr)
  else $error("sdf_basis_accum: pair written out of order");
  assert property (@(posedge clk) disable iff (!rst_n) pass_request |-> running)
  else $error("sdf_basis_accum: pass request while not running");
  assert property (@(posedge clk) disable iff (!rst_n) start.start && !running && !settings_ok
      |=> !pass_request)
  else $error("sdf_basis_accum: pass request after a refused start");
  assert property (@(posedge clk) disable iff (!rst_n) start.start |-> !running)
  else $error("sdf_basis_accum: start while running");
  assert property (@(posedge clk) disable iff (!rst_n) done.done |=> !done.done)
  else $error("sdf_basis_accum: done held for two clocks");
`endif

endmodule
