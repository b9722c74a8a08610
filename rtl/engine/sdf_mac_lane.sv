// Complex MAC lane

module sdf_mac_lane #(
    parameter  sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB    = CFG.max_basis,
    localparam int unsigned   SEL_W = $clog2(NB + 1)
) (
    input  logic                                   clk,
    input  sdf_pkg::iq_t            [NB-1:0]       phi,
    input  sdf_pkg::iq_t                           x,
    input  sdf_pkg::error_iq_t                     e,
    input  logic                    [SEL_W-1:0]    a_select,
    input  logic                    [SEL_W-1:0]    b_select,
    input  logic                                   clear,
    input  logic                                   add,
    output sdf_basis_pkg::acc_iq_t                 sum
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  localparam int unsigned HIGH_W = ACC_W - ACC_LOW_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_SUM_W-1:0] term_sum_t;
  typedef logic [ACC_LOW_W-1:0] low_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  // Select the operands, phi or x for a and phi or e for b
  iq_t a;
  error_iq_t b;

  always_ff @(posedge clk) begin
    if (32'(a_select) < NB) begin
      a <= phi[a_select];
    end else begin
      a <= x;
    end
    if (32'(b_select) < NB) begin
      b.i <= ERROR_W'(phi[b_select].i);
      b.q <= ERROR_W'(phi[b_select].q);
    end else begin
      b <= e;
    end
  end

  // Multiply conj(a) by b
  product_t product_ii;
  product_t product_qq;
  product_t product_iq;
  product_t product_qi;

  always_ff @(posedge clk) begin
    product_ii <= a.i * b.i;
    product_qq <= a.q * b.q;
    product_iq <= a.i * b.q;
    product_qi <= a.q * b.i;
  end

  term_sum_t term_re;
  term_sum_t term_im;

  always_ff @(posedge clk) begin
    term_re <= TERM_SUM_W'(product_ii) + TERM_SUM_W'(product_qq);
    term_im <= TERM_SUM_W'(product_iq) - TERM_SUM_W'(product_qi);
  end

  // Accumulate in two halves
  // The low half's carry enters the high half one clock later, so a sum is
  // complete one clock after its last addend.
  acc_t addend_re;
  acc_t addend_im;
  low_t low_re;
  low_t low_im;
  high_t high_re;
  high_t high_im;
  logic carry_re;
  logic carry_im;
  logic [ACC_LOW_W:0] low_sum_re;
  logic [ACC_LOW_W:0] low_sum_im;

  assign addend_re = add ? ACC_W'(term_re) : '0;
  assign addend_im = add ? ACC_W'(term_im) : '0;
  assign low_sum_re = {1'b0, low_re} + {1'b0, addend_re[ACC_LOW_W-1:0]};
  assign low_sum_im = {1'b0, low_im} + {1'b0, addend_im[ACC_LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (clear) begin
      low_re <= '0;
      low_im <= '0;
      carry_re <= 1'b0;
      carry_im <= 1'b0;
      high_re <= '0;
      high_im <= '0;
    end else begin
      low_re <= low_sum_re[ACC_LOW_W-1:0];
      low_im <= low_sum_im[ACC_LOW_W-1:0];
      carry_re <= low_sum_re[ACC_LOW_W];
      carry_im <= low_sum_im[ACC_LOW_W];
      high_re <= high_re + addend_re[ACC_W-1:ACC_LOW_W] + HIGH_W'(carry_re);
      high_im <= high_im + addend_im[ACC_W-1:ACC_LOW_W] + HIGH_W'(carry_im);
    end
  end

  assign sum.re = {high_re, low_re};
  assign sum.im = {high_im, low_im};

`ifndef SYNTHESIS
  // Arm the checks after two rising edges
  logic armed;

  sdf_check_arm u_arm (
      .clk  (clk),
      .armed(armed)
  );

  assert property (@(posedge clk) armed && clear |-> !add)
  else $error("sdf_mac_lane: clear and add together");
`endif

endmodule
