// Accumulator test harness

module sdf_basis_accum_tb #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NT  = sdf_pkg::DPD_TERMS
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  sdf_pkg::eng_start_t                           start,
    output sdf_pkg::eng_done_t                            done,
    input  sdf_pkg::eng_cfg_t                             settings,
    input  sdf_pkg::dpd_term_cfg_t [NT-1:0]               term_cfg,
    output sdf_pkg::accum_result_t                        result,
    input  logic                                          load_valid,
    input  logic                   [sdf_pkg::CAP_ADDR_W:0] load_addr,
    input  sdf_pkg::iq_t                                  load_x,
    input  sdf_pkg::error_iq_t                            load_e,
    input  logic                   [sdf_pkg::CAP_ADDR_W:0] stream_length,
    input  logic                   [                 4:0] stream_delay,
    input  logic                   [ sdf_pkg::WS_ADDR_W-1:0] peek_addr,
    output sdf_pkg::cfp32_t                               peek_data,
    output logic                   [                15:0] write_count,
    output logic                   [                 7:0] pass_count
);

  import sdf_pkg::*;

  localparam int unsigned SAMPLES = MAX_CAPTURE_LIMIT;

  logic pass_request;
  aligned_t stream;
  ws_req_t [WS_BANKS-1:0] ws_req;
  ws_rsp_t ws_rsp;

  sdf_basis_accum #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .done        (done),
      .settings    (settings),
      .term_cfg    (term_cfg),
      .pass_request(pass_request),
      .stream      (stream),
      .ws_req      (ws_req),
      .ws_rsp      (ws_rsp),
      .result      (result)
  );

  // Aligned samples, loaded by the test
  iq_t x_memory[SAMPLES];
  error_iq_t e_memory[SAMPLES];

  always_ff @(posedge clk) begin
    if (load_valid) begin
      x_memory[load_addr] <= load_x;
      e_memory[load_addr] <= load_e;
    end
  end

  // Stream every sample in order, the first one stream_delay clocks after the request
  logic [4:0] wait_count;
  logic waiting;
  logic streaming;
  logic [CAP_ADDR_W:0] index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      streaming <= 1'b0;
      wait_count <= '0;
      index <= '0;
      pass_count <= '0;
    end else if (start.cancel) begin
      waiting <= 1'b0;
      streaming <= 1'b0;
    end else if (start.start) begin
      pass_count <= '0;
    end else if (pass_request) begin
      waiting <= stream_delay > 5'd1;
      streaming <= stream_delay <= 5'd1;
      wait_count <= 5'd1;
      index <= '0;
      pass_count <= pass_count + 1'b1;
    end else if (waiting) begin
      if (wait_count == stream_delay - 1'b1) begin
        waiting <= 1'b0;
        streaming <= 1'b1;
      end else begin
        wait_count <= wait_count + 1'b1;
      end
    end else if (streaming) begin
      index <= index + 1'b1;
      if (index == stream_length - 1'b1) begin
        streaming <= 1'b0;
      end
    end
  end

  always_comb begin
    stream = '0;
    stream.valid = streaming;
    stream.first = streaming && index == '0;
    stream.last = streaming && index == stream_length - 1'b1;
    if (streaming) begin
      stream.x = x_memory[index];
      stream.e = e_memory[index];
    end
  end

  // Workspace
  cfp32_t workspace[WS_DEPTH];

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < WS_BANKS; port++) begin
      if (ws_req[port].valid && ws_req[port].write) begin
        workspace[ws_req[port].addr] <= ws_req[port].wdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
    end else if (start.start) begin
      write_count <= '0;
    end else begin
      write_count <= write_count + 16'(ws_req[0].valid && ws_req[0].write)
          + 16'(ws_req[1].valid && ws_req[1].write);
    end
  end

  assign ws_rsp = '0;
  assign peek_data = workspace[peek_addr];

endmodule
