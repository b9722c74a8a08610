// Alignment correlation lane

module sdf_align_lane #(
    parameter  int unsigned B_W   = 17,
    localparam int unsigned ACC_W = sdf_pkg::ALIGN_ACC_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     clear,
    input  logic                     add,
    input  sdf_pkg::iq_t             a,
    input  logic signed  [  B_W-1:0] b_i,
    input  logic signed  [  B_W-1:0] b_q,
    output logic signed  [ACC_W-1:0] sum_re,
    output logic signed  [ACC_W-1:0] sum_im
);

  localparam int unsigned PRODUCT_W = sdf_pkg::SAMPLE_W + B_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Track the additions through the pipeline
  logic [1:0] add_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_pipe <= '0;
    end else if (flush) begin
      add_pipe <= '0;
    end else begin
      add_pipe <= {add_pipe[0], add};
    end
  end

  // Multiply conj(a) by b
  product_t product_ii;
  product_t product_qq;
  product_t product_iq;
  product_t product_qi;
  term_t term_re;
  term_t term_im;

  always_ff @(posedge clk) begin
    product_ii <= a.i * b_i;
    product_qq <= a.q * b_q;
    product_iq <= a.i * b_q;
    product_qi <= a.q * b_i;
  end

  always_ff @(posedge clk) begin
    term_re <= TERM_W'(product_ii) + TERM_W'(product_qq);
    term_im <= TERM_W'(product_iq) - TERM_W'(product_qi);
  end

  // Accumulate in two halves
  // The low half's carry reaches the high half one clock later, so a sum is
  // complete two clocks after its last term.
  acc_t addend_re;
  acc_t addend_im;
  logic [LOW_W-1:0] low_re;
  logic [LOW_W-1:0] low_im;
  logic signed [HIGH_W-1:0] high_re;
  logic signed [HIGH_W-1:0] high_im;
  logic carry_re;
  logic carry_im;
  logic [LOW_W:0] low_sum_re;
  logic [LOW_W:0] low_sum_im;

  assign addend_re  = add_pipe[1] ? ACC_W'(term_re) : '0;
  assign addend_im  = add_pipe[1] ? ACC_W'(term_im) : '0;
  assign low_sum_re = {1'b0, low_re} + {1'b0, addend_re[LOW_W-1:0]};
  assign low_sum_im = {1'b0, low_im} + {1'b0, addend_im[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (clear) begin
      low_re   <= '0;
      low_im   <= '0;
      carry_re <= 1'b0;
      carry_im <= 1'b0;
      high_re  <= '0;
      high_im  <= '0;
    end else begin
      low_re   <= low_sum_re[LOW_W-1:0];
      low_im   <= low_sum_im[LOW_W-1:0];
      carry_re <= low_sum_re[LOW_W];
      carry_im <= low_sum_im[LOW_W];
      high_re  <= high_re + addend_re[ACC_W-1:LOW_W] + HIGH_W'(carry_re);
      high_im  <= high_im + addend_im[ACC_W-1:LOW_W] + HIGH_W'(carry_im);
    end
  end

  assign sum_re = {high_re, low_re};
  assign sum_im = {high_im, low_im};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !add_pipe[1])
  else $error("sdf_align_lane: clear while a term is added");
`endif

endmodule
