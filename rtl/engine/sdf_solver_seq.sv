// Solver sequencer

module sdf_solver_seq #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // The capture fields of a start command, the alignment and basis
    // settings and the peak node belong to the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_pkg::eng_start_t                                      start,
    output sdf_pkg::eng_done_t                                       done,
    input  sdf_pkg::eng_cfg_t                                        settings,
    input  sdf_pkg::accum_result_t                                   accum_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sdf_pkg::coef_state_t       [                     NB-1:0] coef_state,
    output logic                                                     busy,
    output logic                                                     flush,
    output sdf_solver_pkg::vector_op_t                               op,
    output sdf_pkg::fp32_t                                           lambda,
    output sdf_solver_pkg::acc_index_t                               peek_index,
    input  sdf_pkg::cfp32_t                                          peek_value,
    input  logic                                                     result_valid,
    input  logic                                                     result_notify,
    input  sdf_solver_pkg::acc_index_t                               result_index,
    input  sdf_pkg::cfp32_t                                          result_value,
    output logic                                                     store_claim,
    output logic                       [sdf_pkg::BRANCH_INDEX_W-1:0] branch,
    output logic                                                     clear_pending,
    output logic                                                     solve_ok,
    output sdf_pkg::fp32_t                                           normalized_error
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  localparam int unsigned INDEX_W = BASIS_COUNT_W;
  localparam int unsigned K_W = FLOOR_LOG2_W - 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [K_W-1:0] k_t;

  // Codes 3 to 12 are left unused so that the update state keeps code 13,
  // by which the solver tests mark the end of the factor in their logs.
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_FACTOR,
    ST_UP_LOAD  = 5'd13,
    ST_UP_STEP,
    ST_UP_CHECK,
    ST_GN_SUM,
    ST_GN_NORM,
    ST_GN_RECIP,
    ST_GN_BETA,
    ST_GN_OUT,
    ST_GN_STORE,
    ST_DRAIN
  } state_e;

  function automatic logic [COEF_ADDR_W-1:0] coef_addr(logic [BRANCH_INDEX_W-1:0] owner, logic half,
                                                       index_t term);
    return COEF_ADDR_W'(owner) * COEF_ADDR_W'(2 * MAX_BASIS_LIMIT) +
        (half ? COEF_ADDR_W'(MAX_BASIS_LIMIT) : COEF_ADDR_W'(0)) + COEF_ADDR_W'(term);
  endfunction

  function automatic logic fp_at_most(fp32_t a, fp32_t b);
    return !fp_is_nan(a) && !fp_is_nan(b) &&
        (fp_less(a, b) || (fp_is_zero(a) && fp_is_zero(b)) || a == b);
  endfunction

  state_e state;
  state_e after_drain;
  typedef struct packed {
    logic [FLOOR_LOG2_W-1:0] diag_floor_log2;
    fp32_t lambda;
    fp32_t mu;
    fp32_t pivot_fraction;
    fp32_t step_limit;
    fp32_t error_ratio;
    cfp32_t gain_target;
    logic probe;
  } solve_cfg_t;

  solve_cfg_t cfg;
  index_t basis;
  logic [ENERGY_ACC_W-1:0] x_energy;
  logic [ENERGY_ACC_W-1:0] e_energy;
  k_t [MAX_BASIS_LIMIT-1:0] k_shift;
  logic diag_low;
  logic branch_half;
  logic branch_pending;
  fp32_t branch_error_ref;

  assign branch_half = 32'(branch) < NB ? coef_state[branch].current_half : 1'b0;
  assign branch_pending = 32'(branch) < NB ? coef_state[branch].compare_pending : 1'b0;
  assign branch_error_ref = 32'(branch) < NB ? coef_state[branch].error_ref : '0;
  assign lambda = cfg.lambda;

  // Element i and pacing
  index_t element;
  logic [5:0] pace;
  logic [1:0] count;

  // Values captured during the solve
  fp32_t x_energy_fp;
  fp32_t e_energy_fp;
  fp32_t x_energy_recip;
  fp32_t eps;
  logic eps_valid;
  fp32_t limit;
  logic limit_valid;
  logic diag_zero;
  fp32_t mu_square;
  fp32_t step;
  logic diverging;
  logic step_valid;
  cfp32_t gain_sum;
  logic gain_sum_valid;
  fp32_t factor;
  logic factor_valid;
  cfp32_t beta;
  logic beta_valid;
  fp32_t probe_limit;
  fp32_t step_quarter[NB];
  logic step_refused;

  // Scalar units
  fp32_t x_energy_conv;
  fp32_t e_energy_conv;
  logic recip_start;
  fp32_t recip_in;
  logic recip_valid;
  fp32_t recip_out;
  logic rsqrt_start;
  fp32_t rsqrt_in;
  logic rsqrt_valid;
  fp32_t rsqrt_out;
  logic scale_start;
  cfp32_t scale_a;
  fp32_t scale_s;
  scale_kind_e scale_kind;
  ws_addr_t scale_tag;
  logic scale_busy;
  logic scaled_valid;
  scale_kind_e scaled_kind;
  ws_addr_t scaled_tag;
  cfp32_t scaled;

  sdf_solver_scalar u_scalar (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .x_energy     (x_energy),
      .e_energy     (e_energy),
      .x_energy_conv(x_energy_conv),
      .e_energy_conv(e_energy_conv),
      .recip_start  (recip_start),
      .recip_in     (recip_in),
      .recip_valid  (recip_valid),
      .recip_out    (recip_out),
      .rsqrt_start  (rsqrt_start),
      .rsqrt_in     (rsqrt_in),
      .rsqrt_valid  (rsqrt_valid),
      .rsqrt_out    (rsqrt_out),
      .scale_start  (scale_start),
      .scale_a      (scale_a),
      .scale_s      (scale_s),
      .scale_kind   (scale_kind),
      .scale_tag    (scale_tag),
      .scale_busy   (scale_busy),
      .scaled_valid (scaled_valid),
      .scaled_kind  (scaled_kind),
      .scaled_tag   (scaled_tag),
      .scaled       (scaled)
  );

  // Pipeline occupancy, for the drains between phases
  logic [PIPE_LATENCY-1:0] in_flight;
  logic pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (flush) begin
      in_flight <= '0;
    end else begin
      in_flight <= {in_flight[PIPE_LATENCY-2:0], op.valid};
    end
  end

  assign pipe_empty = !op.valid && in_flight == '0 && !result_valid;

  // Any diagonal sum below the floor
  always_comb begin
    diag_low = 1'b0;
    for (int unsigned term = 0; term < MAX_BASIS_LIMIT; term++) begin
      if (term < 32'(basis) && accum_result.diag_log2[term] < cfg.diag_floor_log2) begin
        diag_low = 1'b1;
      end
    end
  end

  assign flush = start.cancel && busy;
  // The last memory write of an operation issues in the first idle clock
  assign busy  = state != ST_IDLE || op.read || op.write || op.store_read || op.store_write;

  // Decide the checks ahead of the factor
  logic accept;
  logic checked;
  logic error_grew;
  logic factor_start;

  assign accept = !flush && state == ST_IDLE && start.start && start.op == OP_SOLVE;
  assign checked = eps_valid && (limit_valid || !branch_pending) && element == basis && pipe_empty;
  assign error_grew = branch_pending && fp_greater(eps, limit);
  assign factor_start = !flush && state == ST_CHECK && checked && !error_grew && !(diag_low || diag_zero);

  // Factor A and run both substitutions
  logic factor_peek;
  logic factor_finished;
  logic factor_failed;
  logic factor_diverged;
  vector_op_t factor_op;
  index_t factor_element;
  logic factor_scale;
  scale_kind_e factor_scale_kind;
  cfp32_t factor_scale_a;
  fp32_t factor_scale_s;
  ws_addr_t factor_scale_tag;

  sdf_solver_cholesky u_cholesky (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .clear         (accept),
      .start         (factor_start),
      .basis         (basis),
      .k_shift       (k_shift),
      .pivot_fraction(cfg.pivot_fraction),
      .finished      (factor_finished),
      .failed        (factor_failed),
      .diverged      (factor_diverged),
      .op            (factor_op),
      .element       (factor_element),
      .peek_value    (peek_value),
      .result_notify (result_notify),
      .result_index  (result_index),
      .result_value  (result_value),
      .rsqrt_start   (rsqrt_start),
      .rsqrt_in      (rsqrt_in),
      .rsqrt_valid   (rsqrt_valid),
      .rsqrt_out     (rsqrt_out),
      .scale_request (factor_scale),
      .scale_kind    (factor_scale_kind),
      .scale_a       (factor_scale_a),
      .scale_s       (factor_scale_s),
      .scale_tag     (factor_scale_tag),
      .scale_start   (scale_start),
      .scale_busy    (scale_busy),
      .scaled_valid  (scaled_valid),
      .scaled_kind   (scaled_kind),
      .scaled_tag    (scaled_tag),
      .scaled        (scaled)
  );

  // Only one of the two issues in a clock
  vector_op_t issue;

  assign op = issue | factor_op;

  // Peek at the accumulator that the current state scales or stores.
  // The factor's element stays on the peek after a refused pivot or a
  // cancel, as the shared element register did before the factor moved out.
  assign peek_index = acc_index_t'(factor_peek ? factor_element : element);

  // Sequence the solve
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      after_drain <= ST_IDLE;
      branch <= '0;
      basis <= '0;
      element <= '0;
      factor_peek <= 1'b0;
      pace <= '0;
      count <= '0;
      issue <= '0;
      done <= '0;
      store_claim <= 1'b0;
      clear_pending <= 1'b0;
      solve_ok <= 1'b0;
      normalized_error <= '0;
      eps_valid <= 1'b0;
      limit_valid <= 1'b0;
      diag_zero <= 1'b0;
      diverging <= 1'b0;
      step_valid <= 1'b0;
      gain_sum_valid <= 1'b0;
      factor_valid <= 1'b0;
      beta_valid <= 1'b0;
      recip_start <= 1'b0;
      scale_start <= 1'b0;
    end else begin
      issue <= '0;
      done <= '0;
      clear_pending <= 1'b0;
      solve_ok <= 1'b0;
      recip_start <= 1'b0;
      scale_start <= 1'b0;

      // Capture scaled values
      if (scaled_valid) begin
        unique case (scaled_kind)
          SK_LIMIT: begin
            limit <= scaled.re;
            limit_valid <= 1'b1;
          end
          SK_EPS: begin
            eps <= scaled.re;
            eps_valid <= 1'b1;
            normalized_error <= scaled.re;
          end
          SK_MUMU: mu_square <= scaled.re;
          SK_STEP: start_scale(SK_RELATIVE, '{re: scaled.re, im: '0}, x_energy_recip, '0);
          SK_RELATIVE: begin
            step <= scaled.re;
            step_valid <= 1'b1;
          end
          SK_FACTOR: begin
            factor <= scaled.re;
            factor_valid <= 1'b1;
          end
          SK_INVERSE: begin
            beta <= '{re: scaled.re, im: {!scaled.im[31], scaled.im[30:0]}};
            beta_valid <= 1'b1;
          end
          default: ;
        endcase
      end

      if (start.cancel && busy) begin
        state <= ST_IDLE;
        store_claim <= 1'b0;
      end else begin
        unique case (state)
          ST_IDLE: begin
            store_claim <= 1'b0;
            if (start.start && start.op == OP_SOLVE) begin
              branch <= start.branch;
              cfg <= '{
                  diag_floor_log2: settings.diag_floor_log2,
                  lambda: settings.lambda,
                  mu: settings.mu,
                  pivot_fraction: settings.pivot_fraction,
                  step_limit: settings.step_limit,
                  error_ratio: settings.error_ratio,
                  gain_target: settings.gain_target,
                  probe: settings.held_probe[start.branch]
              };
              probe_limit <= '0;
              for (int unsigned index = 0; index < NB; index++) begin
                if (32'(start.branch) == index) begin
                  probe_limit <= step_quarter[index];
                end
              end
              basis <= settings.basis_count;
              x_energy <= accum_result.x_energy;
              e_energy <= accum_result.e_energy;
              for (int unsigned term = 0; term < MAX_BASIS_LIMIT; term++) begin
                k_shift[term] <= k_t'(accum_result.diag_log2[term] >> 1);
              end
              element <= '0;
              factor_peek <= 1'b0;
              count <= '0;
              eps_valid <= 1'b0;
              limit_valid <= 1'b0;
              diag_zero <= 1'b0;
              diverging <= 1'b0;
              normalized_error <= '0;
              state <= ST_CHECK;
            end
          end

          // Check energies, error growth and the diagonal
          ST_CHECK: begin
            if (count != 2'd3) begin
              count <= count + 1'b1;
            end
            if (count == 0) begin
              if (x_energy == '0) begin
                finish(OUTCOME_ILL_CONDITIONED);
              end else begin
                start_scale(SK_LIMIT, '{re: cfg.error_ratio, im: '0}, branch_error_ref, '0);
              end
            end
            if (count == 2) begin
              x_energy_fp <= x_energy_conv;
              e_energy_fp <= e_energy_conv;
              recip_in <= x_energy_conv;
              recip_start <= 1'b1;
            end
            if (recip_valid) begin
              x_energy_recip <= recip_out;
              start_scale(SK_EPS, '{re: e_energy_fp, im: '0}, recip_out, '0);
            end
            if (count != 0 && element < basis) begin
              issue   <= pass_read(tri_addr(basis, element, element), '0, '0, 1'b0, 1'b1);
              element <= element + 1'b1;
            end
            if (result_notify && fp_is_zero(result_value.re)) begin
              diag_zero <= 1'b1;
            end
            if (checked) begin
              if (error_grew) begin
                finish(OUTCOME_ERROR_GREW);
              end else begin
                clear_pending <= branch_pending;
                if (diag_low || diag_zero) begin
                  finish(OUTCOME_ILL_CONDITIONED);
                end else begin
                  factor_peek <= 1'b1;
                  state <= ST_FACTOR;
                end
              end
            end
          end

          // Leave the factor for the update
          ST_FACTOR: begin
            if (factor_failed) begin
              finish(OUTCOME_ILL_CONDITIONED);
            end
            if (factor_diverged) begin
              diverging <= 1'b1;
            end
            if (factor_finished) begin
              element <= '0;
              factor_peek <= 1'b0;
              store_claim <= 1'b1;
              start_scale(SK_MUMU, '{re: cfg.mu, im: '0}, cfg.mu, '0);
              state <= ST_UP_LOAD;
            end
          end

          // Load the current coefficients
          ST_UP_LOAD: begin
            if (element < basis) begin
              issue <= '0;
              issue.valid <= 1'b1;
              issue.store_read <= 1'b1;
              issue.store_addr <= coef_addr(branch, branch_half, element);
              issue.x_source <= X_STORE;
              issue.y_source <= Y_LOAD_OPERAND;
              issue.y_operand <= ONE_PAIR;
              issue.combine <= PROD_SCALE;
              issue.acc_op <= ACC_NONE;
              issue.acc_index <= acc_index_t'(element);
              issue.acc_write <= 1'b1;
              element <= element + 1'b1;
            end else begin
              store_claim <= 1'b0;
              element <= '0;
              pace <= '0;
              step_valid <= 1'b0;
              drain(ST_UP_STEP);
            end
          end

          // Norm of delta', then the update with delta read back at 2^-k
          ST_UP_STEP: begin
            pace <= pace + 1'b1;
            if (pace[1:0] == 2'd0 && element < basis) begin
              issue <= read_issue(
                  ws_addr_t'(WS_STEP_BASE) + ws_addr_t'(element),
                  Y_SELF,
                  '0,
                  PROD_CONJ_X,
                  ACC_ADD,
                  element == 0 ? BASE_ZERO : BASE_ACC,
                  acc_index_t'(ACC_NORM),
                  element + 1'b1 == basis
              );
              issue.zero_im <= 1'b1;
            end
            if (pace[1:0] == 2'd1 && element < basis) begin
              issue <= read_issue(
                  ws_addr_t'(WS_STEP_BASE) + ws_addr_t'(element),
                  Y_LOAD_OPERAND,
                  '{re: cfg.mu, im: '0},
                  PROD_SCALE,
                  ACC_ADD,
                  BASE_ACC,
                  acc_index_t'(element),
                  1'b1
              );
              issue.shift <= shift_t'(k_shift[element]);
              element <= element + 1'b1;
            end
            if (result_notify) begin
              if (32'(result_index) == ACC_NORM) begin
                start_scale(SK_STEP, '{re: mu_square, im: '0}, result_value.re, '0);
              end else if (!fp_is_finite(result_value.re) || !fp_is_finite(result_value.im)) begin
                diverging <= 1'b1;
              end
            end
            if (element == basis && pipe_empty) begin
              state <= ST_UP_CHECK;
            end
          end

          // A NaN step or limit refuses the step
          ST_UP_CHECK: begin
            if (step_valid) begin
              if (diverging || step_refused) begin
                finish(OUTCOME_DIVERGING);
              end else begin
                element <= '0;
                pace <= '0;
                gain_sum_valid <= 1'b0;
                state <= ST_GN_SUM;
              end
            end
          end

          // Sum c_new[t] h[t] into H
          ST_GN_SUM: begin
            pace <= pace + 1'b1;
            if (pace[1:0] == 2'd0 && element < basis) begin
              issue <= read_issue(
                  ws_addr_t'(WS_GAIN_CORR_BASE) + ws_addr_t'(element),
                  Y_LOAD_ACC,
                  '0,
                  PROD_PLAIN,
                  ACC_ADD,
                  element == 0 ? BASE_ZERO : BASE_ACC,
                  acc_index_t'(ACC_GAIN),
                  element + 1'b1 == basis
              );
              issue.x_index <= acc_index_t'(element);
              element <= element + 1'b1;
            end
            if (result_notify) begin
              gain_sum <= result_value;
              gain_sum_valid <= 1'b1;
            end
            if (gain_sum_valid) begin
              issue <= operand_issue(gain_sum, Y_SELF, '0, PROD_CONJ_X);
              issue.zero_im <= 1'b1;
              state <= ST_GN_NORM;
            end
          end

          // m = |H|^2, then f = Ex / m
          ST_GN_NORM: begin
            if (result_notify) begin
              if (fp_is_zero(result_value.re) || !fp_is_finite(result_value.re)) begin
                finish(OUTCOME_DIVERGING);
              end else begin
                recip_in <= result_value.re;
                recip_start <= 1'b1;
                factor_valid <= 1'b0;
                beta_valid <= 1'b0;
                state <= ST_GN_RECIP;
              end
            end
          end

          ST_GN_RECIP: begin
            if (recip_valid) begin
              start_scale(SK_FACTOR, '{re: x_energy_fp, im: '0}, recip_out, '0);
            end
            if (factor_valid) begin
              factor_valid <= 1'b0;
              start_scale(SK_INVERSE, gain_sum, factor, '0);
            end
            if (beta_valid) begin
              beta_valid <= 1'b0;
              issue <= operand_issue(beta, Y_LOAD_OPERAND, cfg.gain_target, PROD_PLAIN);
              state <= ST_GN_BETA;
            end
          end

          // beta = T v, then c_out = beta c_new
          ST_GN_BETA: begin
            if (result_notify) begin
              beta <= result_value;
              if (!fp_is_finite(result_value.re) || !fp_is_finite(result_value.im)) begin
                finish(OUTCOME_DIVERGING);
              end else begin
                element <= '0;
                state   <= ST_GN_OUT;
              end
            end
          end

          ST_GN_OUT: begin
            if (element < basis) begin
              issue <= '0;
              issue.valid <= 1'b1;
              issue.x_source <= X_ACC;
              issue.x_index <= acc_index_t'(element);
              issue.y_source <= Y_LOAD_OPERAND;
              issue.y_operand <= beta;
              issue.combine <= PROD_PLAIN;
              issue.acc_op <= ACC_NONE;
              issue.acc_index <= acc_index_t'(element);
              issue.acc_write <= 1'b1;
              element <= element + 1'b1;
            end else begin
              element <= '0;
              drain(ST_GN_STORE);
            end
          end

          ST_GN_STORE: begin
            issue   <= write_op(ws_addr_t'(WS_COEF_BASE) + ws_addr_t'(element), peek_value);
            element <= element + 1'b1;
            if (element + 1'b1 == basis) begin
              solve_ok <= 1'b1;
              finish(OUTCOME_OK);
            end
          end

          ST_DRAIN: begin
            if (pipe_empty) begin
              state <= after_drain;
            end
          end

          default: state <= ST_IDLE;
        endcase

        // Start the factor's scaling last, so that it wins over the one that
        // leaves the factor when the last substitution sum arrives in that clock
        if (factor_scale) begin
          start_scale(factor_scale_kind, factor_scale_a, factor_scale_s, factor_scale_tag);
        end
      end
    end
  end

  // Hold a probe slot's step to a quarter of the refused one as well
  logic within_limit;
  logic within_probe;

  assign within_limit = fp_at_most(step, cfg.step_limit);
  assign within_probe = fp_at_most(step, probe_limit);
  assign step_refused = !within_limit || cfg.probe && !within_probe;

  // Keep a quarter of each branch's last step for its probe slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NB; index++) begin
        step_quarter[index] <= '0;
      end
    end else if (state == ST_UP_CHECK && step_valid && !(start.cancel && busy)) begin
      for (int unsigned index = 0; index < NB; index++) begin
        if (32'(branch) == index) begin
          step_quarter[index] <= scale_down(step, shift_t'(2));
        end
      end
    end
  end

  // Start the scaler
  task automatic start_scale(scale_kind_e kind, cfp32_t value, fp32_t factor_value, ws_addr_t tag);
    scale_start <= 1'b1;
    scale_kind <= kind;
    scale_a <= value;
    scale_s <= factor_value;
    scale_tag <= tag;
  endtask

  task automatic finish(outcome_e outcome);
    done  <= '{done: 1'b1, outcome: outcome};
    state <= ST_IDLE;
  endtask

  task automatic drain(state_e next);
    after_drain <= next;
    state <= ST_DRAIN;
  endtask

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start.start && start.op == OP_SOLVE |-> !busy)
  else $error("sdf_solver_seq: start while busy");
  assert property (@(posedge clk) disable iff (!rst_n) start.start && start.op == OP_SOLVE |->
      settings.basis_count != '0 && 32'(settings.basis_count) <= CFG.max_basis)
  else $error("sdf_solver_seq: solve with a basis count that alignment refuses");
  assert property (@(posedge clk) disable iff (!rst_n) op.read |-> !op.write)
  else $error("sdf_solver_seq: workspace read and write in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) (op.store_read || op.store_write) |-> store_claim)
  else $error("sdf_solver_seq: coefficient store access without a claim");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE && $past(
      state == ST_IDLE
  ) |-> op == '0)
  else $error("sdf_solver_seq: issue while idle");
`endif

endmodule
