// Accumulator constants

package sdf_basis_pkg;

  // Basis generator, clocks from the sample register to the basis terms
  localparam int unsigned GEN_LATENCY = 26;

  // Basis generator, clocks from the sample register to the amplitude
  localparam int unsigned AMP_LATENCY = 11;

  // Lane stages from the basis terms to the accumulator input
  localparam int unsigned LANE_LATENCY = 3;

  // Integer to FP32 conversion
  localparam int unsigned CONVERT_LATENCY = 4;

  // Stream samples that only fill the lag lines at the start of every pass
  localparam int unsigned WARMUP = sdf_pkg::MEM_DEPTH - 1;

  // Amplitude and powers
  localparam int unsigned AMP_W = 15;
  localparam int unsigned POWER_W = 18;
  localparam int unsigned POWER_FRAC_W = 17;
  localparam int unsigned POWER_ROUND_SHIFT = 15;
  localparam int unsigned NUM_POWERS = sdf_pkg::MAX_POWER + 1;

  // Lane operands and sums
  localparam int unsigned PRODUCT_W = sdf_pkg::SAMPLE_W + sdf_pkg::ERROR_W;
  localparam int unsigned TERM_SUM_W = PRODUCT_W + 1;
  localparam int unsigned ACC_W = sdf_pkg::GRAM_ACC_W;
  localparam int unsigned ACC_LOW_W = ACC_W / 2;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } acc_iq_t;

  // Sample tags carried beside the datapath
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic use_sample;
  } tag_t;

  // Kinds of sum in index order
  typedef enum logic [2:0] {
    SUM_GRAM,
    SUM_CORR,
    SUM_GAIN,
    SUM_ENERGY,
    SUM_NONE
  } sum_kind_e;

  // One entry of the sum list
  typedef struct packed {
    sum_kind_e kind;
    logic [sdf_pkg::BASIS_INDEX_W-1:0] row;
    logic [sdf_pkg::BASIS_INDEX_W-1:0] column;
    sdf_pkg::ws_addr_t addr;
  } sum_entry_t;

endpackage
