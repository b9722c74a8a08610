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

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;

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

  // Accumulate each part
  sdf_split_acc #(
      .TERM_W(TERM_W),
      .ACC_W (ACC_W)
  ) u_acc_re (
      .clk  (clk),
      .clear(clear),
      .add  (add_pipe[1]),
      .term (term_re),
      .sum  (sum_re)
  );

  sdf_split_acc #(
      .TERM_W(TERM_W),
      .ACC_W (ACC_W)
  ) u_acc_im (
      .clk  (clk),
      .clear(clear),
      .add  (add_pipe[1]),
      .term (term_im),
      .sum  (sum_im)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !add_pipe[1])
  else $error("sdf_align_lane: clear while a term is added");
`endif

endmodule
