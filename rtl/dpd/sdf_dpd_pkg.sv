// DPD constants

package sdf_dpd_pkg;

  // Actuator pipeline, clocks from the input register to the output register
  localparam int unsigned ACTUATOR_LATENCY = 22;

  // Register stages of the actuator, counted from the input register
  localparam int unsigned STAGE_AMP = 11;
  localparam int unsigned STAGE_REQ = 12;
  localparam int unsigned STAGE_GAIN = 17;

  // Clocks from lut_rd_req_t to the matching lut_rd_rsp_t
  localparam int unsigned LUT_READ_LATENCY = 2;
  localparam int unsigned STAGE_RSP = STAGE_REQ + LUT_READ_LATENCY;

  // Amplitude and LUT addressing
  localparam int unsigned AMP_W = 16;
  localparam int unsigned AMP_CLAMP_W = 15;
  localparam int unsigned FRAC_W = 9;

  // LUT entries are Q2.16, so unity is 2^16
  localparam int unsigned LUT_FRAC_W = 16;

  // Complex products and their sum over the terms
  localparam int unsigned PRODUCT_W = sdf_pkg::SAMPLE_W + sdf_pkg::LUT_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned SUM_W = TERM_W + 5;

  // Clocks from a swap request to the flip of the bank select
  localparam int unsigned SWAP_FLIP_CLOCKS = sdf_pkg::LUT_ENTRIES + 1;

  // Rollback copy, one word per entry index holding all terms, split over two macros
  localparam int unsigned COPY_MACROS = 2;
  localparam int unsigned TERMS_PER_MACRO = sdf_pkg::DPD_TERMS / COPY_MACROS;

  // Host and engine word address {window, term, entry, part}
  localparam int unsigned PART_BIT = 0;
  localparam int unsigned ENTRY_LSB = 1;
  localparam int unsigned TERM_LSB = ENTRY_LSB + sdf_pkg::LUT_ADDR_W;
  localparam int unsigned TERM_ADDR_W = 4;
  localparam int unsigned WINDOW_BIT = TERM_LSB + TERM_ADDR_W;
  localparam int unsigned WINDOW_ADDR_W = WINDOW_BIT + 1;

  // Power monitor and protection
  localparam int unsigned PROTECT_LATENCY = 9;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned WINDOW_LOG2_MIN = 1;
  localparam int unsigned WINDOW_LOG2_MAX = 24;
  localparam int unsigned WINDOW_COUNT_W = WINDOW_LOG2_MAX - 1;
  localparam int unsigned POWER_SUM_W = POWER_W + WINDOW_LOG2_MAX;
  localparam int unsigned GAIN_FRAC_W = 16;
  localparam int unsigned GAIN_W = GAIN_FRAC_W + 1;
  localparam int unsigned RAMP_LEN_W = 16;

endpackage
