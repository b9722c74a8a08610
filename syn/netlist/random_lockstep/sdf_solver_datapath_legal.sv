// Solver vector pipeline on legal issues

module sdf_solver_datapath_legal (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  sdf_solver_pkg::vector_op_t op,
    input  sdf_pkg::cfp32_t            ws_rdata,
    input  sdf_pkg::cfp32_t            store_rdata,
    input  sdf_pkg::fp32_t             lambda,
    input  sdf_solver_pkg::acc_index_t peek_index,
    output sdf_pkg::cfp32_t            peek_value,
    output logic                       result_valid,
    output logic                       result_notify,
    output sdf_solver_pkg::acc_index_t result_index,
    output sdf_pkg::cfp32_t            result_value
);

  import sdf_solver_pkg::*;

  function automatic acc_index_t fold(acc_index_t index);
    return index >= acc_index_t'(ACC_COUNT) ? index - acc_index_t'(ACC_COUNT) : index;
  endfunction

  vector_op_t legal;
  acc_index_t peek_legal;

  // Fold indices into the accumulators and codes onto defined values
  // A random issue would otherwise read past the accumulators, where the RTL
  // result is undefined and the netlist may differ.
  always_comb begin
    legal = op;
    legal.x_index = fold(op.x_index);
    legal.acc_index = fold(op.acc_index);
    legal.acc_op = op.acc_op == 2'd3 ? ACC_ADD : op.acc_op;
    legal.acc_base = op.acc_base == 2'd3 ? BASE_ZERO : op.acc_base;
    legal.y_source = op.y_source > 3'd4 ? Y_SELF : op.y_source;
  end

  assign peek_legal = fold(peek_index);

  sdf_solver_datapath u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .op           (legal),
      .ws_rdata     (ws_rdata),
      .store_rdata  (store_rdata),
      .lambda       (lambda),
      .peek_index   (peek_legal),
      .peek_value   (peek_value),
      .result_valid (result_valid),
      .result_notify(result_notify),
      .result_index (result_index),
      .result_value (result_value)
  );

endmodule
