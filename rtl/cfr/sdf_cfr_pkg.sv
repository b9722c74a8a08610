// CFR constants

package sdf_cfr_pkg;

  // Clocks from a sample at the stage input to its peak record
  localparam int unsigned PEAK_LATENCY = 40;

endpackage
