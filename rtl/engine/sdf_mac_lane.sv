// Complex MAC lane

module sdf_mac_lane #(
    parameter  sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB    = CFG.max_basis,
    localparam int unsigned   SEL_W = $clog2(NB + 1)
) (
    input  logic                               clk,
    input  sdf_pkg::iq_t           [   NB-1:0] phi,
    input  sdf_pkg::iq_t                       x,
    input  sdf_pkg::error_iq_t                 e,
    input  logic                   [SEL_W-1:0] a_select,
    input  logic                   [SEL_W-1:0] b_select,
    input  logic                               clear,
    input  logic                               add,
    output sdf_basis_pkg::acc_iq_t             sum
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_SUM_W-1:0] term_sum_t;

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

  // Accumulate each part
  sdf_split_acc #(
      .TERM_W(TERM_SUM_W),
      .ACC_W (ACC_W),
      .LOW_W (ACC_LOW_W)
  ) u_acc_re (
      .clk  (clk),
      .clear(clear),
      .add  (add),
      .term (term_re),
      .sum  (sum.re)
  );

  sdf_split_acc #(
      .TERM_W(TERM_SUM_W),
      .ACC_W (ACC_W),
      .LOW_W (ACC_LOW_W)
  ) u_acc_im (
      .clk  (clk),
      .clear(clear),
      .add  (add),
      .term (term_im),
      .sum  (sum.im)
  );

endmodule
