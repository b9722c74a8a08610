// Scheduler bound proof harness

module sdf_obs_sched_formal (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    decide,
    input logic [sdf_pkg::MAX_BRANCHES-1:0]                        request,
    input logic [sdf_pkg::MAX_BRANCHES-1:0][sdf_pkg::WEIGHT_W-1:0] weight
);

  import sdf_pkg::*;

  localparam int unsigned BOUND = 4;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned LATENCY = 3;

  sched_req_t req;
  sched_rsp_t rsp;
  logic [LATENCY-1:0] decide_delay;
  logic [LATENCY-1:0][MAX_BRANCHES-1:0] request_delay;
  logic [MAX_BRANCHES-1:0][WAIT_W-1:0] wait_count;
  logic [MAX_BRANCHES-1:0] request_answered;
  logic started = 1'b0;

  assign req.decide  = decide;
  assign req.request = request;

  sdf_obs_sched #(
      .CFG(CFG_DEFAULT)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(weight),
      .bound (BOUND_W'(BOUND)),
      .req   (req),
      .rsp   (rsp)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep decides two clocks apart
  always_comb begin
    if (rst_n && decide_delay[0]) assume (!decide);
  end

  // Follow each decide to its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_delay  <= '0;
      request_delay <= '0;
    end else begin
      decide_delay  <= {decide_delay[LATENCY-2:0], decide};
      request_delay <= {request_delay[LATENCY-2:0], request};
    end
  end

  assign request_answered = request_delay[LATENCY-1];

  // Count the decisions each branch waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (rsp.valid) begin
      for (int i = 0; i < MAX_BRANCHES; i++) begin
        if (!request_answered[i] || (rsp.grant && 32'(rsp.branch) == i)) wait_count[i] <= '0;
        else if (wait_count[i] != '1) wait_count[i] <= wait_count[i] + 1'b1;
      end
    end
  end

  // Check every answer
  always_comb begin
    if (rst_n && started) begin
      assert (rsp.valid == decide_delay[LATENCY-1]);
      if (rsp.valid && rsp.grant) assert (request_answered[rsp.branch]);
      if (rsp.valid && request_answered != '0) assert (rsp.grant);
      for (int i = 0; i < MAX_BRANCHES; i++) begin
        if (rsp.valid && request_answered[i] && 32'(wait_count[i]) >= BOUND - 1) begin
          assert (rsp.grant && 32'(rsp.branch) == i);
        end
      end
    end
  end

endmodule
