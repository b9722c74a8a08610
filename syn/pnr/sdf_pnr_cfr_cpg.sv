// CFR pulse generator of three carriers

module sdf_pnr_cfr_cpg #(
    localparam int unsigned CARRIERS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic start_slot,
    input logic load,
    input sdf_pkg::cancel_iq_t [CARRIERS-1:0] gamma_in,
    input sdf_pkg::pulse_coef_t [CARRIERS-1:0][sdf_pkg::PULSE_HALF-1:0] pulse_table,
    output logic active,
    output sdf_cfr_stage_pkg::product_iq_t [CARRIERS-1:0][sdf_pkg::SAMPLES_PER_CLK-1:0] product
);

  sdf_pkg::cancel_iq_t [sdf_pkg::NUM_CARRIERS-1:0] gamma_all;
  sdf_pkg::pulse_table_t table_all;

  // The silent carriers' outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  sdf_cfr_stage_pkg::cpg_product_t product_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // Connect carriers 0 to 2 and silence carrier 3
  // A zero coefficient and a zero pulse leave the silent carrier's multipliers
  // and table reads constant, so synthesis removes them.
  always_comb begin
    gamma_all = '0;
    table_all = '0;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      gamma_all[carrier] = gamma_in[carrier];
      table_all[carrier] = pulse_table[carrier];
    end
  end

  sdf_cfr_cpg u_cpg (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (start),
      .start_slot (start_slot),
      .load       (load),
      .gamma_in   (gamma_all),
      .pulse_table(table_all),
      .active     (active),
      .product    (product_all)
  );

  assign product = product_all[CARRIERS-1:0];

endmodule
