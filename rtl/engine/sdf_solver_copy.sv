// Solver coefficient copies

module sdf_solver_copy #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // The capture fields of a start command belong to the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::eng_start_t                                      start,
    /* verilator lint_on UNUSEDSIGNAL */
    output sdf_pkg::eng_done_t                                       done,
    input  logic                       [ sdf_pkg::BASIS_COUNT_W-1:0] basis_count,
    input  sdf_pkg::coef_state_t       [                     NB-1:0] coef_state,
    input  logic                                                     solve_ok,
    input  logic                       [sdf_pkg::BRANCH_INDEX_W-1:0] solve_branch,
    input  sdf_pkg::fp32_t                                           solve_error,
    output logic                                                     busy,
    output sdf_solver_pkg::vector_op_t                               op,
    input  sdf_pkg::cfp32_t                                          ws_rdata,
    input  sdf_pkg::cfp32_t                                          store_rdata,
    output logic                                                     store_claim,
    output logic                       [sdf_pkg::BRANCH_INDEX_W-1:0] event_branch,
    output logic                                                     commit,
    output logic                                                     commit_half,
    output sdf_pkg::fp32_t                                           commit_error,
    output logic                                                     op_rollback
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  localparam int unsigned COUNT_W = $clog2(MAX_BASIS_LIMIT + 2);
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(MAX_BASIS_LIMIT + 1);
  localparam logic [COUNT_W-1:0] READ_LATENCY = COUNT_W'(2);

  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_LOAD,
    COPY_COMMIT
  } copy_state_e;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [COEF_ADDR_W-1:0] coef_addr(logic [BRANCH_INDEX_W-1:0] owner, logic half,
                                                       count_t index);
    return COEF_ADDR_W'(owner) * COEF_ADDR_W'(2 * MAX_BASIS_LIMIT) +
        (half ? COEF_ADDR_W'(MAX_BASIS_LIMIT) : COEF_ADDR_W'(0)) + COEF_ADDR_W'(index);
  endfunction

  copy_state_e state;
  count_t count;
  count_t term;
  logic [BASIS_COUNT_W-1:0] basis;
  logic [BRANCH_INDEX_W-1:0] branch;
  logic branch_half;
  logic commit_ready;
  logic [BRANCH_INDEX_W-1:0] commit_branch;
  logic commit_target;
  fp32_t ready_error;
  logic load_ready;
  logic [BRANCH_INDEX_W-1:0] load_branch;

  assign branch_half = 32'(branch) < NB ? coef_state[branch].current_half : 1'b0;
  assign term = count - READ_LATENCY;

  // The last write of a copy issues in the first idle clock
  assign busy = state != COPY_IDLE || op.write || op.store_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= COPY_IDLE;
      count <= '0;
      basis <= '0;
      branch <= '0;
      op <= '0;
      done <= '0;
      store_claim <= 1'b0;
      event_branch <= '0;
      commit <= 1'b0;
      commit_half <= 1'b0;
      commit_error <= '0;
      op_rollback <= 1'b0;
      commit_ready <= 1'b0;
      commit_branch <= '0;
      commit_target <= 1'b0;
      ready_error <= '0;
      load_ready <= 1'b0;
      load_branch <= '0;
    end else begin
      op <= '0;
      done <= '0;
      commit <= 1'b0;
      op_rollback <= 1'b0;

      // Remember the last solve that may be committed
      if (solve_ok) begin
        commit_ready  <= 1'b1;
        commit_branch <= solve_branch;
        ready_error   <= solve_error;
      end else if (start.start || (start.cancel && state == COPY_IDLE)) begin
        commit_ready <= 1'b0;
      end

      // Remember the last load that a build swap may follow
      if (start.start || start.cancel || solve_ok) begin
        load_ready <= 1'b0;
      end

      if (start.cancel && state != COPY_IDLE) begin
        state <= COPY_IDLE;
        commit_ready <= 1'b0;
      end else begin
        unique case (state)
          COPY_IDLE: begin
            store_claim <= 1'b0;
            count <= '0;
            if (start.start && start.op != OP_SOLVE) begin
              branch <= start.branch;
              basis <= basis_count;
              event_branch <= start.branch;
              unique case (start.op)
                OP_LOAD: begin
                  store_claim <= 1'b1;
                  state <= COPY_LOAD;
                end
                OP_COMMIT: begin
                  if (commit_ready && commit_branch == start.branch) begin
                    commit_target <= 32'(start.branch) < NB ? !coef_state[start.branch].current_half : 1'b0;
                    store_claim <= 1'b1;
                    state <= COPY_COMMIT;
                  end else begin
                    commit <= load_ready && load_branch == start.branch;
                    commit_half <= 32'(start.branch) < NB ? coef_state[start.branch].current_half : 1'b0;
                    done <= '{done: 1'b1, outcome: OUTCOME_OK};
                  end
                end
                default: begin
                  op_rollback <= 1'b1;
                  done <= '{done: 1'b1, outcome: OUTCOME_OK};
                end
              endcase
            end
          end

          // Copy the current half into the workspace for a software build
          COPY_LOAD: begin
            count <= count + 1'b1;
            if (count < count_t'(MAX_BASIS_LIMIT)) begin
              op.store_read <= 1'b1;
              op.store_addr <= coef_addr(branch, branch_half, count);
            end
            if (count >= READ_LATENCY) begin
              op.write <= 1'b1;
              op.addr <= ws_addr_t'(WS_COEF_BASE) + ws_addr_t'(term);
              op.x_operand <= store_rdata;
            end
            if (count == LAST_COUNT) begin
              done <= '{done: 1'b1, outcome: OUTCOME_OK};
              load_ready <= 1'b1;
              load_branch <= branch;
              state <= COPY_IDLE;
            end
          end

          // Copy c_out into the other half, zero past the basis
          COPY_COMMIT: begin
            count <= count + 1'b1;
            if (count < count_t'(MAX_BASIS_LIMIT)) begin
              op.read <= 32'(count) < 32'(basis);
              op.addr <= ws_addr_t'(WS_COEF_BASE) + ws_addr_t'(count);
            end
            if (count >= READ_LATENCY) begin
              op.store_write <= 1'b1;
              op.store_addr  <= coef_addr(branch, commit_target, term);
              op.x_operand   <= 32'(term) < 32'(basis) ? ws_rdata : '0;
            end
            if (count == LAST_COUNT) begin
              commit <= 1'b1;
              commit_half <= commit_target;
              commit_error <= ready_error;
              commit_ready <= 1'b0;
              done <= '{done: 1'b1, outcome: OUTCOME_OK};
              state <= COPY_IDLE;
            end
          end

          default: state <= COPY_IDLE;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start.start && start.op != OP_SOLVE |-> !busy)
  else $error("sdf_solver_copy: start while busy");
  assert property (@(posedge clk) disable iff (!rst_n) (op.store_read || op.store_write) |-> store_claim)
  else $error("sdf_solver_copy: coefficient store access without a claim");
  assert property (@(posedge clk) disable iff (!rst_n) op.read |-> !op.write)
  else $error("sdf_solver_copy: workspace read and write in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) !op.valid)
  else $error("sdf_solver_copy: a copy entered the vector pipeline");
`endif

endmodule
