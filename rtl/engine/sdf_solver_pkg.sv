// Solver definitions

package sdf_solver_pkg;

  import sdf_pkg::*;

  // FP32 unit latencies in clocks
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned ADD_LATENCY = 4;
  localparam int unsigned RECIP_LATENCY = 2 * (2 * MUL_LATENCY + ADD_LATENCY) + 2;
  localparam int unsigned RSQRT_LATENCY = 2 * (3 * MUL_LATENCY + ADD_LATENCY) + 2;
  localparam int unsigned SCALE_LATENCY = MUL_LATENCY + 1;

  // Issue to result in the vector pipeline
  localparam int unsigned PIPE_LATENCY = 2 + MUL_LATENCY + 2 * ADD_LATENCY;
  localparam int unsigned ACC_READ_STAGE = 2 + MUL_LATENCY + ADD_LATENCY;

  // One accumulator per basis term, then the step norm and the gain sum
  localparam int unsigned ACC_TERMS = MAX_BASIS_LIMIT;
  localparam int unsigned ACC_NORM = ACC_TERMS;
  localparam int unsigned ACC_GAIN = ACC_TERMS + 1;
  localparam int unsigned ACC_COUNT = ACC_TERMS + 2;
  localparam int unsigned ACC_INDEX_W = $clog2(ACC_COUNT);
  localparam int unsigned SHIFT_W = 7;

  typedef logic [ACC_INDEX_W-1:0] acc_index_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  localparam fp32_t FP_ONE = 32'h3F80_0000;
  localparam fp32_t FP_NEG_ZERO = 32'h8000_0000;

  typedef enum logic [1:0] {
    X_RAM,
    X_STORE,
    X_ACC,
    X_OPERAND
  } x_source_e;

  typedef enum logic [2:0] {
    Y_HOLD,
    Y_SELF,
    Y_LOAD_X,
    Y_LOAD_OPERAND,
    Y_LOAD_ACC
  } y_source_e;

  // Complex products of X and Y, and Y.re times both parts of X
  typedef enum logic [1:0] {
    PROD_CONJ_X,
    PROD_CONJ_Y,
    PROD_PLAIN,
    PROD_SCALE
  } product_e;

  typedef enum logic [1:0] {
    ACC_NONE,
    ACC_ADD,
    ACC_SUB
  } acc_op_e;

  typedef enum logic [1:0] {
    BASE_ACC,
    BASE_ZERO,
    BASE_LAMBDA
  } acc_base_e;

  // One issue of the vector pipeline. Memory writes store x_operand in the
  // issue clock, so results reach memory only through the sequencer, and
  // valid low leaves the pipeline out of a pure memory access.
  typedef struct packed {
    logic valid;
    logic read;
    logic write;
    ws_addr_t addr;
    logic store_read;
    logic store_write;
    logic [COEF_ADDR_W-1:0] store_addr;
    x_source_e x_source;
    y_source_e y_source;
    acc_index_t x_index;
    shift_t shift;
    cfp32_t x_operand;
    cfp32_t y_operand;
    product_e combine;
    acc_op_e acc_op;
    acc_base_e acc_base;
    acc_index_t acc_index;
    logic acc_write;
    logic zero_im;
    logic notify;
  } vector_op_t;

  // Control that travels down the pipeline with an issue
  typedef struct packed {
    logic valid;
    product_e combine;
    acc_op_e acc_op;
    acc_base_e acc_base;
    acc_index_t acc_index;
    logic acc_write;
    logic zero_im;
    logic notify;
  } vector_ctrl_t;

  // Users of the scaler beside the vector pipeline
  typedef enum logic [3:0] {
    SK_LIMIT,
    SK_EPS,
    SK_PIVOT,
    SK_STORE,
    SK_CHAIN,
    SK_MUMU,
    SK_STEP,
    SK_RELATIVE,
    SK_FACTOR,
    SK_INVERSE
  } scale_kind_e;

  localparam cfp32_t ONE_PAIR = '{re: FP_ONE, im: FP_ONE};

  // Read a workspace word into an accumulator unchanged, after scaling
  function automatic vector_op_t pass_read(ws_addr_t addr, shift_t shift, acc_index_t index,
                                           logic write_acc, logic notify);
    vector_op_t result;
    result = '0;
    result.valid = 1'b1;
    result.read = 1'b1;
    result.addr = addr;
    result.x_source = X_RAM;
    result.shift = shift;
    result.y_source = Y_LOAD_OPERAND;
    result.y_operand = ONE_PAIR;
    result.combine = PROD_SCALE;
    result.acc_op = ACC_NONE;
    result.acc_base = BASE_ACC;
    result.acc_index = index;
    result.acc_write = write_acc;
    result.notify = notify;
    return result;
  endfunction

  function automatic vector_op_t write_op(ws_addr_t addr, cfp32_t value);
    vector_op_t result;
    result = '0;
    result.write = 1'b1;
    result.addr = addr;
    result.x_operand = value;
    return result;
  endfunction

  // Read a workspace word and accumulate its product
  function automatic vector_op_t read_issue(ws_addr_t addr, y_source_e y_source, cfp32_t y_operand,
                                            product_e combine, acc_op_e acc_op, acc_base_e acc_base,
                                            acc_index_t index, logic notify);
    vector_op_t result;
    result = '0;
    result.valid = 1'b1;
    result.read = 1'b1;
    result.addr = addr;
    result.x_source = X_RAM;
    result.y_source = y_source;
    result.y_operand = y_operand;
    result.combine = combine;
    result.acc_op = acc_op;
    result.acc_base = acc_base;
    result.acc_index = index;
    result.acc_write = 1'b1;
    result.notify = notify;
    return result;
  endfunction

  // Multiply two sequencer values and report the product
  function automatic vector_op_t operand_issue(cfp32_t x_operand, y_source_e y_source,
                                               cfp32_t y_operand, product_e combine);
    vector_op_t result;
    result = '0;
    result.valid = 1'b1;
    result.x_source = X_OPERAND;
    result.x_operand = x_operand;
    result.y_source = y_source;
    result.y_operand = y_operand;
    result.combine = combine;
    result.acc_op = ACC_NONE;
    result.notify = 1'b1;
    return result;
  endfunction

  // Subtract a power of two from the exponent, flushing below the least normal
  function automatic fp32_t scale_down(fp32_t value, shift_t shift);
    logic signed [9:0] exponent;
    exponent = $signed({2'b00, value[30:23]}) - $signed({3'b000, shift});
    if (value[30:23] == 8'hFF) begin
      return value;
    end else if (value[30:23] == 8'd0 || exponent < 1) begin
      return {value[31], 31'd0};
    end
    return {value[31], exponent[7:0], value[22:0]};
  endfunction

  function automatic cfp32_t scale_down_complex(cfp32_t value, shift_t shift);
    cfp32_t result;
    result.re = scale_down(value.re, shift);
    result.im = scale_down(value.im, shift);
    return result;
  endfunction

  // Class tests read only the fields that decide the class
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_nan(fp32_t value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  function automatic logic fp_is_finite(fp32_t value);
    return value[30:23] != 8'hFF;
  endfunction

  function automatic logic fp_is_zero(fp32_t value);
    return value[30:23] == 8'd0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // IEEE comparisons with subnormals as zero, false when either is NaN
  function automatic logic fp_less(fp32_t a, fp32_t b);
    logic a_zero;
    logic b_zero;
    a_zero = fp_is_zero(a);
    b_zero = fp_is_zero(b);
    if (fp_is_nan(a) || fp_is_nan(b) || (a_zero && b_zero)) begin
      return 1'b0;
    end else if (a_zero) begin
      return !b[31];
    end else if (b_zero) begin
      return a[31];
    end else if (a[31] != b[31]) begin
      return a[31];
    end else if (a[31]) begin
      return a[30:0] > b[30:0];
    end
    return a[30:0] < b[30:0];
  endfunction

  function automatic logic fp_greater(fp32_t a, fp32_t b);
    return fp_less(b, a);
  endfunction

  // Address of U[k][i] in the packed upper triangle
  localparam int unsigned TRI_W = 2 * BASIS_COUNT_W + 2;

  function automatic ws_addr_t tri_addr(logic [BASIS_COUNT_W-1:0] count_of_terms,
                                        logic [BASIS_COUNT_W-1:0] upper,
                                        logic [BASIS_COUNT_W-1:0] column);
    logic [TRI_W-1:0] twice;
    twice = TRI_W'(upper) * (TRI_W'(count_of_terms) * TRI_W'(2) - TRI_W'(upper) + TRI_W'(1));
    return ws_addr_t'(twice >> 1) + ws_addr_t'(column) - ws_addr_t'(upper);
  endfunction

endpackage
