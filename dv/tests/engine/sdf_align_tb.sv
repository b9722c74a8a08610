// Alignment test harness

module sdf_align_tb #(
    parameter  sdf_pkg::cfg_t CFG     = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   INDEX_W = sdf_pkg::CAP_ADDR_W + 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  sdf_pkg::eng_start_t                  start,
    output sdf_pkg::eng_done_t                   done,
    input  sdf_pkg::eng_cfg_t                    settings,
    output sdf_pkg::align_result_t               result,
    input  logic                                 load_valid,
    input  logic                                 load_buffer,
    input  logic                   [INDEX_W-1:0] load_addr,
    input  sdf_pkg::iq_t                         load_ref,
    input  sdf_pkg::iq_t                         load_obs,
    input  logic                                 go,
    input  logic                   [        3:0] passes,
    input  logic                   [        4:0] request_gap,
    input  logic                   [INDEX_W-1:0] peek_addr,
    output sdf_pkg::iq_t                         peek_x,
    output sdf_pkg::error_iq_t                   peek_e,
    output logic                   [        3:0] passes_done,
    output logic                   [INDEX_W-1:0] samples,
    output logic                   [        7:0] longest_wait,
    output logic                   [       15:0] mismatches,
    output logic                   [       15:0] gaps,
    output logic                   [       15:0] reads,
    output logic                   [       15:0] wrong_buffer
);

  import sdf_pkg::*;

  localparam int unsigned SAMPLES = MAX_CAPTURE_LIMIT;

  cap_rd_req_t cap_req;
  cap_rd_rsp_t cap_rsp;
  logic pass_request;
  aligned_t stream;

  sdf_align #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .settings    (settings),
      .done        (done),
      .cap_req     (cap_req),
      .cap_rsp     (cap_rsp),
      .pass_request(pass_request),
      .stream      (stream),
      .result      (result)
  );

  // Capture buffers, loaded by the test one sample at a time
  iq_t ref_memory[2][SAMPLES];
  iq_t obs_memory[2][SAMPLES];

  always_ff @(posedge clk) begin
    if (load_valid) begin
      ref_memory[load_buffer][load_addr] <= load_ref;
      obs_memory[load_buffer][load_addr] <= load_obs;
    end
  end

  // Answer every read two clocks later
  cap_rd_rsp_t [1:0] answer;
  logic expected_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer <= '0;
      reads <= '0;
      wrong_buffer <= '0;
      expected_buffer <= 1'b0;
    end else begin
      answer[0] <= '0;
      if (cap_req.valid) begin
        answer[0].valid <= 1'b1;
        for (int unsigned s = 0; s < SAMPLES_PER_CLK; s++) begin
          answer[0].ref_word[s] <= ref_memory[cap_req.buffer][2*cap_req.ref_addr+s];
          answer[0].obs_word[s] <= obs_memory[cap_req.buffer][2*cap_req.obs_addr+s];
        end
        reads <= reads + 1'b1;
        if (cap_req.buffer != expected_buffer) begin
          wrong_buffer <= wrong_buffer + 1'b1;
        end
      end
      answer[1] <= answer[0];
      if (start.start) begin
        reads <= '0;
        wrong_buffer <= '0;
        expected_buffer <= start.buffer;
      end
    end
  end

  assign cap_rsp = answer[1];

  // Play the accumulator: request a pass, take it, request the next
  typedef enum logic [1:0] {
    PLAY_IDLE,
    PLAY_GAP,
    PLAY_WAIT,
    PLAY_TAKE
  } play_e;

  play_e play;
  logic [4:0] gap_count;
  logic [7:0] wait_count;
  iq_t x_record[SAMPLES];
  error_iq_t e_record[SAMPLES];
  logic [INDEX_W-1:0] index;

  assign index = (play == PLAY_WAIT) ? '0 : samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play <= PLAY_IDLE;
      pass_request <= 1'b0;
      passes_done <= '0;
      samples <= '0;
      longest_wait <= '0;
      mismatches <= '0;
      gaps <= '0;
      gap_count <= '0;
      wait_count <= '0;
    end else if (start.start || start.cancel) begin
      play <= PLAY_IDLE;
      pass_request <= 1'b0;
    end else begin
      pass_request <= 1'b0;
      unique case (play)
        PLAY_IDLE: begin
          if (go) begin
            play <= PLAY_GAP;
            gap_count <= request_gap;
            passes_done <= '0;
            longest_wait <= '0;
            mismatches <= '0;
            gaps <= '0;
          end
        end
        PLAY_GAP: begin
          if (gap_count <= 5'd1) begin
            play <= PLAY_WAIT;
            pass_request <= 1'b1;
            wait_count <= '0;
          end else begin
            gap_count <= gap_count - 1'b1;
          end
        end
        PLAY_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (stream.valid) begin
            play <= PLAY_TAKE;
            samples <= '0;
            if (wait_count + 1'b1 > longest_wait) begin
              longest_wait <= wait_count + 1'b1;
            end
          end
        end
        default: begin
          if (!stream.valid) begin
            gaps <= gaps + 1'b1;
          end
        end
      endcase
      if (stream.valid && passes_done != '0
          && (x_record[index] != stream.x || e_record[index] != stream.e)) begin
        mismatches <= mismatches + 1'b1;
      end
      if (stream.valid) begin
        samples <= (play == PLAY_WAIT) ? INDEX_W'(1) : samples + 1'b1;
        if (stream.last) begin
          passes_done <= passes_done + 1'b1;
          if (passes_done + 1'b1 < passes) begin
            play <= PLAY_GAP;
            gap_count <= request_gap;
          end else begin
            play <= PLAY_IDLE;
          end
        end
      end
    end
  end

  // Record the first pass, which the later ones must repeat

  always_ff @(posedge clk) begin
    if (stream.valid && passes_done == '0) begin
      x_record[index] <= stream.x;
      e_record[index] <= stream.e;
    end
  end

  assign peek_x = x_record[peek_addr];
  assign peek_e = e_record[peek_addr];

endmodule
