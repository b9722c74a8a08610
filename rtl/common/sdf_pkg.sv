// Silkeborg-DFE shared definitions

package sdf_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned num_branches;
    int unsigned num_carriers;
    int unsigned num_cfr_stages;
    int unsigned num_cpg;
    int unsigned pulse_span;
    int unsigned dpd_terms;
    int unsigned mem_depth;
    int unsigned lut_entries;
    int unsigned max_basis;
    int unsigned max_capture;
    int unsigned mac_lanes;
    int unsigned apb_addr_w;
  } cfg_t;

  // The struct types below are sized by these constants, so the matching
  // cfg_t fields are checked against them where the structs are used.
  localparam int unsigned MAX_BRANCHES = 4;
  localparam int unsigned NUM_CARRIERS = 4;
  localparam int unsigned NUM_CFR_STAGES = 2;
  localparam int unsigned NUM_CPG = 8;
  localparam int unsigned PULSE_SPAN = 64;
  localparam int unsigned DPD_TERMS = 12;
  localparam int unsigned MEM_DEPTH = 4;
  localparam int unsigned LUT_ENTRIES = 64;
  localparam int unsigned NUM_GROUPS = 2;

  localparam cfg_t CFG_DEFAULT = '{
      num_branches: 4,
      num_carriers: NUM_CARRIERS,
      num_cfr_stages: NUM_CFR_STAGES,
      num_cpg: NUM_CPG,
      pulse_span: PULSE_SPAN,
      dpd_terms: DPD_TERMS,
      mem_depth: MEM_DEPTH,
      lut_entries: LUT_ENTRIES,
      max_basis: 24,
      max_capture: 8192,
      mac_lanes: 32,
      apb_addr_w: 18
  };

  localparam cfg_t CFG_ONE_BRANCH = '{
      num_branches: 1,
      num_carriers: NUM_CARRIERS,
      num_cfr_stages: NUM_CFR_STAGES,
      num_cpg: NUM_CPG,
      pulse_span: PULSE_SPAN,
      dpd_terms: DPD_TERMS,
      mem_depth: MEM_DEPTH,
      lut_entries: LUT_ENTRIES,
      max_basis: 24,
      max_capture: 8192,
      mac_lanes: 32,
      apb_addr_w: 18
  };

  // Samples
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned SAMPLES_PER_CLK = 2;
  localparam int unsigned CADENCE = 3;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } iq_t;

  // Element 0 is the earlier sample of the clock
  typedef iq_t [SAMPLES_PER_CLK-1:0] iq2_t;

  localparam int unsigned CADENCE_W = 2;
  typedef logic [CADENCE_W-1:0] cadence_t;

  // Carrier phase words forwarded to the CFR (upper bits of each NCO phase)
  localparam int unsigned NCO_W = 32;
  localparam int unsigned CFR_PHASE_W = 16;
  typedef logic [CFR_PHASE_W-1:0] cfr_phase_t;

  localparam int unsigned ENERGY_W = 32;
  typedef logic [ENERGY_W-1:0] energy_t;

  // Combiner to CFR, and between CFR stages
  typedef struct packed {
    iq2_t x;
    iq2_t x0;
    cfr_phase_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] phase;
    energy_t [NUM_CARRIERS-1:0] energy;
    logic [NUM_CARRIERS-1:0] enable;
    logic [NUM_CARRIERS-1:0] group;
  } comb_out_t;

  // Per-carrier baseband cancellation signal of the CFR stages
  localparam int unsigned CANCEL_W = 18;

  typedef struct packed {
    logic signed [CANCEL_W-1:0] q;
    logic signed [CANCEL_W-1:0] i;
  } cancel_iq_t;

  typedef cancel_iq_t [NUM_CARRIERS-1:0][SAMPLES_PER_CLK-1:0] cancel_t;

  // Composite before the first CFR stage, for the group split of later stages
  typedef struct packed {
    iq2_t x;
    iq2_t x0;
  } cfr_raw_t;

  // Energy that the earlier CFR stages charged on the peak of a clock
  localparam int unsigned CHARGE_W = 42;
  typedef logic [CHARGE_W-1:0] charge_t;

  typedef struct packed {
    cfr_raw_t raw;
    comb_out_t main;
    cancel_t cancel;
    charge_t [NUM_CARRIERS-1:0] charge;
    charge_t [NUM_CARRIERS-1:0] spill;
  } cfr_bus_t;

  // CFR peak record: the peak sits in sample slot `slot` of the stage input
  // clock that came sdf_cfr_pkg::PEAK_LATENCY clocks before the record
  typedef struct packed {
    logic valid;
    logic slot;
    logic owner;
    cancel_iq_t [NUM_GROUPS-1:0] alpha;
  } peak_t;

  // Sine and cosine generator latency in clocks
  localparam int unsigned SINCOS_LATENCY = 4;
  localparam int unsigned SINCOS_W = 16;

  // Pulse tables: real symmetric half, entry k is the pulse at offset +-k
  localparam int unsigned PULSE_HALF = PULSE_SPAN / 2;
  localparam int unsigned PULSE_W = 16;
  typedef logic signed [PULSE_W-1:0] pulse_coef_t;
  typedef pulse_coef_t [NUM_CARRIERS-1:0][PULSE_HALF-1:0] pulse_table_t;

  // Spill energy of one carrier's pulse in another carrier's band and the cross-term bound there
  localparam int unsigned SPILL_W = 16;
  typedef struct packed {
    logic [SPILL_W-1:0] cross_bound;
    logic [SPILL_W-1:0] spill;
  } spill_entry_t;
  typedef spill_entry_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] spill_table_t;

  // DPD LUT reads: entries index and index + 1 of every term, both samples
  localparam int unsigned LUT_W = 18;
  localparam int unsigned LUT_ADDR_W = 6;
  localparam int unsigned LAG_W = 2;

  typedef struct packed {
    logic signed [LUT_W-1:0] q;
    logic signed [LUT_W-1:0] i;
  } lut_entry_t;

  typedef logic [LUT_ADDR_W-1:0] lut_index_t;

  // Held node of a table, from 0 to LUT_ENTRIES
  typedef logic [LUT_ADDR_W:0] held_node_t;
  typedef held_node_t [DPD_TERMS-1:0] lut_held_t;

  typedef struct packed {lut_index_t [SAMPLES_PER_CLK-1:0][DPD_TERMS-1:0] index;} lut_rd_req_t;

  typedef struct packed {
    lut_entry_t [SAMPLES_PER_CLK-1:0][DPD_TERMS-1:0][1:0] entry;
    logic bypass;
    logic bank;
  } lut_rd_rsp_t;

  // Register and memory windows behind the register file
  localparam int unsigned MEM_ADDR_W = 16;
  localparam int unsigned DATA_W = 32;

  typedef struct packed {
    logic valid;
    logic write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
  } mem_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [DATA_W-1:0] rdata;
  } mem_rsp_t;

  // Register fields of one branch
  typedef struct packed {
    logic enable;
    logic group;
    logic [15:0] gain;
    logic [NCO_W-1:0] freq;
    logic [15:0] evm_budget;
    logic [15:0] cfr_weight;
    logic [15:0] pulse_energy;
    logic [3:0] meter_window;
  } carrier_cfg_t;

  typedef struct packed {
    logic [15:0] threshold;
    logic [4:0] pulse_len;
    logic [15:0] budget_share;
    logic [4:0] leak_shift;
    logic [NUM_GROUPS-1:0][3:0] guaranteed;
  } cfr_stage_cfg_t;

  typedef struct packed {
    logic [LAG_W-1:0] mem_lag;
    logic [LAG_W-1:0] env_lag;
  } dpd_term_cfg_t;

  typedef struct packed {
    logic [4:0]  window_log2;
    logic [31:0] mean_limit;
    logic [31:0] peak_limit;
    logic [15:0] ramp_len;
  } protect_cfg_t;

  typedef struct packed {
    logic [4:0] window_log2;
    logic [NUM_GROUPS-1:0][31:0] limit;
  } group_limit_cfg_t;

  typedef struct packed {
    logic soft_reset;
    carrier_cfg_t [NUM_CARRIERS-1:0] carrier;
    cfr_stage_cfg_t [NUM_CFR_STAGES-1:0] cfr;
    dpd_term_cfg_t [DPD_TERMS-1:0] dpd_term;
    protect_cfg_t protect;
    group_limit_cfg_t group_limit;
    logic [NUM_CARRIERS-1:0][NCO_W-1:0] nco_phase;
    spill_table_t cfr_spill;
    logic [NUM_CARRIERS-1:0] cfr_spill_stale;
  } branch_cfg_t;

  // Single-clock commands from the register file
  typedef struct packed {
    logic swap;
    logic rollback;
    logic trip_clear;
    logic [NUM_GROUPS-1:0] group_trip_clear;
    logic [NUM_CARRIERS-1:0] nco_sync;
  } branch_cmd_t;

  // Single-clock events, counted or made sticky in the register file
  typedef struct packed {
    logic [NUM_CARRIERS-1:0] underflow;
    logic sum_saturation;
    logic [NUM_GROUPS-1:0] group_trip;
    logic [NUM_CFR_STAGES-1:0][NUM_GROUPS-1:0] peak_drop;
    logic [NUM_CFR_STAGES-1:0][NUM_CARRIERS-1:0] budget_refusal;
    logic dpd_saturation;
    logic swap_done;
    logic trip;
  } branch_evt_t;

  // Levels read back over APB
  typedef struct packed {
    logic [NUM_CARRIERS-1:0][31:0] carrier_power;
    logic [NUM_GROUPS-1:0][31:0] group_power;
    logic [NUM_GROUPS-1:0] group_tripped;
    logic [31:0] mean_power;
    logic [31:0] peak_power;
    logic tripped;
    logic swap_busy;
    logic active_bank;
    logic bypass;
    logic rollback_valid;
    logic rollback_bypass;
    logic gain_unity;
  } branch_stat_t;

  // Adaptation engine sizes
  localparam int unsigned MAX_BASIS_LIMIT = 40;
  localparam int unsigned MAX_CAPTURE_LIMIT = 8192;
  localparam int unsigned ALIGN_LANES = 16;
  localparam int unsigned ALIGN_WINDOW = 2048;
  localparam int unsigned ALIGN_PHASES = 8;
  localparam int unsigned ALIGN_TAPS = 8;
  localparam int unsigned MAX_POWER = 7;
  localparam int unsigned BASIS_INDEX_W = $clog2(MAX_BASIS_LIMIT);
  localparam int unsigned BASIS_COUNT_W = $clog2(MAX_BASIS_LIMIT + 1);
  localparam int unsigned TERM_INDEX_W = 4;
  localparam int unsigned BASIS_POWER_W = 3;
  localparam int unsigned BRANCH_INDEX_W = $clog2(MAX_BRANCHES);

  // Follow the polynomial this many nodes past a build's fit node, then hold.
  // The signal outside the capture has larger peaks, and a gain held flat
  // just above the fit node costs ACLR on them.
  localparam int unsigned LUT_NODE_MARGIN = 12;

  // Clamped LUT entries of one build, at most 12 x 64
  localparam int unsigned CLAMP_COUNT_W = 10;

  // Capture buffer read port, answered CAP_READ_LATENCY clocks later
  localparam int unsigned CAP_WORDS = MAX_CAPTURE_LIMIT / SAMPLES_PER_CLK;
  localparam int unsigned CAP_ADDR_W = $clog2(CAP_WORDS);
  localparam int unsigned CAP_READ_LATENCY = 2;

  typedef logic [CAP_ADDR_W-1:0] cap_addr_t;

  typedef struct packed {
    logic valid;
    logic buffer;
    cap_addr_t ref_addr;
    cap_addr_t obs_addr;
  } cap_rd_req_t;

  typedef struct packed {
    logic valid;
    iq2_t ref_word;
    iq2_t obs_word;
  } cap_rd_rsp_t;

  // Single precision, real part in the lower word
  typedef logic [31:0] fp32_t;

  typedef struct packed {
    fp32_t im;
    fp32_t re;
  } cfp32_t;

  // Workspace, one complex single-precision word per address
  localparam int unsigned WS_DEPTH = 1024;
  localparam int unsigned WS_ADDR_W = $clog2(WS_DEPTH);
  localparam int unsigned WS_GRAM_BASE = 0;
  localparam int unsigned WS_CORR_BASE = 820;
  localparam int unsigned WS_FORWARD_BASE = 860;
  localparam int unsigned WS_STEP_BASE = 900;
  localparam int unsigned WS_COEF_BASE = 940;
  localparam int unsigned WS_GAIN_CORR_BASE = 980;
  localparam int unsigned WS_SCRATCH_BASE = 1020;
  localparam int unsigned WS_READ_LATENCY = 1;

  // Address bit 0 picks the bank, so the accumulator can write two words per clock
  localparam int unsigned WS_BANKS = 2;
  localparam int unsigned WS_BANK_DEPTH = WS_DEPTH / WS_BANKS;

  typedef logic [WS_ADDR_W-1:0] ws_addr_t;

  typedef struct packed {
    logic valid;
    logic write;
    ws_addr_t addr;
    cfp32_t wdata;
  } ws_req_t;

  typedef struct packed {
    logic   valid;
    cfp32_t rdata;
  } ws_rsp_t;

  // Coefficient store: branch, half (current or previous) and term
  localparam int unsigned COEF_WORDS = MAX_BRANCHES * 2 * MAX_BASIS_LIMIT;
  localparam int unsigned COEF_ADDR_W = $clog2(COEF_WORDS);

  // Basis table entry and engine settings taken at slot start
  typedef struct packed {
    logic [TERM_INDEX_W-1:0]  term;
    logic [BASIS_POWER_W-1:0] power;
  } basis_term_t;

  localparam int unsigned LAG_FIRST_W = 8;
  localparam int unsigned LAG_BLOCKS_W = 4;
  localparam int unsigned QUALITY_W = 16;
  localparam int unsigned FLOOR_LOG2_W = 6;
  localparam int unsigned HELD_EIGHTHS_W = 12;
  localparam int unsigned ENVELOPE_LAG_W = 9;

  // Delay of a branch in eighths, held between slots
  typedef struct packed {
    logic valid;
    logic [HELD_EIGHTHS_W-1:0] eighths;
  } held_lag_t;

  // The probe flags lead the struct, so every other field keeps its bit position
  typedef struct packed {
    logic [MAX_BRANCHES-1:0] held_probe;
    held_lag_t [MAX_BRANCHES-1:0] held_lag;
    basis_term_t [MAX_BASIS_LIMIT-1:0] basis;
    logic [BASIS_COUNT_W-1:0] basis_count;
    logic [LAG_FIRST_W-1:0] lag_first;
    logic [LAG_BLOCKS_W-1:0] lag_blocks;
    logic [QUALITY_W-1:0] quality;
    logic [FLOOR_LOG2_W-1:0] diag_floor_log2;
    fp32_t lambda;
    fp32_t mu;
    fp32_t pivot_fraction;
    fp32_t step_limit;
    fp32_t error_ratio;
    cfp32_t gain_target;
  } eng_cfg_t;

  // Outcome of a slot or a build
  typedef enum logic [3:0] {
    OUTCOME_OK = 4'd0,
    OUTCOME_ILL_CONDITIONED = 4'd1,
    OUTCOME_DIVERGING = 4'd2,
    OUTCOME_ALIGN_WEAK = 4'd3,
    OUTCOME_ALIGN_EDGE = 4'd4,
    OUTCOME_ERROR_GREW = 4'd5,
    OUTCOME_BAD_SETTINGS = 4'd6,
    OUTCOME_COEF_INVALID = 4'd7,
    OUTCOME_NO_BUFFER = 4'd8,
    OUTCOME_CLIPPED = 4'd9,
    OUTCOME_LOW_POWER = 4'd10,
    OUTCOME_TRIPPED = 4'd11,
    OUTCOME_CANCELLED = 4'd12,
    OUTCOME_TIMEOUT = 4'd13,
    OUTCOME_OBS_INVALID = 4'd14,
    OUTCOME_GAIN_CHANGED = 4'd15
  } outcome_e;

  // Solver operations
  typedef enum logic [1:0] {
    OP_SOLVE = 2'd0,
    OP_LOAD = 2'd1,
    OP_COMMIT = 2'd2,
    OP_ROLLBACK = 2'd3
  } eng_op_e;

  // Sequencer to a unit: start is a single-clock strobe
  typedef struct packed {
    logic start;
    eng_op_e op;
    logic cancel;
    logic [BRANCH_INDEX_W-1:0] branch;
    logic buffer;
    logic [CAP_ADDR_W:0] capture_words;
  } eng_start_t;

  // Unit to sequencer: done is a single-clock strobe
  typedef struct packed {
    logic done;
    outcome_e outcome;
  } eng_done_t;

  // Alignment result
  localparam int unsigned DELAY_W = 12;
  localparam int unsigned INV_GAIN_W = 18;
  localparam int unsigned INV_GAIN_SHIFT_W = 6;
  localparam int unsigned ALIGN_ACC_W = 48;

  typedef struct packed {
    logic ambiguous;
    logic held;
    logic [ENVELOPE_LAG_W-1:0] envelope_lag;
    logic [DELAY_W-1:0] delay_eighths;
    logic signed [INV_GAIN_W-1:0] inv_gain_i;
    logic signed [INV_GAIN_W-1:0] inv_gain_q;
    logic [INV_GAIN_SHIFT_W-1:0] inv_gain_shift;
    fp32_t inv_gain_re;
    fp32_t inv_gain_im;
  } align_result_t;

  // Aligned stream to the accumulator, one sample per clock
  localparam int unsigned ERROR_W = 18;

  typedef struct packed {
    logic signed [ERROR_W-1:0] q;
    logic signed [ERROR_W-1:0] i;
  } error_iq_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    iq_t x;
    error_iq_t e;
  } aligned_t;

  // Accumulator results kept as integers
  localparam int unsigned GRAM_ACC_W = 48;
  localparam int unsigned ENERGY_ACC_W = 50;

  typedef struct packed {
    lut_index_t peak_node;
    logic [ENERGY_ACC_W-1:0] x_energy;
    logic [ENERGY_ACC_W-1:0] e_energy;
    logic [MAX_BASIS_LIMIT-1:0][FLOOR_LOG2_W-1:0] diag_log2;
  } accum_result_t;

  // Coefficient state of one branch, kept by the solver
  typedef struct packed {
    logic  coef_valid;
    logic  previous_valid;
    logic  compare_pending;
    logic  current_half;
    fp32_t error_ref;
  } coef_state_t;

  // Per-branch engine readback, assembled by the job sequencer
  typedef struct packed {
    outcome_e outcome;
    logic [15:0] outcome_count;
    logic [CLAMP_COUNT_W-1:0] clamped;
    align_result_t align;
    logic [ENERGY_ACC_W-1:0] x_energy;
    logic [ENERGY_ACC_W-1:0] e_energy;
    fp32_t normalized_error;
    logic build_busy;
    coef_state_t coef;
  } eng_branch_stat_t;


  // Observation scheduler settings, taken at each slot boundary
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned BOUND_W = 4;
  localparam int unsigned SLOT_LEN_W = 20;
  localparam int unsigned SETTLE_W = 16;

  typedef struct packed {
    logic [MAX_BRANCHES-1:0] enable;
    logic [MAX_BRANCHES-1:0][WEIGHT_W-1:0] weight;
    logic [BOUND_W-1:0] bound;
    logic [SLOT_LEN_W-1:0] slot_len;
    logic [SETTLE_W-1:0] settle;
  } sched_cfg_t;

  // Sequencer to scheduler: decide is a single-clock strobe at a slot boundary
  typedef struct packed {
    logic decide;
    logic [MAX_BRANCHES-1:0] request;
  } sched_req_t;

  // Scheduler to sequencer: valid is a single-clock strobe answering one decide
  typedef struct packed {
    logic valid;
    logic grant;
    logic [BRANCH_INDEX_W-1:0] branch;
  } sched_rsp_t;

  // Capture settings
  localparam int unsigned CLIP_COUNT_W = 16;
  localparam int unsigned CAP_FLOOR_W = 32;

  typedef struct packed {
    logic [CAP_ADDR_W:0] capture_words;
    logic [SAMPLE_W-1:0] clip_level;
    logic [CLIP_COUNT_W-1:0] clip_limit;
    logic [CAP_FLOOR_W-1:0] ref_floor;
    logic [CAP_FLOOR_W-1:0] obs_floor;
    logic hold;
  } cap_cfg_t;

  // Capture buffer states
  typedef enum logic [2:0] {
    CAP_FREE = 3'd0,
    CAP_FILLING = 3'd1,
    CAP_FULL = 3'd2,
    CAP_CONSUMING = 3'd3,
    CAP_HELD = 3'd4
  } cap_state_e;

  // Sequencer to capture: single-clock strobes on the named buffer
  typedef struct packed {
    logic consume;
    logic retire;
    logic buffer;
  } cap_ctrl_t;

  // Capture buffer state, live
  typedef struct packed {
    cap_state_e [1:0] state;
    logic [1:0][BRANCH_INDEX_W-1:0] branch;
  } cap_stat_t;

  // Sequencer to the engine units
  typedef struct packed {
    sched_req_t sched;
    eng_start_t capture;
    cap_ctrl_t  cap_ctrl;
    eng_start_t align;
    eng_start_t accum;
    eng_start_t solver;
    eng_start_t build;
  } eng_cmd_t;

  // Engine units to the sequencer
  typedef struct packed {
    sched_rsp_t sched;
    eng_done_t capture;
    cap_stat_t cap_stat;
    eng_done_t align;
    eng_done_t accum;
    eng_done_t solver;
    eng_done_t build;
    logic [CLAMP_COUNT_W-1:0] build_clamped;
  } eng_evt_t;

  // Sequencer to one branch's coefficient bank: single-clock strobes
  typedef struct packed {
    logic swap;
    logic rollback;
  } eng_bank_cmd_t;

  // Held delay updates of one branch, single-clock with its outcome record
  typedef struct packed {
    logic probe;
    logic solver_diverging;
  } eng_slot_end_t;

  // Single-clock engine events of one branch, made sticky in the register file
  typedef struct packed {
    logic outcome;
    logic swap;
    logic rollback;
  } eng_branch_evt_t;

  // Slot state read back over APB
  typedef struct packed {
    logic busy;
    logic [BRANCH_INDEX_W-1:0] branch;
    logic [15:0] slot_count;
  } eng_slot_stat_t;

endpackage
