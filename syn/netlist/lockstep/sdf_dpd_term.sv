// DPD term netlist beside its RTL

module sdf_dpd_term (
    input  logic                                          clk,
    input  sdf_pkg::lut_entry_t                           entry_low,
    input  sdf_pkg::lut_entry_t                           entry_high,
    input  logic                [sdf_dpd_pkg::FRAC_W-1:0] fraction,
    input  sdf_pkg::iq_t                                  sample,
    output logic signed         [sdf_dpd_pkg::TERM_W-1:0] term_i,
    output logic signed         [sdf_dpd_pkg::TERM_W-1:0] term_q
);

  // The term has no reset, so the comparison starts once its pipeline has filled from the inputs
  localparam int unsigned FILL_CLOCKS = 32;

  logic signed [sdf_dpd_pkg::TERM_W-1:0] netlist_i, netlist_q;
  int unsigned clocks = 0;

  sdf_dpd_term__rtl u_rtl (
      .clk       (clk),
      .entry_low (entry_low),
      .entry_high(entry_high),
      .fraction  (fraction),
      .sample    (sample),
      .term_i    (term_i),
      .term_q    (term_q)
  );

  sdf_dpd_term__netlist u_netlist (
      .clk       (clk),
      .entry_low (entry_low),
      .entry_high(entry_high),
      .fraction  (fraction),
      .sample    (sample),
      .term_i    (netlist_i),
      .term_q    (netlist_q)
  );

  // Compare the outputs on every clock after the fill
  // This is a plain always block, because the count must start from its declared value.
  always @(posedge clk) begin
    if (clocks < FILL_CLOCKS) begin
      clocks <= clocks + 1;
    end else if (netlist_i !== term_i || netlist_q !== term_q) begin
      $error("lockstep: sdf_dpd_term netlist %h %h, RTL %h %h", netlist_i, netlist_q, term_i, term_q);
    end
  end

endmodule
