// Alignment datapath

module sdf_align_datapath #(
    parameter type stream_t = sdf_pkg::aligned_t,
    localparam int unsigned LANES = sdf_pkg::ALIGN_LANES,
    localparam int unsigned ACC_W = sdf_pkg::ALIGN_ACC_W,
    localparam int unsigned INDEX_W = sdf_pkg::CAP_ADDR_W + 1,
    localparam int unsigned PHASE_W = $clog2(sdf_pkg::ALIGN_PHASES)
) (
    input logic clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush,
    input logic restart,
    input logic envelope,
    input logic lags,
    input logic fraction,
    input logic serve,
    input logic pass,
    input logic correct,
    input logic [INDEX_W-1:0] line_count,
    input logic reader_ready,
    input sdf_pkg::iq_t reader_x,
    input sdf_pkg::iq_t reader_y,
    output logic pop,
    input logic lane_clear,
    output logic signed [LANES-1:0][ACC_W-1:0] sum_re,
    output logic signed [LANES-1:0][ACC_W-1:0] sum_im,
    output logic pass_end,
    output logic [ACC_W-1:0] x_energy,
    output logic [ACC_W-1:0] y_energy,
    input logic [PHASE_W-1:0] phase,
    input logic signed [sdf_pkg::INV_GAIN_W-1:0] inv_gain_i,
    input logic signed [sdf_pkg::INV_GAIN_W-1:0] inv_gain_q,
    input logic [sdf_pkg::INV_GAIN_SHIFT_W-1:0] inv_gain_shift,
    input logic pass_request,
    output logic primed,
    output stream_t stream
);

  import sdf_pkg::*;

  localparam int unsigned PHASES = ALIGN_PHASES;
  localparam int unsigned TAPS = ALIGN_TAPS;
  localparam int unsigned LINE = LANES;
  localparam int unsigned YF_W = SAMPLE_W + 1;
  localparam int unsigned SQUARE_W = 2 * YF_W + 1;

  // Pipeline depths, in clocks
  localparam int unsigned INTERP_LATENCY = 3;
  localparam int unsigned ERROR_LATENCY = 6;
  localparam int unsigned LANE_LATENCY = 4;

  // Samples that fill the lines ahead of the first usable one
  localparam int unsigned FRACTION_FILL = TAPS - 1;
  localparam int unsigned INTEGER_FILL = LINE - 1;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic valid;
    logic fill_integer;
    logic fill_fraction;
    logic first;
    logic last;
  } tag_t;

  // Smooth the amplitudes in an envelope pass
  logic envelope_valid;
  iq_t  envelope_x;
  iq_t  envelope_y;

  sdf_align_envelope u_envelope (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush || restart),
      .valid_in (pop && envelope),
      .x_in     (reader_x),
      .y_in     (reader_y),
      .valid_out(envelope_valid),
      .x_out    (envelope_x),
      .y_out    (envelope_y)
  );

  // Take one sample pair per clock and mark its place in the period
  logic advance;
  logic feed_ready;
  iq_t feed_x;
  iq_t feed_y;
  index_t position;
  tag_t source_tag;
  iq_t source_x;
  iq_t source_y;

  assign pop = advance && reader_ready;
  assign feed_ready = envelope ? envelope_valid : reader_ready;
  assign feed_x = envelope ? envelope_x : reader_x;
  assign feed_y = envelope ? envelope_y : reader_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position   <= '0;
      source_tag <= '0;
    end else if (flush || restart) begin
      position   <= '0;
      source_tag <= '0;
    end else if (advance) begin
      source_tag.valid <= feed_ready;
      source_tag.fill_integer <= 32'(position) >= INTEGER_FILL;
      source_tag.fill_fraction <= 32'(position) >= FRACTION_FILL;
      source_tag.first <= 32'(position) == FRACTION_FILL;
      source_tag.last <= position == line_count - 1'b1;
      if (feed_ready) begin
        position <= (position == line_count - 1'b1) ? '0 : position + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      source_x <= feed_x;
      source_y <= feed_y;
    end
  end

  // Shift the sample lines, newest sample at index 0
  iq_t [LINE-1:0] x_line;
  iq_t [LINE-1:0] y_line;
  tag_t line_tag;

  always_ff @(posedge clk) begin
    if (advance && source_tag.valid) begin
      x_line <= {x_line[LINE-2:0], source_x};
      y_line <= {y_line[LINE-2:0], source_y};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_tag <= '0;
    end else if (flush) begin
      line_tag <= '0;
    end else if (advance) begin
      line_tag <= source_tag;
    end
  end

  // Interpolate eight phases around the integer lag
  logic signed [PHASES-1:0][YF_W-1:0] yf_i;
  logic signed [PHASES-1:0][YF_W-1:0] yf_q;
  iq_t [INTERP_LATENCY-1:0] x_interp;
  tag_t [INTERP_LATENCY-1:0] interp_tag;
  iq_t x_fraction;
  tag_t fraction_tag;

  sdf_align_interp u_interp (
      .clk    (clk),
      .advance(advance),
      .taps   (y_line[TAPS-1:0]),
      .yf_i   (yf_i),
      .yf_q   (yf_q)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      x_interp <= {x_interp[INTERP_LATENCY-2:0], x_line[FRACTION_FILL]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_tag <= '0;
    end else if (flush) begin
      interp_tag <= '0;
    end else if (advance) begin
      interp_tag <= {interp_tag[INTERP_LATENCY-2:0], line_tag};
    end
  end

  assign x_fraction   = x_interp[INTERP_LATENCY-1];
  assign fraction_tag = interp_tag[INTERP_LATENCY-1];

  // Feed the correlation lanes, lags from the line or phases from the interpolator
  iq_t lane_a;
  logic signed [LANES-1:0][YF_W-1:0] lane_b_i;
  logic signed [LANES-1:0][YF_W-1:0] lane_b_q;
  logic lane_add;
  logic lane_last;

  always_ff @(posedge clk) begin
    if (lags) begin
      lane_a <= x_line[INTEGER_FILL];
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_b_i[l] <= YF_W'(y_line[LINE-1-l].i);
        lane_b_q[l] <= YF_W'(y_line[LINE-1-l].q);
      end
    end else begin
      lane_a <= x_fraction;
      for (int unsigned l = 0; l < LANES; l++) begin
        lane_b_i[l] <= (l < PHASES) ? yf_i[l%PHASES] : '0;
        lane_b_q[l] <= (l < PHASES) ? yf_q[l%PHASES] : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_add  <= 1'b0;
      lane_last <= 1'b0;
    end else if (flush) begin
      lane_add  <= 1'b0;
      lane_last <= 1'b0;
    end else if (pass && lags) begin
      lane_add  <= line_tag.valid && line_tag.fill_integer;
      lane_last <= line_tag.valid && line_tag.last;
    end else if (pass && fraction) begin
      lane_add  <= fraction_tag.valid && fraction_tag.fill_fraction;
      lane_last <= fraction_tag.valid && fraction_tag.last;
    end else begin
      lane_add  <= 1'b0;
      lane_last <= 1'b0;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    sdf_align_lane #(
        .B_W(YF_W)
    ) u_lane (
        .clk   (clk),
        .rst_n (rst_n),
        .flush (flush),
        .clear (lane_clear),
        .add   (lane_add),
        .a     (lane_a),
        .b_i   (lane_b_i[l]),
        .b_q   (lane_b_q[l]),
        .sum_re(sum_re[l]),
        .sum_im(sum_im[l])
    );
  end

  // Sum the window energies of x and y(n + D*)
  logic [1:0][SQUARE_W-1:0] x_square;
  logic [1:0][SQUARE_W-1:0] y_square;
  logic [ACC_W-1:0] x_power;
  logic [ACC_W-1:0] y_power;
  logic [1:0] energy_add;
  logic [ACC_W-1:0] x_energy_sum;
  logic [ACC_W-1:0] y_energy_sum;

  always_ff @(posedge clk) begin
    x_square[0] <= SQUARE_W'(lane_a.i * lane_a.i);
    x_square[1] <= SQUARE_W'(lane_a.q * lane_a.q);
    y_square[0] <= SQUARE_W'($signed(lane_b_i[PHASES/2]) * $signed(lane_b_i[PHASES/2]));
    y_square[1] <= SQUARE_W'($signed(lane_b_q[PHASES/2]) * $signed(lane_b_q[PHASES/2]));
  end

  always_ff @(posedge clk) begin
    x_power <= ACC_W'(x_square[0]) + ACC_W'(x_square[1]);
    y_power <= ACC_W'(y_square[0]) + ACC_W'(y_square[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_add <= '0;
    end else if (flush) begin
      energy_add <= '0;
    end else begin
      energy_add <= {energy_add[0], lane_add && fraction};
    end
  end

  sdf_mac_energy #(
      .ACC_W(ACC_W)
  ) u_x_energy (
      .clk   (clk),
      .clear (lane_clear),
      .add   (energy_add[1]),
      .power (x_power),
      .energy(x_energy_sum)
  );

  sdf_mac_energy #(
      .ACC_W(ACC_W)
  ) u_y_energy (
      .clk   (clk),
      .clear (lane_clear),
      .add   (energy_add[1]),
      .power (y_power),
      .energy(y_energy_sum)
  );

  // Mark the clock in which the sums of a pass are complete
  logic [LANE_LATENCY-1:0] last_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pipe <= '0;
    end else if (flush) begin
      last_pipe <= '0;
    end else begin
      last_pipe <= {last_pipe[LANE_LATENCY-2:0], lane_last};
    end
  end

  assign pass_end = last_pipe[LANE_LATENCY-1];

  // Keep the energies of the fractional pass
  always_ff @(posedge clk) begin
    if (pass_end && fraction) begin
      x_energy <= x_energy_sum;
      y_energy <= y_energy_sum;
    end
  end

  // Correct the observation and subtract it from the reference
  iq_t error_x;
  error_iq_t error_e;
  tag_t [ERROR_LATENCY-1:0] error_tag;
  // The fill marks are not read after the error stage
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  sdf_align_error u_error (
      .clk       (clk),
      .advance   (advance),
      .phase     (phase),
      .inv_gain_i(inv_gain_i),
      .inv_gain_q(inv_gain_q),
      .shift     (inv_gain_shift),
      .x         (x_fraction),
      .yf_i      (yf_i),
      .yf_q      (yf_q),
      .x_out     (error_x),
      .e         (error_e)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_tag <= '0;
    end else if (flush) begin
      error_tag <= '0;
    end else if (advance) begin
      error_tag[0] <= '0;
      if (correct) begin
        error_tag[0] <= fraction_tag;
        error_tag[0].valid <= fraction_tag.valid && fraction_tag.fill_fraction;
      end
      for (int unsigned stage = 1; stage < ERROR_LATENCY; stage++) begin
        error_tag[stage] <= error_tag[stage-1];
      end
    end
  end

  assign out_tag = error_tag[ERROR_LATENCY-1];

  // Hold the first sample of a pass until the accumulator asks for it
  logic pending;
  logic streaming;
  logic emit;

  assign emit = out_tag.valid && (streaming || (out_tag.first && pending));
  assign advance = !out_tag.valid || emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      streaming <= 1'b0;
    end else if (flush) begin
      pending   <= 1'b0;
      streaming <= 1'b0;
    end else begin
      if (pass_request) begin
        pending <= 1'b1;
      end else if (emit && out_tag.first) begin
        pending <= 1'b0;
      end
      if (emit) begin
        streaming <= !out_tag.last;
      end
    end
  end

  always_comb begin
    stream = '0;
    stream.valid = emit;
    stream.first = emit && out_tag.first;
    stream.last = emit && out_tag.last;
    stream.x = error_x;
    stream.e = error_e;
  end

  assign primed = out_tag.valid && out_tag.first;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) pass_request |-> !pending && !streaming)
  else $error("sdf_align_datapath: pass request during a pass");
  assert property (@(posedge clk) disable iff (!rst_n) !serve |-> advance)
  else $error("sdf_align_datapath: pipeline held during a search pass");
`endif

endmodule
