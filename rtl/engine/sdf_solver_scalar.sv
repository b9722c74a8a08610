// Solver scalar units

module sdf_solver_scalar (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    flush,
    input  logic                        [sdf_pkg::ENERGY_ACC_W-1:0] x_energy,
    input  logic                        [sdf_pkg::ENERGY_ACC_W-1:0] e_energy,
    output sdf_pkg::fp32_t                                          x_energy_conv,
    output sdf_pkg::fp32_t                                          e_energy_conv,
    input  logic                                                    recip_start,
    input  sdf_pkg::fp32_t                                          recip_in,
    output logic                                                    recip_valid,
    output sdf_pkg::fp32_t                                          recip_out,
    input  logic                                                    rsqrt_start,
    input  sdf_pkg::fp32_t                                          rsqrt_in,
    output logic                                                    rsqrt_valid,
    output sdf_pkg::fp32_t                                          rsqrt_out,
    input  logic                                                    scale_start,
    input  sdf_pkg::cfp32_t                                         scale_a,
    input  sdf_pkg::fp32_t                                          scale_s,
    input  sdf_solver_pkg::scale_kind_e                             scale_kind,
    input  sdf_pkg::ws_addr_t                                       scale_tag,
    output logic                                                    scale_busy,
    output logic                                                    scaled_valid,
    output sdf_solver_pkg::scale_kind_e                             scaled_kind,
    output sdf_pkg::ws_addr_t                                       scaled_tag,
    output sdf_pkg::cfp32_t                                         scaled
);

  import sdf_pkg::*;
  import sdf_solver_pkg::*;

  // Integer energies to FP32
  sdf_fp_from_uint #(
      .IN_W(ENERGY_ACC_W)
  ) u_x_energy (
      .clk  (clk),
      .value(x_energy),
      .y    (x_energy_conv)
  );

  sdf_fp_from_uint #(
      .IN_W(ENERGY_ACC_W)
  ) u_e_energy (
      .clk  (clk),
      .value(e_energy),
      .y    (e_energy_conv)
  );

  // Reciprocal and reciprocal square root
  sdf_fp_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .valid_in (recip_start),
      .a        (recip_in),
      .valid_out(recip_valid),
      .y        (recip_out)
  );

  sdf_fp_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .valid_in (rsqrt_start),
      .a        (rsqrt_in),
      .valid_out(rsqrt_valid),
      .y        (rsqrt_out)
  );

  // Scale both parts of a complex value by a real one
  logic [SCALE_LATENCY-2:0] scale_pipe;
  scale_kind_e [SCALE_LATENCY-2:0] kind_pipe;
  ws_addr_t [SCALE_LATENCY-2:0] tag_pipe;

  sdf_fp_mul u_scale_re (
      .clk(clk),
      .a  (scale_a.re),
      .b  (scale_s),
      .y  (scaled.re)
  );

  sdf_fp_mul u_scale_im (
      .clk(clk),
      .a  (scale_a.im),
      .b  (scale_s),
      .y  (scaled.im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_pipe <= '0;
    end else if (flush) begin
      scale_pipe <= '0;
    end else begin
      scale_pipe <= {scale_pipe[SCALE_LATENCY-3:0], scale_start};
    end
  end

  always_ff @(posedge clk) begin
    kind_pipe <= {kind_pipe[SCALE_LATENCY-3:0], scale_kind};
    tag_pipe  <= {tag_pipe[SCALE_LATENCY-3:0], scale_tag};
  end

  assign scale_busy   = scale_pipe != '0;
  assign scaled_valid = scale_pipe[SCALE_LATENCY-2];
  assign scaled_kind  = kind_pipe[SCALE_LATENCY-2];
  assign scaled_tag   = tag_pipe[SCALE_LATENCY-2];

`ifndef SYNTHESIS
  initial begin
    assert (SCALE_LATENCY == MUL_LATENCY + 1)
    else $error("sdf_solver_scalar: SCALE_LATENCY does not match the multiplier");
  end
`endif

endmodule
