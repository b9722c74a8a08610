// Eight-phase interpolator

module sdf_align_interp #(
    localparam int unsigned PHASES = sdf_pkg::ALIGN_PHASES,
    localparam int unsigned TAPS   = sdf_pkg::ALIGN_TAPS,
    localparam int unsigned OUT_W  = sdf_pkg::SAMPLE_W + 1
) (
    input  logic                                 clk,
    input  logic                                 advance,
    input  sdf_pkg::iq_t [  TAPS-1:0]            taps,
    output logic signed  [PHASES-1:0][OUT_W-1:0] yf_i,
    output logic signed  [PHASES-1:0][OUT_W-1:0] yf_q
);

  sdf_pkg::sample_t [TAPS-1:0] taps_i;
  sdf_pkg::sample_t [TAPS-1:0] taps_q;

  // Split the taps into rails
  always_comb begin
    for (int unsigned j = 0; j < TAPS; j++) begin
      taps_i[j] = taps[j].i;
      taps_q[j] = taps[j].q;
    end
  end

  sdf_align_interp_rail u_rail_i (
      .clk    (clk),
      .advance(advance),
      .taps   (taps_i),
      .yf     (yf_i)
  );

  sdf_align_interp_rail u_rail_q (
      .clk    (clk),
      .advance(advance),
      .taps   (taps_q),
      .yf     (yf_q)
  );

endmodule
