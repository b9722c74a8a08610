// Register file constants

package sdf_ctrl_pkg;

  import sdf_pkg::*;

  // APB request as seen by the register file
  localparam int unsigned APB_ADDR_W = 18;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned PROT_W = 3;

  typedef struct packed {
    logic valid;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] strb;
    logic [PROT_W-1:0] prot;
  } apb_req_t;

  // Host window protection: privileged (pprot[0]) and secure (pprot[1] low)
  localparam logic [1:0] HOST_PROT = 2'b01;

  // Block decode
  localparam int unsigned BLOCK_WORD_W = 10;
  localparam int unsigned BRANCH_W = $clog2(MAX_BRANCHES);
  localparam int unsigned CARRIER_W = $clog2(NUM_CARRIERS);
  localparam int unsigned PULSE_ENTRY_W = $clog2(PULSE_HALF);
  localparam int unsigned LUT_WORD_W = 12;
  localparam int unsigned CAR_REG_W = 3;

  typedef logic [BLOCK_WORD_W-1:0] block_word_t;

  // Global registers
  localparam block_word_t GLOBAL_ID = 'h0;
  localparam block_word_t GLOBAL_VERSION = 'h1;
  localparam block_word_t GLOBAL_BUILD0 = 'h2;
  localparam block_word_t GLOBAL_BUILD1 = 'h3;
  localparam block_word_t GLOBAL_BUILD2 = 'h4;
  localparam block_word_t GLOBAL_BUILD3 = 'h5;
  localparam block_word_t GLOBAL_IRQ_STATUS = 'h8;
  localparam block_word_t GLOBAL_SCRATCH = 'h9;
  localparam block_word_t GLOBAL_NCO_SYNC = 'hc;

  // NCO_SYNC fields
  localparam int unsigned SYNC_BRANCH = 0;
  localparam int unsigned SYNC_CARRIER = 8;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5344_4645;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Branch registers, as word offsets in the branch block
  localparam block_word_t BR_CTRL = 'h00;
  localparam block_word_t BR_CMD = 'h01;
  localparam block_word_t BR_STATUS = 'h02;
  localparam block_word_t BR_GROUP = 'h03;
  localparam block_word_t BR_EVT_FLAG = 'h04;
  localparam block_word_t BR_EVT_ENABLE = 'h05;
  localparam block_word_t BR_EVT_PENDING = 'h06;
  localparam block_word_t BR_CFR = 'h08;
  localparam block_word_t BR_DPD_LAG = 'h10;
  localparam block_word_t BR_PROT_WINDOW = 'h20;
  localparam block_word_t BR_PROT_MEAN_LIMIT = 'h21;
  localparam block_word_t BR_PROT_PEAK_LIMIT = 'h22;
  localparam block_word_t BR_PROT_RAMP = 'h23;
  localparam block_word_t BR_GLIM_WINDOW = 'h24;
  localparam block_word_t BR_GLIM_LIMIT = 'h25;
  localparam block_word_t BR_MEAN_POWER = 'h28;
  localparam block_word_t BR_PEAK_POWER = 'h29;
  localparam block_word_t BR_GROUP_POWER = 'h2a;
  localparam block_word_t BR_CARRIER_POWER = 'h2c;
  localparam block_word_t BR_NCO_PHASE = 'h34;
  localparam block_word_t BR_CNT = 'h40;
  localparam block_word_t BR_CNT_PEAK_DROP = 'h48;
  localparam block_word_t BR_CNT_BUDGET_REFUSAL = 'h50;
  localparam block_word_t BR_CFR_SPILL = 'h60;
  localparam block_word_t BR_CFR_STALE = 'h70;

  // Words of one CFR stage
  localparam int unsigned CFR_THRESHOLD = 0;
  localparam int unsigned CFR_PULSE = 1;
  localparam int unsigned CFR_SHARE = 2;
  localparam int unsigned CFR_GUARANTEE = 3;

  // Carrier registers
  typedef enum logic [CAR_REG_W-1:0] {
    CAR_CTRL         = 3'd0,
    CAR_GAIN         = 3'd1,
    CAR_FREQ         = 3'd2,
    CAR_EVM_BUDGET   = 3'd3,
    CAR_CFR_WEIGHT   = 3'd4,
    CAR_PULSE_ENERGY = 3'd5,
    CAR_METER_WINDOW = 3'd6,
    CAR_POWER        = 3'd7
  } car_reg_e;

  // Command bits
  localparam int unsigned CMD_SWAP = 0;
  localparam int unsigned CMD_ROLLBACK = 1;
  localparam int unsigned CMD_TRIP_CLEAR = 2;
  localparam int unsigned CMD_GROUP_TRIP_CLEAR = 3;

  // Event bits
  localparam int unsigned EVT_W = 27;
  localparam int unsigned EVT_UNDERFLOW = 0;
  localparam int unsigned EVT_SUM_SAT = 4;
  localparam int unsigned EVT_DPD_SAT = 5;
  localparam int unsigned EVT_SWAP_DONE = 6;
  localparam int unsigned EVT_TRIP = 7;
  localparam int unsigned EVT_GROUP_TRIP = 8;
  localparam int unsigned EVT_PEAK_DROP = 12;
  localparam int unsigned EVT_BUDGET_REFUSAL = 16;
  localparam int unsigned EVT_ENG_OUTCOME = 24;
  localparam int unsigned EVT_ENG_SWAP = 25;
  localparam int unsigned EVT_ENG_ROLLBACK = 26;
  localparam logic [EVT_W-1:0] EVT_DEFINED = 27'h7ff_f3ff;

  typedef logic [EVT_W-1:0] evt_vector_t;

  // Engine blocks
  localparam int unsigned ENG_WORD_W = 8;
  localparam int unsigned ENG_BR_WORD_W = 6;
  localparam int unsigned COEF_WORD_W = 10;
  localparam int unsigned CAP_WINDOW_W = 11;
  localparam int unsigned CAP_PAGE_W = 2;

  typedef logic [ENG_WORD_W-1:0] eng_word_t;

  // Engine settings, as word offsets from 0x08000
  localparam eng_word_t ENG_BASIS_COUNT = 'h00;
  localparam eng_word_t ENG_LAG = 'h01;
  localparam eng_word_t ENG_QUALITY = 'h02;
  localparam eng_word_t ENG_DIAG_FLOOR = 'h03;
  localparam eng_word_t ENG_LAMBDA = 'h04;
  localparam eng_word_t ENG_MU = 'h05;
  localparam eng_word_t ENG_PIVOT = 'h06;
  localparam eng_word_t ENG_STEP_LIMIT = 'h07;
  localparam eng_word_t ENG_ERR_RATIO = 'h08;
  localparam eng_word_t ENG_GAIN_RE = 'h09;
  localparam eng_word_t ENG_GAIN_IM = 'h0a;
  localparam eng_word_t ENG_SLOT_LEN = 'h0c;
  localparam eng_word_t ENG_SETTLE = 'h0d;
  localparam eng_word_t ENG_BOUND = 'h0e;
  localparam eng_word_t ENG_CAP_LEN = 'h0f;
  localparam eng_word_t ENG_CLIP = 'h10;
  localparam eng_word_t ENG_REF_FLOOR = 'h11;
  localparam eng_word_t ENG_OBS_FLOOR = 'h12;
  localparam eng_word_t ENG_CAP_HOLD = 'h13;
  localparam eng_word_t ENG_CAP_PAGE = 'h14;
  localparam eng_word_t ENG_CAP_CMD = 'h15;
  localparam eng_word_t ENG_CAP_STATUS = 'h16;
  localparam eng_word_t ENG_SLOT_STATUS = 'h18;
  localparam eng_word_t ENG_BASIS = 'h40;

  // Engine branch registers, as word offsets from 0x08400 + 0x100 * b
  localparam eng_word_t ENG_BR_CMD = 'h00;
  localparam eng_word_t ENG_BR_STATUS = 'h01;
  localparam eng_word_t ENG_BR_OUTCOME = 'h02;
  localparam eng_word_t ENG_BR_DELAY = 'h03;
  localparam eng_word_t ENG_BR_INV_GAIN_RE = 'h04;
  localparam eng_word_t ENG_BR_INV_GAIN_IM = 'h05;
  localparam eng_word_t ENG_BR_X_ENERGY_LO = 'h06;
  localparam eng_word_t ENG_BR_X_ENERGY_HI = 'h07;
  localparam eng_word_t ENG_BR_E_ENERGY_LO = 'h08;
  localparam eng_word_t ENG_BR_E_ENERGY_HI = 'h09;
  localparam eng_word_t ENG_BR_NERR = 'h0a;
  localparam eng_word_t ENG_BR_NERR_REF = 'h0b;
  localparam eng_word_t ENG_BR_CTRL = 'h0c;
  localparam eng_word_t ENG_BR_LAG = 'h0d;

  // Engine reset values
  localparam logic [LAG_FIRST_W-1:0] LAG_FIRST_RESET = 8'd48;
  localparam logic [LAG_BLOCKS_W-1:0] LAG_BLOCKS_RESET = 4'd4;
  localparam logic [QUALITY_W-1:0] QUALITY_RESET = 16'h8000;
  localparam logic [FLOOR_LOG2_W-1:0] DIAG_FLOOR_RESET = 6'h10;
  localparam fp32_t LAMBDA_RESET = 32'h0000_0000;
  localparam fp32_t MU_RESET = 32'h3f00_0000;
  localparam fp32_t PIVOT_RESET = 32'h3780_0000;
  localparam fp32_t STEP_LIMIT_RESET = 32'h3d80_0000;
  localparam fp32_t ERR_RATIO_RESET = 32'h4000_0000;
  localparam fp32_t GAIN_RE_RESET = 32'h3f80_0000;
  localparam fp32_t GAIN_IM_RESET = 32'h0000_0000;
  localparam logic [SLOT_LEN_W-1:0] SLOT_LEN_RESET = 20'h2_4000;
  localparam logic [SETTLE_W-1:0] SETTLE_RESET = 16'h0733;
  localparam logic [BOUND_W-1:0] BOUND_RESET = 4'd4;
  localparam logic [SAMPLE_W-1:0] CLIP_LEVEL_RESET = 16'h7fff;
  localparam logic [CLIP_COUNT_W-1:0] CLIP_LIMIT_RESET = '0;
  localparam logic [CAP_FLOOR_W-1:0] FLOOR_RESET = 32'h0001_0000;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;
  localparam int unsigned CAP_LEN_W = 14;
  localparam int unsigned CAP_LEN_MIN = 1024;

  // Default basis: a memory polynomial of depth four, then every DPD term at powers 1 to 3
  function automatic basis_term_t basis_reset(int unsigned index);
    basis_term_t entry;
    if (index < MEM_DEPTH) begin
      entry.term  = TERM_INDEX_W'(index);
      entry.power = '0;
    end else begin
      entry.term  = TERM_INDEX_W'((index - MEM_DEPTH) % DPD_TERMS);
      entry.power = BASIS_POWER_W'(1 + (index - MEM_DEPTH) / DPD_TERMS);
    end
    return entry;
  endfunction

  // Event counters
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CNT_UNDERFLOW = 0;
  localparam int unsigned CNT_SUM_SAT = 4;
  localparam int unsigned CNT_DPD_SAT = 5;
  localparam int unsigned CNT_PEAK_DROP = 6;
  localparam int unsigned CNT_BUDGET_REFUSAL = 10;
  localparam int unsigned NUM_COUNTERS = 18;

  typedef logic [COUNT_W-1:0] count_t;

  // Reset values
  localparam logic [15:0] GAIN_RESET = 16'h4000;
  localparam logic [15:0] EVM_BUDGET_RESET = 16'h0666;
  localparam logic [15:0] CFR_WEIGHT_RESET = 16'h2000;
  localparam logic [3:0] METER_WINDOW_RESET = 4'ha;
  localparam logic [15:0] THRESHOLD_RESET = 16'hffff;
  localparam logic [4:0] PULSE_LEN_RESET = 5'd8;
  localparam logic [4:0] LEAK_SHIFT_RESET = 5'd10;
  localparam logic [15:0] BUDGET_SHARE_RESET = 16'h8000;
  localparam logic [3:0] GUARANTEED_RESET = 4'd4;
  localparam logic [4:0] WINDOW_LOG2_RESET = 5'd10;
  localparam logic [15:0] RAMP_LEN_RESET = 16'd64;

  // Flatten the branch and engine events into register bit order
  function automatic evt_vector_t evt_vector(branch_evt_t evt, eng_branch_evt_t eng_evt);
    evt_vector_t vector;
    vector = '0;
    vector[EVT_UNDERFLOW+:NUM_CARRIERS] = evt.underflow;
    vector[EVT_SUM_SAT] = evt.sum_saturation;
    vector[EVT_DPD_SAT] = evt.dpd_saturation;
    vector[EVT_SWAP_DONE] = evt.swap_done;
    vector[EVT_TRIP] = evt.trip;
    vector[EVT_GROUP_TRIP+:NUM_GROUPS] = evt.group_trip;
    vector[EVT_PEAK_DROP+:NUM_CFR_STAGES*NUM_GROUPS] = evt.peak_drop;
    vector[EVT_BUDGET_REFUSAL+:NUM_CFR_STAGES*NUM_CARRIERS] = evt.budget_refusal;
    vector[EVT_ENG_OUTCOME] = eng_evt.outcome;
    vector[EVT_ENG_SWAP] = eng_evt.swap;
    vector[EVT_ENG_ROLLBACK] = eng_evt.rollback;
    return vector;
  endfunction

  // Pick the counted events out of the event vector
  function automatic logic [NUM_COUNTERS-1:0] counted_events(evt_vector_t vector);
    logic [NUM_COUNTERS-1:0] counted;
    counted[CNT_UNDERFLOW+:NUM_CARRIERS] = vector[EVT_UNDERFLOW+:NUM_CARRIERS];
    counted[CNT_SUM_SAT] = vector[EVT_SUM_SAT];
    counted[CNT_DPD_SAT] = vector[EVT_DPD_SAT];
    counted[CNT_PEAK_DROP+:NUM_CFR_STAGES*NUM_GROUPS] =
        vector[EVT_PEAK_DROP+:NUM_CFR_STAGES*NUM_GROUPS];
    counted[CNT_BUDGET_REFUSAL+:NUM_CFR_STAGES*NUM_CARRIERS] =
        vector[EVT_BUDGET_REFUSAL+:NUM_CFR_STAGES*NUM_CARRIERS];
    return counted;
  endfunction

  // Replace the strobed bytes of a register word
  function automatic logic [DATA_W-1:0] merge_bytes(
      logic [DATA_W-1:0] current, logic [DATA_W-1:0] wdata, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] merged;
    for (int unsigned index = 0; index < STRB_W; index++) begin
      merged[8*index+:8] = strb[index] ? wdata[8*index+:8] : current[8*index+:8];
    end
    return merged;
  endfunction

  // Default DPD lags: a memory polynomial, then envelope lags one and two behind
  function automatic dpd_term_cfg_t lag_reset(int unsigned term);
    dpd_term_cfg_t lag;
    lag.mem_lag = LAG_W'(term % MEM_DEPTH);
    lag.env_lag = LAG_W'((term % MEM_DEPTH + term / MEM_DEPTH) % MEM_DEPTH);
    return lag;
  endfunction

  // Branch configuration after reset
  function automatic branch_cfg_t cfg_reset();
    branch_cfg_t value;
    value = '0;
    for (int unsigned carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      value.carrier[carrier].gain = GAIN_RESET;
      value.carrier[carrier].evm_budget = EVM_BUDGET_RESET;
      value.carrier[carrier].cfr_weight = CFR_WEIGHT_RESET;
      value.carrier[carrier].meter_window = METER_WINDOW_RESET;
    end
    for (int unsigned stage = 0; stage < NUM_CFR_STAGES; stage++) begin
      value.cfr[stage].threshold = THRESHOLD_RESET;
      value.cfr[stage].pulse_len = PULSE_LEN_RESET;
      value.cfr[stage].budget_share = BUDGET_SHARE_RESET;
      value.cfr[stage].leak_shift = LEAK_SHIFT_RESET;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        value.cfr[stage].guaranteed[group] = GUARANTEED_RESET;
      end
    end
    for (int unsigned term = 0; term < DPD_TERMS; term++) begin
      value.dpd_term[term] = lag_reset(term);
    end
    value.protect.window_log2 = WINDOW_LOG2_RESET;
    value.protect.ramp_len = RAMP_LEN_RESET;
    value.group_limit.window_log2 = WINDOW_LOG2_RESET;
    return value;
  endfunction

endpackage
