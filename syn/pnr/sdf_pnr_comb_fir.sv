// Combiner FIR section with packed taps

module sdf_pnr_comb_fir #(
    parameter  int unsigned FILTER   = 0,
    parameter  int unsigned NUM_TAPS = 11,
    parameter  int unsigned OUT_W    = 18,
    localparam int unsigned IN_W     = sdf_comb_table_pkg::FILTER_IN_W[FILTER]
) (
    input  logic                                 clk,
    input  logic signed [NUM_TAPS-1:0][IN_W-1:0] taps,
    output logic signed [   OUT_W-1:0]           result
);

  logic signed [IN_W-1:0] tap_array[NUM_TAPS];

  // Unpack the taps
  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
    assign tap_array[tap] = taps[tap];
  end

  sdf_comb_fir #(
      .FILTER  (FILTER),
      .NUM_TAPS(NUM_TAPS),
      .OUT_W   (OUT_W)
  ) u_fir (
      .clk   (clk),
      .taps  (tap_array),
      .result(result)
  );

endmodule
