// Capture check stand-in for proofs

// The proofs hold for any capture result, so the finish strobe and the outcome
// come from undriven nets that the proof script makes free inputs with
// setundef. The stand-in finishes only a capture that it has loaded.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
module sdf_capture_check (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic              clear,
    input  sdf_pkg::cap_cfg_t cfg,
    input  logic              valid,
    input  logic              last,
    input  sdf_pkg::iq2_t     ref_word,
    input  sdf_pkg::iq2_t     obs_word,
    input  logic              obs_bad,
    input  logic              gain_bad,
    output logic              finish,
    output sdf_pkg::outcome_e outcome
);

  logic finish_free;
  sdf_pkg::outcome_e outcome_free;
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (clear || finish) begin
      running <= 1'b0;
    end else if (load) begin
      running <= 1'b1;
    end
  end

  assign finish  = finish_free && running;
  assign outcome = outcome_free;

endmodule
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
