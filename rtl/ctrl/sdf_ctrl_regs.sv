// Registers and memory windows

module sdf_ctrl_regs #(
    parameter  sdf_pkg::cfg_t CFG         = sdf_pkg::CFG_DEFAULT,
    parameter  type           pulse_req_t = sdf_pkg::mem_req_t,
    parameter  type           pulse_rsp_t = sdf_pkg::mem_rsp_t,
    parameter  type           lut_req_t   = sdf_pkg::mem_req_t,
    parameter  type           lut_rsp_t   = sdf_pkg::mem_rsp_t,
    parameter  type           coef_req_t  = sdf_pkg::mem_req_t,
    parameter  type           coef_rsp_t  = sdf_pkg::mem_rsp_t,
    parameter  type           cap_req_t   = sdf_pkg::mem_req_t,
    parameter  type           cap_rsp_t   = sdf_pkg::mem_rsp_t,
    localparam int unsigned   NB          = CFG.num_branches
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                      [ CFG.apb_addr_w-1:0] paddr,
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic                      [sdf_pkg::DATA_W-1:0] pwdata,
    input  logic                      [                3:0] pstrb,
    input  logic                      [                2:0] pprot,
    output logic                                            pready,
    output logic                      [sdf_pkg::DATA_W-1:0] prdata,
    output logic                                            pslverr,
    output sdf_pkg::branch_cfg_t      [             NB-1:0] branch_cfg,
    output sdf_pkg::branch_cmd_t      [             NB-1:0] branch_cmd,
    input  sdf_pkg::branch_evt_t      [             NB-1:0] branch_evt,
    input  sdf_pkg::branch_stat_t     [             NB-1:0] branch_stat,
    output pulse_req_t                [             NB-1:0] pulse_req,
    input  pulse_rsp_t                [             NB-1:0] pulse_rsp,
    output lut_req_t                  [             NB-1:0] lut_req,
    input  lut_rsp_t                  [             NB-1:0] lut_rsp,
    output logic                      [             NB-1:0] irq,
    input  logic                      [             NB-1:0] engine_own,
    output sdf_pkg::eng_cfg_t                               eng_cfg,
    output sdf_pkg::sched_cfg_t                             sched_cfg,
    output sdf_pkg::cap_cfg_t                               cap_cfg,
    output logic                      [             NB-1:0] build_request,
    input  sdf_pkg::eng_cmd_t                               sequencer_cmd,
    output sdf_pkg::eng_cmd_t                               eng_cmd,
    input  sdf_pkg::cap_stat_t                              cap_stat,
    input  sdf_pkg::eng_slot_stat_t                         slot_stat,
    input  sdf_pkg::eng_branch_stat_t [             NB-1:0] readback,
    input  sdf_pkg::eng_branch_evt_t  [             NB-1:0] eng_branch_evt,
    input  logic                      [             NB-1:0] slot_ok,
    input  sdf_pkg::eng_slot_end_t    [             NB-1:0] slot_end,
    input  logic                      [             NB-1:0] slot_copy,
    input  sdf_pkg::coef_state_t      [             NB-1:0] coef_state,
    output coef_req_t                                       coef_host_req,
    input  coef_rsp_t                                       coef_host_rsp,
    output cap_req_t                                        cap_host_req,
    input  cap_rsp_t                                        cap_host_rsp
);

  import sdf_pkg::*;
  import sdf_ctrl_pkg::*;

  typedef enum logic [3:0] {
    TARGET_ERROR,
    TARGET_GLOBAL,
    TARGET_BRANCH,
    TARGET_CARRIER,
    TARGET_PULSE,
    TARGET_LUT,
    TARGET_ENGINE,
    TARGET_COEF,
    TARGET_CAPTURE
  } target_e;

  typedef struct packed {
    target_e target;
    logic write;
    logic [BRANCH_W-1:0] branch;
    logic [CARRIER_W-1:0] carrier;
    logic engine_branch;
    logic [LUT_WORD_W-1:0] offset;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] strb;
  } decode_t;

  typedef enum logic [1:0] {
    IDLE,
    EXEC,
    MEM,
    RESP
  } state_e;

  localparam logic [STRB_W-1:0] FULL_STROBE = '1;

  apb_req_t apb_req;
  mem_rsp_t apb_rsp;
  decode_t decode;
  decode_t decode_q;
  state_e state;
  logic [DATA_W-1:0] global_read;
  logic global_mapped;
  logic [DATA_W-1:0] local_rdata;
  logic local_error;
  logic [DATA_W-1:0] scratch;
  logic scratch_write;
  logic sync_write;
  logic [DATA_W-1:0] sync_word;
  logic [NB-1:0] irq_level;

  logic [MAX_BRANCHES-1:0][NUM_CARRIERS-1:0] carrier_group;
  logic [MAX_BRANCHES-1:0][DATA_W-1:0] branch_rdata;
  logic [MAX_BRANCHES-1:0] branch_error;
  logic [MAX_BRANCHES-1:0] pulse_done;
  logic [MAX_BRANCHES-1:0] pulse_error;
  logic [MAX_BRANCHES-1:0][DATA_W-1:0] pulse_rdata;
  logic [MAX_BRANCHES-1:0] lut_done;
  logic [MAX_BRANCHES-1:0] lut_error;
  logic [MAX_BRANCHES-1:0][DATA_W-1:0] lut_rdata;
  logic [2*NB+1:0] memory_valid;
  logic refused;
  logic engine_access;
  logic [DATA_W-1:0] engine_rdata;
  logic engine_error;
  logic [CAP_PAGE_W+1:0] cap_page;
  logic coef_start;
  logic coef_done;
  logic coef_error;
  logic [DATA_W-1:0] coef_rdata;
  logic cap_start;
  logic cap_done;
  logic cap_error;
  logic [DATA_W-1:0] cap_rdata;
  logic [NB-1:0] swap_busy;
  logic [NB-1:0] engine_select;
  cap_ctrl_t cap_ctrl;

  // APB4 protocol
  sdf_apb_slave #(
      .ADDR_W(APB_ADDR_W),
      .req_t (apb_req_t),
      .rsp_t (mem_rsp_t)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .req    (apb_req),
      .rsp    (apb_rsp)
  );

  // Decode the window, branch and carrier of an access
  always_comb begin
    logic [3:0] branch_field;
    logic [CARRIER_W-1:0] carrier;
    logic [BRANCH_W-1:0] branch;
    logic memory_strobe_ok;

    decode = '0;
    decode.target = TARGET_ERROR;
    decode.write = apb_req.write;
    decode.wdata = apb_req.wdata;
    decode.strb = apb_req.strb;
    memory_strobe_ok = !apb_req.write || apb_req.strb == FULL_STROBE;
    branch_field = apb_req.addr[15:12];
    carrier = apb_req.addr[9:8];
    branch = branch_field[BRANCH_W-1:0];

    if (apb_req.addr[17]) begin
      decode.branch  = branch;
      decode.carrier = carrier;
      if (branch_field < 4'(NB) && apb_req.addr[11:10] == '0 &&
          carrier_group[branch][carrier] == apb_req.addr[16]) begin
        if (apb_req.addr[7]) begin
          decode.target = memory_strobe_ok ? TARGET_PULSE : TARGET_ERROR;
          decode.offset = LUT_WORD_W'(apb_req.addr[2+:PULSE_ENTRY_W]);
        end else if (apb_req.addr[6:5] == '0) begin
          decode.target = TARGET_CARRIER;
          decode.offset = LUT_WORD_W'(apb_req.addr[2+:CAR_REG_W]);
        end
      end
    end else if (apb_req.addr[16]) begin
      decode.branch = apb_req.addr[14+:BRANCH_W];
      decode.offset = apb_req.addr[2+:LUT_WORD_W];
      if (3'(apb_req.addr[15:14]) < 3'(NB) && memory_strobe_ok) begin
        decode.target = TARGET_LUT;
      end
    end else if (apb_req.addr[15]) begin
      unique case (apb_req.addr[14:12])
        3'd0: begin
          decode.engine_branch = apb_req.addr[10];
          decode.branch = apb_req.addr[8+:BRANCH_W];
          if (apb_req.addr[10]) begin
            decode.offset = LUT_WORD_W'(apb_req.addr[2+:ENG_BR_WORD_W]);
          end else begin
            decode.offset = LUT_WORD_W'(apb_req.addr[2+:ENG_WORD_W]);
          end
          if (!apb_req.addr[11] && (!apb_req.addr[10] || 3'(apb_req.addr[9:8]) < 3'(NB))) begin
            decode.target = TARGET_ENGINE;
          end
        end
        3'd4: begin
          decode.branch = apb_req.addr[10+:BRANCH_W];
          decode.offset = LUT_WORD_W'(apb_req.addr[2+:COEF_WORD_W]);
          if (3'(apb_req.addr[11:10]) < 3'(NB) && memory_strobe_ok) begin
            decode.target = TARGET_COEF;
          end
        end
        3'd6, 3'd7: begin
          decode.offset = LUT_WORD_W'(apb_req.addr[2+:CAP_WINDOW_W]);
          if (!apb_req.write) begin
            decode.target = TARGET_CAPTURE;
          end
        end
        default: ;
      endcase
    end else if (branch_field == '0) begin
      decode.target = TARGET_GLOBAL;
      decode.offset = LUT_WORD_W'(apb_req.addr[2+:BLOCK_WORD_W]);
    end else begin
      decode.branch = BRANCH_W'(branch_field - 1'b1);
      decode.offset = LUT_WORD_W'(apb_req.addr[2+:BLOCK_WORD_W]);
      if (branch_field <= 4'(NB)) begin
        decode.target = TARGET_BRANCH;
      end
    end

    // Refuse host-window accesses that are not privileged and secure
    if (!apb_req.addr[17] && apb_req.prot[1:0] != HOST_PROT) begin
      decode.target = TARGET_ERROR;
    end
  end

  // Step through one access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      decode_q <= '0;
    end else begin
      unique case (state)
        IDLE: begin
          if (apb_req.valid) begin
            decode_q <= decode;
            state <= EXEC;
          end
        end
        EXEC: begin
          if (decode_q.target == TARGET_PULSE || decode_q.target == TARGET_LUT ||
              decode_q.target == TARGET_COEF || decode_q.target == TARGET_CAPTURE) begin
            state <= MEM;
          end else begin
            state <= RESP;
          end
        end
        MEM: begin
          if (pulse_done[decode_q.branch] || lut_done[decode_q.branch] || coef_done || cap_done) begin
            state <= RESP;
          end
        end
        RESP: state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Read the global registers
  always_comb begin
    global_read   = '0;
    global_mapped = 1'b1;
    unique case (decode_q.offset[BLOCK_WORD_W-1:0])
      GLOBAL_ID: global_read = ID_VALUE;
      GLOBAL_VERSION: global_read = VERSION_VALUE;
      GLOBAL_BUILD0: begin
        global_read[7:0]   = 8'(CFG.num_branches);
        global_read[15:8]  = 8'(CFG.num_carriers);
        global_read[23:16] = 8'(CFG.num_cfr_stages);
        global_read[31:24] = 8'(NUM_GROUPS);
      end
      GLOBAL_BUILD1: begin
        global_read[7:0]   = 8'(CFG.num_cpg);
        global_read[15:8]  = 8'(CFG.dpd_terms);
        global_read[23:16] = 8'(CFG.mem_depth);
        global_read[31:24] = 8'(CFG.lut_entries);
      end
      GLOBAL_BUILD2: begin
        global_read[7:0]   = 8'(CFG.pulse_span);
        global_read[15:8]  = 8'(CFG.max_basis);
        global_read[23:16] = 8'(CFG.mac_lanes);
        global_read[31:24] = 8'(CFG.apb_addr_w);
      end
      GLOBAL_BUILD3: global_read = CFG.max_capture;
      GLOBAL_IRQ_STATUS: global_read[NB-1:0] = irq_level;
      GLOBAL_SCRATCH: global_read = scratch;
      GLOBAL_NCO_SYNC: ;
      default: global_mapped = 1'b0;
    endcase
  end

  assign scratch_write = decode_q.target == TARGET_GLOBAL && decode_q.write &&
      decode_q.offset[BLOCK_WORD_W-1:0] == GLOBAL_SCRATCH;

  // Send NCO_SYNC to every branch in the same clock
  assign sync_write = state == EXEC && decode_q.target == TARGET_GLOBAL && decode_q.write &&
      decode_q.offset[BLOCK_WORD_W-1:0] == GLOBAL_NCO_SYNC;
  assign sync_word = merge_bytes('0, decode_q.wdata, decode_q.strb);

  // Answer global accesses and decode errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch <= '0;
      local_rdata <= '0;
      local_error <= 1'b0;
    end else if (state == EXEC) begin
      local_rdata <= (decode_q.write || decode_q.target != TARGET_GLOBAL) ? '0 : global_read;
      local_error <= decode_q.target == TARGET_ERROR ||
          (decode_q.target == TARGET_GLOBAL && !global_mapped);
      if (scratch_write) begin
        scratch <= merge_bytes(scratch, decode_q.wdata, decode_q.strb);
      end
    end
  end

  // Branch registers and memory windows
  for (genvar branch = 0; branch < MAX_BRANCHES; branch++) begin : g_branch
    if (branch < NB) begin : g_built
      logic register_access;
      logic pulse_start;
      logic lut_start;
      logic [NUM_CARRIERS-1:0] branch_sync;

      assign branch_sync = (sync_write && sync_word[SYNC_BRANCH+branch]) ?
          sync_word[SYNC_CARRIER+:NUM_CARRIERS] : '0;

      assign register_access = state == EXEC && decode_q.branch == BRANCH_W'(branch) &&
          (decode_q.target == TARGET_BRANCH || decode_q.target == TARGET_CARRIER);
      assign pulse_start = state == EXEC && decode_q.branch == BRANCH_W'(branch) &&
          decode_q.target == TARGET_PULSE;
      assign lut_start = state == EXEC && decode_q.branch == BRANCH_W'(branch) &&
          decode_q.target == TARGET_LUT;

      sdf_ctrl_branch u_branch (
          .clk           (clk),
          .rst_n         (rst_n),
          .access        (register_access),
          .write         (decode_q.write),
          .carrier_access(decode_q.target == TARGET_CARRIER),
          .carrier       (decode_q.carrier),
          .word          (decode_q.offset[BLOCK_WORD_W-1:0]),
          .wdata         (decode_q.wdata),
          .pulse_write   (pulse_start && decode_q.write),
          .strb          (decode_q.strb),
          .rdata         (branch_rdata[branch]),
          .error         (branch_error[branch]),
          .cfg           (branch_cfg[branch]),
          .cmd           (branch_cmd[branch]),
          .nco_sync      (branch_sync),
          .evt           (branch_evt[branch]),
          .eng_evt       (eng_branch_evt[branch]),
          .stat          (branch_stat[branch]),
          .engine_own    (engine_own[branch]),
          .irq           (irq_level[branch])
      );

      for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_group
        assign carrier_group[branch][carrier] = branch_cfg[branch].carrier[carrier].group;
      end

      sdf_ctrl_mem_port #(
          .req_t(pulse_req_t),
          .rsp_t(pulse_rsp_t)
      ) u_pulse_port (
          .clk  (clk),
          .rst_n(rst_n),
          .start(pulse_start),
          .write(decode_q.write),
          .addr (MEM_ADDR_W'({decode_q.carrier, decode_q.offset[PULSE_ENTRY_W-1:0]})),
          .wdata(decode_q.wdata),
          .done (pulse_done[branch]),
          .error(pulse_error[branch]),
          .rdata(pulse_rdata[branch]),
          .req  (pulse_req[branch]),
          .rsp  (pulse_rsp[branch])
      );

      sdf_ctrl_mem_port #(
          .req_t(lut_req_t),
          .rsp_t(lut_rsp_t)
      ) u_lut_port (
          .clk  (clk),
          .rst_n(rst_n),
          .start(lut_start),
          .write(decode_q.write),
          .addr (MEM_ADDR_W'(decode_q.offset)),
          .wdata(decode_q.wdata),
          .done (lut_done[branch]),
          .error(lut_error[branch]),
          .rdata(lut_rdata[branch]),
          .req  (lut_req[branch]),
          .rsp  (lut_rsp[branch])
      );
    end else begin : g_absent
      assign carrier_group[branch] = '0;
      assign branch_rdata[branch] = '0;
      assign branch_error[branch] = 1'b1;
      assign pulse_done[branch] = 1'b0;
      assign pulse_error[branch] = 1'b1;
      assign pulse_rdata[branch] = '0;
      assign lut_done[branch] = 1'b0;
      assign lut_error[branch] = 1'b1;
      assign lut_rdata[branch] = '0;
    end
  end

  // Engine registers
  assign engine_access = state == EXEC && decode_q.target == TARGET_ENGINE;

  for (genvar branch = 0; branch < NB; branch++) begin : g_engine_branch
    assign swap_busy[branch] = branch_stat[branch].swap_busy;
    assign engine_select[branch] = decode_q.engine_branch && decode_q.branch == BRANCH_W'(branch);
  end

  sdf_ctrl_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .access            (engine_access),
      .write             (decode_q.write),
      .branch_block      (decode_q.engine_branch),
      .branch_select     (engine_select),
      .word              (decode_q.offset[ENG_WORD_W-1:0]),
      .wdata             (decode_q.wdata),
      .strb              (decode_q.strb),
      .rdata             (engine_rdata),
      .error             (engine_error),
      .eng_cfg           (eng_cfg),
      .sched_cfg         (sched_cfg),
      .cap_cfg           (cap_cfg),
      .cap_page          (cap_page),
      .build_request     (build_request),
      .sequencer_cap_ctrl(sequencer_cmd.cap_ctrl),
      .cap_ctrl          (cap_ctrl),
      .cap_stat          (cap_stat),
      .slot_stat         (slot_stat),
      .readback          (readback),
      .coef_state        (coef_state),
      .engine_own        (engine_own),
      .swap_busy         (swap_busy),
      .eng_branch_evt    (eng_branch_evt),
      .slot_ok           (slot_ok),
      .slot_end          (slot_end),
      .slot_copy         (slot_copy)
  );

  // Pass the sequencer's commands on, with the capture frees merged in
  always_comb begin
    eng_cmd = sequencer_cmd;
    eng_cmd.cap_ctrl = cap_ctrl;
  end

  // Coefficient window
  assign coef_start = state == EXEC && decode_q.target == TARGET_COEF;

  sdf_ctrl_mem_port #(
      .req_t(coef_req_t),
      .rsp_t(coef_rsp_t)
  ) u_coef_port (
      .clk  (clk),
      .rst_n(rst_n),
      .start(coef_start),
      .write(decode_q.write),
      .addr (MEM_ADDR_W'(decode_q.offset[COEF_WORD_W-1:0])),
      .wdata(decode_q.wdata),
      .done (coef_done),
      .error(coef_error),
      .rdata(coef_rdata),
      .req  (coef_host_req),
      .rsp  (coef_host_rsp)
  );

  // Capture window, addressed {buffer, stream, sample} through ENG_CAP_PAGE
  assign cap_start = state == EXEC && decode_q.target == TARGET_CAPTURE;

  sdf_ctrl_mem_port #(
      .req_t(cap_req_t),
      .rsp_t(cap_rsp_t)
  ) u_cap_port (
      .clk(clk),
      .rst_n(rst_n),
      .start(cap_start),
      .write(1'b0),
      .addr(MEM_ADDR_W'({
        cap_page[0], cap_page[1], cap_page[CAP_PAGE_W+1:2], decode_q.offset[CAP_WINDOW_W-1:0]
      })),
      .wdata('0),
      .done(cap_done),
      .error(cap_error),
      .rdata(cap_rdata),
      .req(cap_host_req),
      .rsp(cap_host_rsp)
  );

  assign irq = irq_level;
  assign refused = state != IDLE && decode_q.target == TARGET_ERROR;

  for (genvar branch = 0; branch < NB; branch++) begin : g_valid
    assign memory_valid[2*branch]   = pulse_req[branch].valid;
    assign memory_valid[2*branch+1] = lut_req[branch].valid;
  end
  assign memory_valid[2*NB]   = coef_host_req.valid;
  assign memory_valid[2*NB+1] = cap_host_req.valid;

  // Return the answer of the addressed target
  always_comb begin
    apb_rsp = '0;
    apb_rsp.ready = state == RESP;
    unique case (decode_q.target)
      TARGET_BRANCH, TARGET_CARRIER: begin
        apb_rsp.error = branch_error[decode_q.branch];
        apb_rsp.rdata = branch_rdata[decode_q.branch];
      end
      TARGET_PULSE: begin
        apb_rsp.error = pulse_error[decode_q.branch];
        apb_rsp.rdata = pulse_rdata[decode_q.branch];
      end
      TARGET_LUT: begin
        apb_rsp.error = lut_error[decode_q.branch];
        apb_rsp.rdata = lut_rdata[decode_q.branch];
      end
      TARGET_ENGINE: begin
        apb_rsp.error = engine_error;
        apb_rsp.rdata = engine_rdata;
      end
      TARGET_COEF: begin
        apb_rsp.error = coef_error;
        apb_rsp.rdata = coef_rdata;
      end
      TARGET_CAPTURE: begin
        apb_rsp.error = cap_error;
        apb_rsp.rdata = cap_rdata;
      end
      default: begin
        apb_rsp.error = local_error;
        apb_rsp.rdata = local_rdata;
      end
    endcase
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.apb_addr_w == APB_ADDR_W);
    assert (NB <= MAX_BRANCHES);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(memory_valid))
  else $error("sdf_ctrl_regs: more than one memory request outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.ready |-> apb_req.valid)
  else $error("sdf_ctrl_regs: answer without a request");

  // Refused accesses
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.ready && !apb_req.addr[17] && apb_req.prot[1:0] != HOST_PROT |->
      apb_rsp.error && apb_rsp.rdata == '0)
  else $error("sdf_ctrl_regs: host window served without privileged secure pprot");
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> memory_valid == '0 && branch_cmd == '0 &&
      build_request == '0)
  else $error("sdf_ctrl_regs: refused access reached a memory or issued a command");
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(
      branch_cfg
  ) && $stable(
      scratch
  ) && $stable(
      eng_cfg
  ) && $stable(
      sched_cfg
  ) && $stable(
      cap_cfg
  ))
  else $error("sdf_ctrl_regs: refused access wrote a register");
  assert property (@(posedge clk) disable iff (!rst_n) cap_host_req.valid |-> !cap_host_req.write)
  else $error("sdf_ctrl_regs: write request in the capture window");
  assert property (@(posedge clk) disable iff (!rst_n) refused && state == EXEC |=> state == RESP &&
      apb_rsp.error && apb_rsp.rdata == '0)
  else $error("sdf_ctrl_regs: refused access not answered with PSLVERR at once");

  // Host-window effects need host protection
  assert property (@(posedge clk) disable iff (!rst_n) memory_valid != '0 && !apb_req.addr[17] |->
      apb_req.valid && apb_req.prot[1:0] == HOST_PROT)
  else $error("sdf_ctrl_regs: DPD LUT request without host protection");
  assert property (@(posedge clk) disable iff (!rst_n) branch_cmd != '0 || build_request != '0 |->
      apb_req.valid && !apb_req.addr[17] && apb_req.prot[1:0] == HOST_PROT)
  else $error("sdf_ctrl_regs: command without a host-protected command write");
`endif

endmodule
