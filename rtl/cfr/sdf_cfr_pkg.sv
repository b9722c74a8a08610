// CFR constants

package sdf_cfr_pkg;

  // Clocks from a sample at the stage input to its peak record
  localparam int unsigned PEAK_LATENCY = 38;

  // Peak detector sizes
  localparam int unsigned PEAK_POINTS = 8;
  localparam int unsigned PEAK_VALUE_W = 17;
  localparam int unsigned PEAK_POWER_W = 34;
  localparam int unsigned PEAK_FRAC_W = 18;
  localparam int unsigned PULSE_LEN_MIN = 2;
  localparam int unsigned PULSE_LEN_MAX = 16;

  typedef logic signed [PEAK_VALUE_W-1:0] peak_value_t;

  typedef struct packed {
    peak_value_t q;
    peak_value_t i;
  } peak_iq_t;

  typedef logic [PEAK_POWER_W-1:0] peak_power_t;

  // Best local maximum of one input sample
  typedef struct packed {
    logic valid;
    peak_power_t power;
    peak_iq_t value;
  } peak_cand_t;

  // Peak left after the merge, at most one per clock
  typedef struct packed {
    logic valid;
    logic slot;
    peak_power_t power;
    peak_iq_t value;
  } peak_survivor_t;

endpackage
