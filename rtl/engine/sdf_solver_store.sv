// Solver coefficient store

module sdf_solver_store #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type host_req_t = sdf_pkg::mem_req_t,
    parameter type host_rsp_t = sdf_pkg::mem_rsp_t,
    localparam int unsigned NB = CFG.num_branches
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  host_req_t                                          host_req,
    output host_rsp_t                                          host_rsp,
    input  logic                 [                     NB-1:0] engine_own,
    input  logic                 [                     NB-1:0] swap,
    input  logic                 [                     NB-1:0] rollback,
    output sdf_pkg::coef_state_t [                     NB-1:0] coef_state,
    input  logic                                               claim,
    input  logic                                               access,
    input  logic                                               access_write,
    input  logic                 [   sdf_pkg::COEF_ADDR_W-1:0] access_addr,
    input  sdf_pkg::cfp32_t                                    access_wdata,
    output sdf_pkg::cfp32_t                                    access_rdata,
    input  logic                 [sdf_pkg::BRANCH_INDEX_W-1:0] event_branch,
    input  logic                                               clear_pending,
    input  logic                                               commit,
    input  logic                                               commit_half,
    input  sdf_pkg::fp32_t                                     commit_error,
    input  sdf_pkg::lut_index_t                                commit_fit,
    input  sdf_pkg::lut_held_t                                 commit_held,
    input  logic                                               op_rollback,
    output sdf_pkg::lut_index_t  [                     NB-1:0] fit_node,
    output sdf_pkg::lut_held_t   [                     NB-1:0] held_node
);

  import sdf_pkg::*;

  localparam int unsigned TERM_W = 6;
  localparam int unsigned HOST_ADDR_W = BRANCH_INDEX_W + 1 + TERM_W + 1;

  // Terms 62 and 63 of each half are the node words: the fit node, then
  // four held nodes a word, one a byte
  localparam logic [TERM_W-1:0] NODE_TERM = TERM_W'(62);
  localparam int unsigned HELD_PER_WORD = 4;
  localparam int unsigned HELD_WORDS = DPD_TERMS / HELD_PER_WORD;

  typedef logic [COEF_ADDR_W-1:0] coef_addr_t;

  function automatic coef_addr_t word_addr(logic [BRANCH_INDEX_W-1:0] branch, logic half,
                                           logic [TERM_W-1:0] term);
    return coef_addr_t'(branch) * coef_addr_t'(2 * MAX_BASIS_LIMIT) +
        (half ? coef_addr_t'(MAX_BASIS_LIMIT) : coef_addr_t'(0)) + coef_addr_t'(term);
  endfunction

  // Decode a host access
  logic [BRANCH_INDEX_W-1:0] host_branch;
  logic host_half;
  logic [TERM_W-1:0] host_term;
  logic host_part;
  logic host_error;
  logic host_pending;
  logic host_accept;
  logic host_write;
  logic host_current;
  logic host_node;
  logic [1:0] host_node_word;
  logic node_write;
  logic [MAX_BRANCHES-1:0] owned;

  always_comb begin
    owned = '0;
    owned[NB-1:0] = engine_own;
  end

  assign host_part = host_req.addr[0];
  assign host_term = host_req.addr[TERM_W:1];
  assign host_half = host_req.addr[TERM_W+1];
  assign host_branch = host_req.addr[HOST_ADDR_W-1-:BRANCH_INDEX_W];
  assign host_current = 32'(host_branch) < NB ? coef_state[host_branch].current_half : 1'b0;
  assign host_accept = host_req.valid && !host_pending && !claim;
  assign host_node = host_term[TERM_W-1:1] == NODE_TERM[TERM_W-1:1];
  assign host_node_word = {host_term[0], host_part};

  always_comb begin
    host_error = 1'b0;
    if (32'(host_branch) >= NB || (32'(host_term) >= CFG.max_basis && !host_node)) begin
      host_error = 1'b1;
    end else if (host_req.addr[MEM_ADDR_W-1:HOST_ADDR_W] != '0) begin
      host_error = 1'b1;
    end else if (host_req.write && (host_half || owned[host_branch])) begin
      host_error = 1'b1;
    end
  end

  assign host_write = host_accept && !host_error && host_req.write && !host_node;
  assign node_write = host_accept && !host_error && host_req.write && host_node;

  // Answer in the clock after acceptance
  logic answer_part;
  logic answer_error;
  logic answer_node;
  logic [DATA_W-1:0] node_rdata;
  logic [DATA_W-1:0] node_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending <= 1'b0;
      answer_error <= 1'b0;
      answer_part  <= 1'b0;
      answer_node  <= 1'b0;
      node_word    <= '0;
    end else begin
      host_pending <= host_accept;
      answer_error <= host_accept && host_error;
      if (host_accept) begin
        answer_part <= host_part;
        answer_node <= host_node;
        node_word   <= node_rdata;
      end
    end
  end

  // Real and imaginary parts in separate RAMs
  logic re_enable;
  logic im_enable;
  logic ram_write;
  coef_addr_t ram_addr;
  fp32_t re_wdata;
  fp32_t im_wdata;
  fp32_t re_rdata;
  fp32_t im_rdata;

  always_comb begin
    if (claim) begin
      re_enable = access;
      im_enable = access;
      ram_write = access_write;
      ram_addr  = access_addr;
      re_wdata  = access_wdata.re;
      im_wdata  = access_wdata.im;
    end else begin
      re_enable = host_accept && !host_error && !host_part && !host_node;
      im_enable = host_accept && !host_error && host_part && !host_node;
      ram_write = host_req.write;
      ram_addr  = word_addr(host_branch, host_half ^ host_current, host_term);
      re_wdata  = host_req.wdata;
      im_wdata  = host_req.wdata;
    end
  end

  sdf_ram_sp #(
      .T    (fp32_t),
      .DEPTH(COEF_WORDS)
  ) u_re (
      .clk  (clk),
      .en   (re_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(re_wdata),
      .rdata(re_rdata)
  );

  sdf_ram_sp #(
      .T    (fp32_t),
      .DEPTH(COEF_WORDS)
  ) u_im (
      .clk  (clk),
      .en   (im_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(im_wdata),
      .rdata(im_rdata)
  );

  assign host_rsp.ready = host_pending;
  assign host_rsp.error = answer_error;
  assign host_rsp.rdata = !host_pending || answer_error ? '0 :
      answer_node ? node_word : answer_part ? im_rdata : re_rdata;
  assign access_rdata = '{re: re_rdata, im: im_rdata};

  // Limit each held node of a written word to 64
  held_node_t [HELD_PER_WORD-1:0] written_held;

  always_comb begin
    for (int unsigned slot = 0; slot < HELD_PER_WORD; slot++) begin
      written_held[slot] = host_req.wdata[8*slot+:LUT_ADDR_W+1];
      if (written_held[slot] > held_node_t'(LUT_ENTRIES)) begin
        written_held[slot] = held_node_t'(LUT_ENTRIES);
      end
    end
  end

  typedef struct packed {
    lut_index_t [1:0] fit;
    lut_held_t [1:0]  held;
  } node_pair_t;

  node_pair_t [NB-1:0] branch_nodes;

  // Update the flags of each branch, operations first and strobes last
  for (genvar branch = 0; branch < NB; branch++) begin : g_branch
    coef_state_t state;
    coef_state_t next;
    logic selected;

    assign selected = event_branch == BRANCH_INDEX_W'(branch);

    always_comb begin
      next = state;
      if (selected && clear_pending) begin
        next.compare_pending = 1'b0;
      end
      // A commit into the current half follows a software build, which
      // swapped the bank without keeping a usable rollback copy
      if (selected && commit && commit_half == next.current_half) begin
        next.previous_valid  = 1'b0;
        next.compare_pending = 1'b0;
      end else if (selected && commit) begin
        next.current_half = commit_half;
        next.previous_valid = next.coef_valid;
        next.coef_valid = 1'b1;
        next.compare_pending = 1'b1;
        next.error_ref = commit_error;
      end
      if (selected && op_rollback) begin
        if (next.previous_valid) begin
          next.current_half = !next.current_half;
          next.previous_valid = 1'b0;
          next.compare_pending = 1'b0;
        end else begin
          next.coef_valid = 1'b0;
        end
      end
      if (host_write && host_branch == BRANCH_INDEX_W'(branch)) begin
        next.coef_valid = 1'b1;
        next.previous_valid = 1'b0;
        next.compare_pending = 1'b0;
      end
      if (rollback[branch]) begin
        if (next.previous_valid) begin
          next.current_half = !next.current_half;
          next.previous_valid = 1'b0;
          next.compare_pending = 1'b0;
        end else begin
          next.coef_valid = 1'b0;
        end
      end
      if (swap[branch]) begin
        next.coef_valid = 1'b0;
        next.previous_valid = 1'b0;
        next.compare_pending = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state <= '0;
      end else begin
        state <= next;
      end
    end

    assign coef_state[branch] = state;

    // Keep the fit node and held nodes of each half with its coefficients
    lut_index_t [1:0] fit;
    lut_held_t  [1:0] held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fit  <= '{default: '1};
        held <= {2{lut_held_t'({DPD_TERMS{held_node_t'(LUT_ENTRIES)}})}};
      end else begin
        if (selected && commit && commit_half != state.current_half) begin
          fit[commit_half]  <= commit_fit;
          held[commit_half] <= commit_held;
        end else if (selected && commit) begin
          held[commit_half] <= commit_held;
        end
        if (host_write && host_branch == BRANCH_INDEX_W'(branch)) begin
          fit[state.current_half]  <= '1;
          held[state.current_half] <= '{default: held_node_t'(LUT_ENTRIES)};
        end
        if (node_write && host_branch == BRANCH_INDEX_W'(branch) && host_node_word == '0) begin
          fit[state.current_half] <= host_req.wdata[LUT_ADDR_W-1:0];
        end
        for (int unsigned word = 1; word <= HELD_WORDS; word++) begin
          if (node_write && host_branch == BRANCH_INDEX_W'(branch) && 32'(host_node_word) == word) begin
            for (int unsigned slot = 0; slot < HELD_PER_WORD; slot++) begin
              held[state.current_half][(word-1)*HELD_PER_WORD+slot] <= written_held[slot];
            end
          end
        end
      end
    end

    assign fit_node[branch] = fit[state.current_half];
    assign held_node[branch] = held[state.current_half];
    assign branch_nodes[branch] = {fit, held};
  end

  // Read the node word of the half that a host access names
  lut_index_t read_fit;
  lut_held_t  read_held;

  always_comb begin
    read_fit  = '1;
    read_held = '{default: held_node_t'(LUT_ENTRIES)};
    if (32'(host_branch) < NB) begin
      read_fit  = branch_nodes[host_branch].fit[host_half^host_current];
      read_held = branch_nodes[host_branch].held[host_half^host_current];
    end
    node_rdata = '0;
    if (host_node_word == '0) begin
      node_rdata[LUT_ADDR_W-1:0] = read_fit;
    end else begin
      for (int unsigned slot = 0; slot < HELD_PER_WORD; slot++) begin
        node_rdata[8*slot+:LUT_ADDR_W+1] = read_held[(32'(host_node_word)-1)*HELD_PER_WORD+slot];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_req.valid)
  else $error("sdf_solver_store: host request held after its answer");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.valid && !host_rsp.ready |=> host_req.valid && $stable(
      host_req.addr
  ) && $stable(
      host_req.write
  ))
  else $error("sdf_solver_store: host request changed before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) !claim |-> !access)
  else $error("sdf_solver_store: store access without a claim");
  assert property (@(posedge clk) disable iff (!rst_n) (commit || op_rollback || clear_pending) |->
      32'(event_branch) < NB)
  else $error("sdf_solver_store: event for a branch outside the build");
`endif

endmodule
