// Scheduler bound proof harness

module sdf_obs_sched_formal (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    decide,
    input logic [sdf_pkg::MAX_BRANCHES-1:0]                        request,
    input logic [sdf_pkg::MAX_BRANCHES-1:0][sdf_pkg::WEIGHT_W-1:0] weight,
    input logic [     sdf_pkg::BOUND_W-1:0]                        bound
);

  import sdf_pkg::*;

  localparam int unsigned LATENCY = 3;
  localparam int unsigned COUNT_W = $clog2(MAX_BRANCHES + 1);

  typedef logic [BOUND_W-1:0] bound_t;

  sched_req_t req;
  sched_rsp_t rsp;
  logic [LATENCY-1:0] decide_delay;
  logic [LATENCY-1:0][MAX_BRANCHES-1:0] request_delay;
  bound_t [LATENCY-1:0] bound_delay;
  bound_t bound_effective;
  bound_t bound_last;
  bound_t bound_answered;
  logic [COUNT_W-1:0] request_count;
  logic [MAX_BRANCHES-1:0][BOUND_W-1:0] wait_count;
  logic [MAX_BRANCHES-1:0] request_answered;
  logic started = 1'b0;
  logic [MAX_BRANCHES-1:0][COUNT_W-1:0] older_count;

  assign req.decide  = decide;
  assign req.request = request;

  sdf_obs_sched #(
      .CFG(CFG_DEFAULT)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .weight(weight),
      .bound (bound),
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

  // Raise the bound at will, never lower it, and keep the requests within it
  assign bound_effective = bound == '0 ? bound_t'(1) : bound;

  always_comb begin
    request_count = '0;
    for (int i = 0; i < MAX_BRANCHES; i++) request_count += COUNT_W'(request[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_last <= '0;
    end else if (decide) begin
      bound_last <= bound_effective;
    end
  end

  always_comb begin
    if (rst_n && decide) begin
      assume (bound_effective >= bound_last);
      assume (32'(request_count) <= 32'(bound_effective));
    end
  end

  // Follow each decide to its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_delay  <= '0;
      request_delay <= '0;
      bound_delay   <= '0;
    end else begin
      decide_delay  <= {decide_delay[LATENCY-2:0], decide};
      request_delay <= {request_delay[LATENCY-2:0], request};
      bound_delay   <= {bound_delay[LATENCY-2:0], bound_effective};
    end
  end

  assign request_answered = request_delay[LATENCY-1];
  assign bound_answered   = bound_delay[LATENCY-1];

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
        if (rsp.valid && request_answered[i] && 32'(wait_count[i]) + 1 >= 32'(bound_answered)) begin
          assert (rsp.grant && 32'(rsp.branch) == i);
        end
      end
    end
  end

  // Count the active branches at least as old as each
  always_comb begin
    for (int i = 0; i < MAX_BRANCHES; i++) begin
      older_count[i] = '0;
      for (int j = 0; j < MAX_BRANCHES; j++) begin
        if (dut.active[j] && dut.age[j] >= dut.age[i]) older_count[i] += COUNT_W'(1);
      end
    end
  end

  // Check the lemmas that make the checks inductive
  // An active branch's age plus the count of branches at least as old stays within the
  // last bound, so the oldest branch becomes tight before it is overdue. Only an active
  // branch has an age, and the wait counts equal the ages outside the answer clock.
  always_comb begin
    if (rst_n && started) begin
      for (int i = 0; i < MAX_BRANCHES; i++) begin
        if (dut.active[i]) assert (32'(dut.age[i]) + 32'(older_count[i]) <= 32'(bound_last));
        if (dut.age[i] != '0) assert (dut.active[i]);
        if (!decide_delay[LATENCY-1]) assert (wait_count[i] == dut.age[i]);
      end
    end
  end

endmodule
