// Solver vector pipeline

module sdf_solver_datapath (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    // The memory fields of an issue drive the workspace and the store in the solver top
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdf_solver_pkg::vector_op_t op,
    /* verilator lint_on UNUSEDSIGNAL */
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

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  // Accumulators
  cfp32_t acc[ACC_COUNT];
  // The product and accumulate fields are spent by the time a result leaves
  /* verilator lint_off UNUSEDSIGNAL */
  vector_ctrl_t ctrl_result;
  /* verilator lint_on UNUSEDSIGNAL */
  cfp32_t result;

  function automatic cfp32_t acc_read(acc_index_t index);
    if (ctrl_result.valid && ctrl_result.acc_write && ctrl_result.acc_index == index) begin
      return result;
    end
    return acc[index];
  endfunction

  always_ff @(posedge clk) begin
    if (ctrl_result.valid && ctrl_result.acc_write) begin
      acc[ctrl_result.acc_index] <= result;
    end
  end

  assign peek_value = acc_read(peek_index);

  // Register the issue while the workspace reads
  logic valid_1;
  x_source_e x_source_1;
  y_source_e y_source_1;
  acc_index_t x_index_1;
  shift_t shift_1;
  cfp32_t x_operand_1;
  cfp32_t y_operand_1;
  vector_ctrl_t ctrl_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else if (flush) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= op.valid;
    end
  end

  always_ff @(posedge clk) begin
    x_source_1 <= op.x_source;
    y_source_1 <= op.y_source;
    x_index_1 <= op.x_index;
    shift_1 <= op.shift;
    x_operand_1 <= op.x_operand;
    y_operand_1 <= op.y_operand;
    ctrl_1 <= '{
        valid: 1'b1,
        combine: op.combine,
        acc_op: op.acc_op,
        acc_base: op.acc_base,
        acc_index: op.acc_index,
        acc_write: op.acc_write,
        zero_im: op.zero_im,
        notify: op.notify
    };
  end

  // Select and scale the operands
  cfp32_t acc_operand;
  cfp32_t x_raw;
  cfp32_t x_value;
  cfp32_t y_value;
  cfp32_t y_hold;

  assign acc_operand = acc_read(x_index_1);

  always_comb begin
    unique case (x_source_1)
      X_RAM:   x_raw = ws_rdata;
      X_STORE: x_raw = store_rdata;
      X_ACC:   x_raw = acc_operand;
      default: x_raw = x_operand_1;
    endcase
    x_value = scale_down_complex(x_raw, shift_1);
    unique case (y_source_1)
      Y_SELF, Y_LOAD_X: y_value = x_value;
      Y_LOAD_OPERAND: y_value = y_operand_1;
      Y_LOAD_ACC: y_value = acc_operand;
      default: y_value = y_hold;
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_1 && y_source_1 inside {Y_LOAD_X, Y_LOAD_OPERAND, Y_LOAD_ACC}) begin
      y_hold <= y_value;
    end
  end

  cfp32_t x_2;
  cfp32_t y_2;
  vector_ctrl_t ctrl_2;

  always_ff @(posedge clk) begin
    x_2 <= x_value;
    y_2 <= y_value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_2 <= '0;
    end else if (flush) begin
      ctrl_2 <= '0;
    end else begin
      ctrl_2 <= ctrl_1;
      ctrl_2.valid <= valid_1;
    end
  end

  // Multiply the parts
  fp32_t product_rr;
  fp32_t product_ii;
  fp32_t product_ri;
  fp32_t product_ir;

  sdf_fp_mul u_mul_rr (
      .clk(clk),
      .a  (x_2.re),
      .b  (y_2.re),
      .y  (product_rr)
  );

  sdf_fp_mul u_mul_ii (
      .clk(clk),
      .a  (x_2.im),
      .b  (y_2.im),
      .y  (product_ii)
  );

  sdf_fp_mul u_mul_ri (
      .clk(clk),
      .a  (x_2.re),
      .b  (y_2.im),
      .y  (product_ri)
  );

  sdf_fp_mul u_mul_ir (
      .clk(clk),
      .a  (x_2.im),
      .b  (y_2.re),
      .y  (product_ir)
  );

  vector_ctrl_t ctrl_combine;

  sdf_solver_ctrl_delay #(
      .DELAY(MUL_LATENCY)
  ) u_ctrl_combine (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .din  (ctrl_2),
      .dout (ctrl_combine)
  );

  // Combine the products, adding -0 where a part passes unchanged
  fp32_t  combine_re_a;
  fp32_t  combine_re_b;
  fp32_t  combine_im_a;
  fp32_t  combine_im_b;
  logic   combine_re_subtract;
  logic   combine_im_subtract;
  cfp32_t combined;

  always_comb begin
    combine_re_a = product_rr;
    combine_re_b = product_ii;
    combine_re_subtract = 1'b0;
    combine_im_a = product_ri;
    combine_im_b = product_ir;
    combine_im_subtract = 1'b1;
    unique case (ctrl_combine.combine)
      PROD_CONJ_Y: begin
        combine_im_a = product_ir;
        combine_im_b = product_ri;
      end
      PROD_PLAIN: begin
        combine_re_subtract = 1'b1;
        combine_im_subtract = 1'b0;
      end
      PROD_SCALE: begin
        combine_re_b = FP_NEG_ZERO;
        combine_im_a = product_ir;
        combine_im_b = FP_NEG_ZERO;
        combine_im_subtract = 1'b0;
      end
      default: ;
    endcase
  end

  sdf_fp_add u_combine_re (
      .clk     (clk),
      .a       (combine_re_a),
      .b       (combine_re_b),
      .subtract(combine_re_subtract),
      .y       (combined.re)
  );

  sdf_fp_add u_combine_im (
      .clk     (clk),
      .a       (combine_im_a),
      .b       (combine_im_b),
      .subtract(combine_im_subtract),
      .y       (combined.im)
  );

  vector_ctrl_t ctrl_acc;

  sdf_solver_ctrl_delay #(
      .DELAY(ADD_LATENCY)
  ) u_ctrl_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .din  (ctrl_combine),
      .dout (ctrl_acc)
  );

  // Accumulate
  cfp32_t base;

  always_comb begin
    unique case (ctrl_acc.acc_base)
      BASE_ZERO: base = '0;
      BASE_LAMBDA: base = '{re: lambda, im: 32'd0};
      default: base = acc_read(ctrl_acc.acc_index);
    endcase
    if (ctrl_acc.acc_op == ACC_NONE) begin
      base = '{re: FP_NEG_ZERO, im: FP_NEG_ZERO};
    end
  end

  cfp32_t accumulated;

  sdf_fp_add u_acc_re (
      .clk     (clk),
      .a       (base.re),
      .b       (combined.re),
      .subtract(ctrl_acc.acc_op == ACC_SUB),
      .y       (accumulated.re)
  );

  sdf_fp_add u_acc_im (
      .clk     (clk),
      .a       (base.im),
      .b       (combined.im),
      .subtract(ctrl_acc.acc_op == ACC_SUB),
      .y       (accumulated.im)
  );

  sdf_solver_ctrl_delay #(
      .DELAY(ADD_LATENCY)
  ) u_ctrl_result (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .din  (ctrl_acc),
      .dout (ctrl_result)
  );

  assign result = '{re: accumulated.re, im: ctrl_result.zero_im ? 32'd0 : accumulated.im};

  assign result_valid = ctrl_result.valid;
  assign result_notify = ctrl_result.valid && ctrl_result.notify;
  assign result_index = ctrl_result.acc_index;
  assign result_value = result;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.x_source == X_ACC |-> 32'(op.x_index) < ACC_COUNT)
  else $error("sdf_solver_datapath: accumulator index out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      op.valid && op.acc_write |-> 32'(op.acc_index) < ACC_COUNT)
  else $error("sdf_solver_datapath: accumulator index out of range");
`endif

endmodule
