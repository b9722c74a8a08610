// Solver Cholesky factor and substitution

module sdf_solver_cholesky #(
    localparam int unsigned INDEX_W = sdf_pkg::BASIS_COUNT_W,
    localparam int unsigned K_W     = sdf_pkg::FLOOR_LOG2_W - 1,
    localparam int unsigned TERMS   = sdf_pkg::MAX_BASIS_LIMIT
) (
    input  logic                                               clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                               flush,
    input  logic                                               clear,
    input  logic                                               start,
    input  logic                        [INDEX_W-1:0]          basis,
    input  logic                        [  TERMS-1:0][K_W-1:0] k_shift,
    input  sdf_pkg::fp32_t                                     pivot_fraction,
    output logic                                               finished,
    output logic                                               failed,
    output logic                                               diverged,
    output sdf_solver_pkg::vector_op_t                         op,
    output logic                        [INDEX_W-1:0]          element,
    input  sdf_pkg::cfp32_t                                    peek_value,
    input  logic                                               result_notify,
    input  sdf_solver_pkg::acc_index_t                         result_index,
    input  sdf_pkg::cfp32_t                                    result_value,
    output logic                                               rsqrt_start,
    output sdf_pkg::fp32_t                                     rsqrt_in,
    input  logic                                               rsqrt_valid,
    input  sdf_pkg::fp32_t                                     rsqrt_out,
    output logic                                               scale_request,
    output sdf_solver_pkg::scale_kind_e                        scale_kind,
    output sdf_pkg::cfp32_t                                    scale_a,
    output sdf_pkg::fp32_t                                     scale_s,
    output sdf_pkg::ws_addr_t                                  scale_tag,
    input  logic                                               scale_start,
    input  logic                                               scale_busy,
    input  logic                                               scaled_valid,
    input  sdf_solver_pkg::scale_kind_e                        scaled_kind,
    input  sdf_pkg::ws_addr_t                                  scaled_tag,
    input  sdf_pkg::cfp32_t                                    scaled
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CH_LOAD,
    ST_CH_SWEEP,
    ST_CH_PIVOT,
    ST_CH_ROOT,
    ST_CH_SCALE,
    ST_FW_LOAD,
    ST_FW_WAIT,
    ST_FW_SWEEP,
    ST_BW_LOAD,
    ST_BW_WAIT,
    ST_BW_SWEEP
  } state_e;

  state_e state;

  // Row j, sweep k and pacing
  index_t row;
  index_t sweep;
  logic [5:0] pace;

  // Values captured during the factor
  fp32_t pivot_min;
  logic pivot_valid;
  fp32_t pivot;
  logic pivot_seen;
  logic pivot_good;
  logic notified;
  fp32_t root;
  fp32_t [TERMS-1:0] inverse_root;
  cfp32_t chain;
  logic chain_valid;
  cfp32_t sweep_operand;

  assign rsqrt_in = pivot;

  // Decide the pivot and the end of the back substitution
  assign pivot_good = fp_is_finite(
      pivot
  ) && fp_greater(
      pivot, '0
  ) && !fp_less(
      pivot, pivot_min
  ) && !fp_is_nan(
      pivot_min
  );
  assign failed = state == ST_CH_PIVOT && pivot_seen && pivot_valid && !pivot_good;
  assign finished = state == ST_BW_WAIT && chain_valid && sweep == '0;
  assign diverged = state == ST_BW_WAIT && chain_valid && (!fp_is_finite(
      chain.re
  ) || !fp_is_finite(
      chain.im
  ));

  // Ask for the scaler
  always_comb begin
    scale_request = 1'b0;
    scale_kind = SK_STORE;
    scale_a = peek_value;
    scale_s = root;
    scale_tag = tri_addr(basis, row, element);
    if (state == ST_CH_SCALE && element < basis) begin
      scale_request = 1'b1;
    end

    // Scale each final substitution sum by its w
    if ((state inside {ST_FW_LOAD, ST_FW_WAIT, ST_FW_SWEEP, ST_BW_LOAD, ST_BW_WAIT, ST_BW_SWEEP})
        && result_notify) begin
      scale_request = 1'b1;
      scale_kind = SK_CHAIN;
      scale_a = result_value;
      scale_s = inverse_root[result_index[INDEX_W-1:0]];
      scale_tag = '0;
    end

    // Least pivot of the Cholesky row
    if ((state inside {ST_CH_LOAD, ST_CH_SWEEP, ST_CH_PIVOT}) && result_notify && !notified) begin
      scale_request = 1'b1;
      scale_kind = SK_PIVOT;
      scale_a = '{re: pivot_fraction, im: '0};
      scale_s = result_value.re;
      scale_tag = '0;
    end
  end

  // Sequence the rows and sweeps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      row <= '0;
      sweep <= '0;
      element <= '0;
      pace <= '0;
      op <= '0;
      pivot_valid <= 1'b0;
      pivot_seen <= 1'b0;
      notified <= 1'b0;
      chain_valid <= 1'b0;
      rsqrt_start <= 1'b0;
    end else begin
      op <= '0;
      rsqrt_start <= 1'b0;

      // Capture scaled values
      if (scaled_valid && scaled_kind == SK_PIVOT) begin
        pivot_min   <= scaled.re;
        pivot_valid <= 1'b1;
      end
      if (scaled_valid && scaled_kind == SK_CHAIN) begin
        chain <= scaled;
        chain_valid <= 1'b1;
      end

      if (flush) begin
        state <= ST_IDLE;
      end else begin
        if (clear) begin
          chain_valid <= 1'b0;
        end
        if (start) begin
          row <= '0;
          start_row('0);
        end
        unique case (state)
          // Load row j of A, the diagonal with lambda added
          ST_CH_LOAD: begin
            pace <= pace + 1'b1;
            if (element < basis) begin
              op <= pass_read(
                  tri_addr(
                      basis, row, element
                  ),
                  shift_t'(k_shift[row]) + shift_t'(k_shift[element]),
                  acc_index_t'(element),
                  1'b1,
                  element == row
              );
              if (element == row) begin
                op.acc_op   <= ACC_ADD;
                op.acc_base <= BASE_LAMBDA;
                op.zero_im  <= 1'b1;
              end
              element <= element + 1'b1;
            end
            if (pace >= 6'(ADD_LATENCY - 1) && element + 1'b1 >= basis) begin
              if (row == 0) begin
                state <= ST_CH_PIVOT;
              end else begin
                sweep <= '0;
                element <= row;
                pace <= '0;
                state <= ST_CH_SWEEP;
              end
            end
          end

          // Subtract conj(U[k][j]) U[k][i] for every i of the row
          ST_CH_SWEEP: begin
            pace <= pace + 1'b1;
            if (element < basis) begin
              op <= read_issue(
                  tri_addr(
                      basis, sweep, element
                  ),
                  element == row ? Y_LOAD_X : Y_HOLD,
                  '0,
                  PROD_CONJ_Y,
                  ACC_SUB,
                  BASE_ACC,
                  acc_index_t'(element),
                  element == row && sweep + 1'b1 == row
              );
              op.zero_im <= element == row;
              element <= element + 1'b1;
            end
            if (pace >= 6'(ADD_LATENCY - 1) && element + 1'b1 >= basis) begin
              pace <= '0;
              element <= row;
              if (sweep + 1'b1 == row) begin
                state <= ST_CH_PIVOT;
              end else begin
                sweep <= sweep + 1'b1;
              end
            end
          end

          // Check the pivot, then take its reciprocal square root
          ST_CH_PIVOT: begin
            if (pivot_seen && pivot_valid) begin
              if (pivot_good) begin
                rsqrt_start <= 1'b1;
                state <= ST_CH_ROOT;
              end else begin
                state <= ST_IDLE;
              end
            end
          end

          ST_CH_ROOT: begin
            if (rsqrt_valid) begin
              root <= rsqrt_out;
              inverse_root[row] <= rsqrt_out;
              op <= write_op(tri_addr(basis, row, row), '{re: rsqrt_out, im: '0});
              element <= row + 1'b1;
              state <= ST_CH_SCALE;
            end
          end

          // Scale the row by w and write it back as U
          ST_CH_SCALE: begin
            if (element < basis) begin
              element <= element + 1'b1;
            end
            if (scaled_valid && scaled_kind == SK_STORE) begin
              op <= write_op(scaled_tag, scaled);
            end
            if (element == basis && !scale_start && !scale_busy) begin
              if (row + 1'b1 == basis) begin
                element <= '0;
                pace <= '0;
                state <= ST_FW_LOAD;
              end else begin
                row <= row + 1'b1;
                start_row(row + 1'b1);
              end
            end
          end

          // Load b = S r for the forward substitution
          ST_FW_LOAD: begin
            if (element < basis) begin
              op <= pass_read(
                  ws_addr_t'(WS_CORR_BASE) + ws_addr_t'(element),
                  shift_t'(k_shift[element]),
                  acc_index_t'(element),
                  1'b1,
                  element == 0
              );
              element <= element + 1'b1;
            end else begin
              sweep <= '0;
              state <= ST_FW_WAIT;
            end
          end

          // Write z[k] and use it for sweep k
          ST_FW_WAIT: begin
            if (chain_valid) begin
              chain_valid <= 1'b0;
              sweep_operand <= chain;
              op <= write_op(ws_addr_t'(WS_FORWARD_BASE) + ws_addr_t'(sweep), chain);
              element <= sweep + 1'b1;
              if (sweep + 1'b1 == basis) begin
                element <= basis - 1'b1;
                state   <= ST_BW_LOAD;
              end else begin
                state <= ST_FW_SWEEP;
              end
            end
          end

          ST_FW_SWEEP: begin
            if (element < basis) begin
              op <= read_issue(
                  tri_addr(
                      basis, sweep, element
                  ),
                  Y_LOAD_OPERAND,
                  sweep_operand,
                  PROD_CONJ_X,
                  ACC_SUB,
                  BASE_ACC,
                  acc_index_t'(element),
                  element == sweep + 1'b1
              );
              element <= element + 1'b1;
            end else begin
              sweep <= sweep + 1'b1;
              state <= ST_FW_WAIT;
            end
          end

          // Load z for the back substitution, last term first
          ST_BW_LOAD: begin
            op <= pass_read(
                ws_addr_t'(WS_FORWARD_BASE) + ws_addr_t'(element),
                '0,
                acc_index_t'(element),
                1'b1,
                element == basis - 1'b1
            );
            if (element == 0) begin
              sweep <= basis - 1'b1;
              state <= ST_BW_WAIT;
            end else begin
              element <= element - 1'b1;
            end
          end

          // Write delta'[k] and use it for sweep k
          ST_BW_WAIT: begin
            if (chain_valid) begin
              chain_valid <= 1'b0;
              sweep_operand <= chain;
              op <= write_op(ws_addr_t'(WS_STEP_BASE) + ws_addr_t'(sweep), chain);
              if (sweep == 0) begin
                element <= '0;
                state   <= ST_IDLE;
              end else begin
                element <= sweep - 1'b1;
                state   <= ST_BW_SWEEP;
              end
            end
          end

          ST_BW_SWEEP: begin
            op <= read_issue(
                tri_addr(
                    basis, element, sweep
                ),
                Y_LOAD_OPERAND,
                sweep_operand,
                PROD_PLAIN,
                ACC_SUB,
                BASE_ACC,
                acc_index_t'(element),
                element + 1'b1 == sweep
            );
            if (element == 0) begin
              sweep <= sweep - 1'b1;
              state <= ST_BW_WAIT;
            end else begin
              element <= element - 1'b1;
            end
          end

          default: ;
        endcase

        // Take the pivot of the Cholesky row
        if ((state inside {ST_CH_LOAD, ST_CH_SWEEP, ST_CH_PIVOT}) && result_notify) begin
          if (!notified) begin
            notified <= 1'b1;
          end
          if (notified || row == 0) begin
            pivot <= result_value.re;
            pivot_seen <= 1'b1;
          end
        end
      end
    end
  end

  // Start Cholesky row j
  task automatic start_row(index_t next_row);
    element <= next_row;
    pace <= '0;
    notified <= 1'b0;
    pivot_seen <= 1'b0;
    pivot_valid <= 1'b0;
    state <= ST_CH_LOAD;
  endtask

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE)
  else $error("sdf_solver_cholesky: start while busy");
  assert property (@(posedge clk) disable iff (!rst_n) scaled_valid && scaled_kind == SK_STORE |->
      !(scale_start && state != ST_CH_SCALE))
  else $error("sdf_solver_cholesky: scaler used twice");
`endif

endmodule
