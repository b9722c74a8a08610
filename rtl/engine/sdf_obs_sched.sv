// Observation scheduler

module sdf_obs_sched #(
    parameter  sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    parameter  type           req_t = sdf_pkg::sched_req_t,
    parameter  type           rsp_t = sdf_pkg::sched_rsp_t,
    localparam int unsigned   NB    = CFG.num_branches
) (
    input  logic                                                    clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // A build with fewer branches leaves the upper weights unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [sdf_pkg::MAX_BRANCHES-1:0][sdf_pkg::WEIGHT_W-1:0] weight,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     sdf_pkg::BOUND_W-1:0]                        bound,
    input  req_t                                                    req,
    output rsp_t                                                    rsp
);

  import sdf_pkg::*;

  localparam int unsigned AGE_W = BOUND_W;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned RAISED_W = CREDIT_W + 1;
  localparam int unsigned VALUE_W = CREDIT_W + 2;
  localparam int unsigned TOTAL_W = WEIGHT_W + $clog2(MAX_BRANCHES);
  localparam int unsigned RANK_W = $clog2(MAX_BRANCHES + 1);
  localparam int unsigned SLACK_W = AGE_W + 1;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic signed [VALUE_W-1:0] REBASE_LIMIT = VALUE_W'(64);
  localparam logic signed [VALUE_W-1:0] REBASE_STEP = VALUE_W'(64);
  localparam logic signed [VALUE_W-1:0] CREDIT_FLOOR = -VALUE_W'(128);

  typedef logic [AGE_W-1:0] age_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [RAISED_W-1:0] raised_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [RANK_W-1:0] rank_t;

  // Branch state
  age_t [NB-1:0] age;
  credit_t [NB-1:0] credit;
  logic [NB-1:0] active;

  // Input stage
  logic decide_in;
  logic [NB-1:0] request_in;
  logic [NB-1:0][WEIGHT_W-1:0] weight_in;
  age_t bound_in;

  // Ranking stage
  logic decide_rank;
  logic [NB-1:0] request_rank;
  age_t [NB-1:0] age_rank;
  raised_t [NB-1:0] raised_rank;
  value_t [NB-1:0] charged_rank;
  logic [NB-1:0] eligible_rank;
  logic [NB-1:0] deadline_pick_rank;
  logic override_rank;
  age_t bound_rank;

  // Ranking logic
  age_t [NB-1:0] age_effective;
  credit_t [NB-1:0] credit_effective;
  raised_t [NB-1:0] raised;
  total_t total;
  rank_t [NB-1:0] rank;
  logic [NB-1:0] tight;
  logic [NB-1:0] deadline_pick;
  logic [NB-1:0] eligible;
  logic keep_credit;

  // Grant logic
  logic [NB-1:0] round_robin_pick;
  logic [NB-1:0] grant;
  value_t [NB-1:0] value;
  logic [NB-1:0] rebase_flag;
  logic [BRANCH_INDEX_W-1:0] grant_branch;

  // Register the decision inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_in  <= 1'b0;
      request_in <= '0;
      weight_in  <= '0;
      bound_in   <= '0;
    end else begin
      decide_in <= req.decide;
      if (req.decide) begin
        request_in <= req.request[NB-1:0];
        weight_in  <= weight[NB-1:0];
        bound_in   <= bound == '0 ? age_t'(1) : age_t'(bound);
      end
    end
  end

  // Restart the credits when the request set changes
  assign keep_credit = request_in == active;

  // Take the effective state, raise the credits and sum the weights
  always_comb begin
    total = '0;
    for (int i = 0; i < NB; i++) begin
      age_effective[i] = request_in[i] && active[i] ? age[i] : '0;
      credit_effective[i] = keep_credit ? credit[i] : '0;
      raised[i] = RAISED_W'(credit_effective[i]) + RAISED_W'(weight_in[i]);
      eligible[i] = request_in[i] && weight_in[i] != '0;
      if (request_in[i]) total += total_t'(weight_in[i]);
    end
  end

  // Check the deadlines and find the earliest
  always_comb begin
    for (int i = 0; i < NB; i++) begin
      rank[i] = '0;
      deadline_pick[i] = request_in[i];
      for (int j = 0; j < NB; j++) begin
        if (request_in[j] && age_effective[j] >= age_effective[i]) rank[i] += rank_t'(1);
        if (j < i && request_in[j] && age_effective[j] >= age_effective[i]) deadline_pick[i] = 1'b0;
        if (j > i && request_in[j] && age_effective[j] > age_effective[i]) deadline_pick[i] = 1'b0;
      end
      tight[i] = request_in[i] && SLACK_W'(age_effective[i]) + SLACK_W'(rank[i]) >= SLACK_W'(bound_in);
    end
  end

  // Register the ranking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_rank <= 1'b0;
      request_rank <= '0;
      age_rank <= '0;
      raised_rank <= '0;
      charged_rank <= '0;
      eligible_rank <= '0;
      deadline_pick_rank <= '0;
      override_rank <= 1'b0;
      bound_rank <= '0;
    end else begin
      decide_rank <= decide_in;
      if (decide_in) begin
        request_rank <= request_in;
        age_rank <= age_effective;
        raised_rank <= raised;
        for (int i = 0; i < NB; i++) begin
          charged_rank[i] <= VALUE_W'(raised[i]) - VALUE_W'(total);
        end
        eligible_rank <= eligible;
        deadline_pick_rank <= deadline_pick;
        override_rank <= tight != '0 || eligible == '0;
        bound_rank <= bound_in;
      end
    end
  end

  // Pick the largest raised credit, lowest index on a tie
  always_comb begin
    for (int i = 0; i < NB; i++) begin
      round_robin_pick[i] = eligible_rank[i];
      for (int j = 0; j < NB; j++) begin
        if (j < i && eligible_rank[j] && raised_rank[j] >= raised_rank[i])
          round_robin_pick[i] = 1'b0;
        if (j > i && eligible_rank[j] && raised_rank[j] > raised_rank[i])
          round_robin_pick[i] = 1'b0;
      end
    end
  end

  // Let the deadlines override the round-robin
  assign grant = override_rank ? deadline_pick_rank : round_robin_pick;

  // Charge the grant and find whether the credits need rebasing
  always_comb begin
    for (int i = 0; i < NB; i++) begin
      value[i] = grant[i] ? charged_rank[i] : VALUE_W'(raised_rank[i]);
      rebase_flag[i] = request_rank[i] && value[i] >= REBASE_LIMIT;
    end
  end

  // Encode the grant
  always_comb begin
    grant_branch = '0;
    for (int i = 0; i < NB; i++) begin
      if (grant[i]) grant_branch = BRANCH_INDEX_W'(i);
    end
  end

  // Update the branch state and answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      credit <= '0;
      active <= '0;
      rsp <= '0;
    end else begin
      rsp <= '0;
      if (decide_rank) begin
        active <= request_rank;
        rsp.valid <= 1'b1;
        rsp.grant <= grant != '0;
        rsp.branch <= grant_branch;
        for (int i = 0; i < NB; i++) begin
          value_t rebased;
          rebased = rebase_flag != '0 ? value[i] - REBASE_STEP : value[i];
          if (!request_rank[i]) begin
            age[i] <= '0;
            credit[i] <= '0;
          end else begin
            age[i] <= grant[i] ? '0 : age_rank[i] == AGE_MAX ? AGE_MAX : age_rank[i] + age_t'(1);
            credit[i] <= rebased < CREDIT_FLOOR ? CREDIT_W'(CREDIT_FLOOR) : CREDIT_W'(rebased);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic guarantee_armed;
  logic [RANK_W-1:0] request_count;
  age_t bound_previous;

  assign request_count = rank_t'($countones(request_rank));

  // Disarm the wait check after a crowded decision or a lowered bound, which
  // can leave a branch overdue, and arm it again once nothing requests.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guarantee_armed <= 1'b1;
      bound_previous  <= '0;
    end else if (decide_rank) begin
      bound_previous <= bound_rank;
      if (request_rank == '0) guarantee_armed <= 1'b1;
      else if (32'(request_count) > 32'(bound_rank) || bound_rank < bound_previous)
        guarantee_armed <= 1'b0;
    end
  end

  initial begin
    assert (NB >= 1 && NB <= MAX_BRANCHES)
    else $error("sdf_obs_sched: branch count out of range");
  end

  // Check from the clock after a sampled reset until the next one, because the clock can run
  // before reset has acted, with random state. Each check starts at a reset, so no register
  // needs a start value.
  property after_reset(check);
    @(posedge clk) !rst_n |=> (check until !rst_n);
  endproperty

  assert property (after_reset(req.decide -> !decide_in))
  else $error("sdf_obs_sched: decide in the clock after a decide");
  assert property (after_reset(decide_rank -> $onehot0(grant)))
  else $error("sdf_obs_sched: more than one grant in a decision");
  assert property (after_reset(decide_rank -> (grant & ~request_rank) == '0))
  else $error("sdf_obs_sched: grant to a branch that does not request");
  assert property (after_reset(decide_rank && request_rank != '0 -> grant != '0))
  else $error("sdf_obs_sched: requesting branches and no grant");
  for (genvar i = 0; i < NB; i++) begin : g_wait_check
    assert property (after_reset(
        decide_rank && guarantee_armed && bound_rank >= bound_previous && request_rank[i] ->
        age_rank[i] < bound_rank
    ))
    else $error("sdf_obs_sched: branch %0d waited past the bound", i);
  end
`endif

endmodule
