// Carrier NCO

module sdf_comb_nco (
    input  logic                                                    clk,
    // Assertions across clocks sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                    hold,
    input  logic                                                    load,
    input  logic [          sdf_pkg::NCO_W-1:0]                     load_phase,
    input  logic [          sdf_pkg::NCO_W-1:0]                     freq,
    output logic [sdf_pkg::SAMPLES_PER_CLK-1:0][sdf_pkg::NCO_W-1:0] phase
);

  import sdf_pkg::*;

  typedef logic [NCO_W-1:0] nco_word_t;

  nco_word_t freq_reg;
  nco_word_t accumulator;

  // Register the frequency word, so a write lands on one clock boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_reg <= '0;
    end else begin
      freq_reg <= freq;
    end
  end

  // Advance two samples per clock from the phase of sample 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator <= '0;
      phase <= '0;
    end else if (hold) begin
      accumulator <= '0;
      phase <= '0;
    end else if (load) begin
      accumulator <= load_phase;
      phase[0] <= accumulator;
      phase[1] <= accumulator + freq_reg;
    end else begin
      accumulator <= accumulator + (freq_reg << 1);
      phase[0] <= accumulator;
      phase[1] <= accumulator + freq_reg;
    end
  end

`ifndef SYNTHESIS
  // Sample 1 is one increment past sample 0
  assert property (@(posedge clk) disable iff (!rst_n) !hold |=> phase[1] == phase[0] + $past(
      freq_reg
  ))
  else $error("sdf_comb_nco: sample phases out of step");

  // A load sets the phase of sample 0 two clocks later
  assert property (@(posedge clk) disable iff (!rst_n) load && !hold ##1 !hold |=> phase[0] == $past(
      load_phase, 2
  ))
  else $error("sdf_comb_nco: loaded phase lost");
`endif

endmodule
