// DPD coefficient bank

module sdf_coef_bank #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    parameter type access_req_t = sdf_pkg::mem_req_t,
    parameter type access_rsp_t = sdf_pkg::mem_rsp_t,
    parameter type lut_req_t = sdf_pkg::lut_rd_req_t,
    parameter type lut_rsp_t = sdf_pkg::lut_rd_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  access_req_t host_req,
    output access_rsp_t host_rsp,
    input  logic        swap,
    input  logic        rollback,
    input  logic        engine_own,
    input  access_req_t engine_req,
    output access_rsp_t engine_rsp,
    input  lut_req_t    lut_req,
    output lut_rsp_t    lut_rsp,
    output logic        busy,
    output logic        active_bank,
    output logic        bypass,
    output logic        rollback_valid,
    output logic        rollback_bypass,
    output logic        swap_done
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned NT = DPD_TERMS;
  localparam int unsigned NE = LUT_ENTRIES;
  localparam int unsigned NB = 2;

  // Every replica holds both banks, with the bank as the top address bit
  localparam int unsigned RAM_DEPTH = NB * NE;
  localparam int unsigned RAM_ADDR_W = LUT_ADDR_W + 1;
  localparam lut_index_t LAST_ENTRY = LUT_ADDR_W'(NE - 1);

  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef lut_entry_t [NT-1:0] entry_word_t;
  typedef lut_entry_t [TERMS_PER_MACRO-1:0] copy_slice_t;

  typedef struct packed {
    logic ok;
    logic active;
    logic [TERM_ADDR_W-1:0] term;
    lut_index_t entry;
    logic part;
  } coef_addr_t;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_SELECT,
    HOST_RESPOND
  } host_state_t;

  typedef enum logic {
    ENGINE_IDLE,
    ENGINE_RESPOND
  } engine_state_t;

  // Swap sequencer
  logic copy_read;
  logic restore_read;
  lut_index_t seq_entry;

  // Host and engine ports
  coef_addr_t host_addr;
  coef_addr_t engine_addr;
  logic host_error;
  logic engine_error;
  logic access_open;
  logic host_accept;
  logic host_write;
  logic engine_write;
  host_state_t host_state;
  engine_state_t engine_state;
  logic host_bank_q;
  logic [TERM_ADDR_W-1:0] host_term_q;
  lut_index_t host_entry_q;
  logic host_part_q;
  logic host_error_q;
  logic [DATA_W-1:0] host_rdata_q;
  logic host_forward;
  logic host_forward_merge;
  entry_word_t host_word;
  logic engine_error_q;

  // Shadow write, registered at the accepting edge, read from the write replica
  // at the next edge and written at the one after
  logic write_accept;
  logic [TERM_ADDR_W-1:0] write_term;
  lut_index_t write_entry;
  logic write_part;
  logic write_valid_q;
  logic write_bank_q;
  logic [TERM_ADDR_W-1:0] write_term_q;
  lut_index_t write_entry_q;
  logic write_part_q;
  logic signed [LUT_W-1:0] write_value_q;
  logic merge_valid_q;
  logic merge_bank_q;
  logic [TERM_ADDR_W-1:0] merge_term_q;
  lut_index_t merge_entry_q;
  logic merge_part_q;
  logic signed [LUT_W-1:0] merge_value_q;
  logic write_forward;
  entry_word_t write_base;
  entry_word_t write_word;

  // Last shadow write, kept for forwarding
  logic last_valid_q;
  logic last_bank_q;
  lut_index_t last_entry_q;
  entry_word_t last_word_q;

  // Copy and restore
  logic copy_we_q;
  lut_index_t copy_index_q;
  logic restore_we_q;
  lut_index_t restore_index_q;
  entry_word_t restore_word;

  // Replica write ports, shared by shadow writes and the restore
  logic write_next;
  lut_index_t write_entry_next;
  logic [NT-1:0] term_write_next;
  logic ram_write;
  ram_addr_t ram_waddr;
  entry_word_t ram_word;
  logic [NT-1:0] lower_we_q;
  logic [NT-1:0] upper_we_q;
  ram_addr_t [NT-1:0] lower_waddr_q;
  ram_addr_t [NT-1:0] upper_waddr_q;
  logic [NT-1:0] lookup_bank_q;

  // Access replicas
  logic write_replica_re;
  ram_addr_t write_replica_raddr;
  entry_word_t write_replica_word;
  logic read_replica_re;
  ram_addr_t read_replica_raddr;
  entry_word_t read_replica_word;

  // Actuator reads
  lut_entry_t [NS-1:0][NT-1:0][1:0] read_entry;
  logic lookup_bypass_q;
  logic read_bypass;
  logic read_bank;

  sdf_coef_swap u_swap (
      .clk            (clk),
      .rst_n          (rst_n),
      .swap           (swap),
      .rollback       (rollback),
      .busy           (busy),
      .active_bank    (active_bank),
      .bypass         (bypass),
      .rollback_valid (rollback_valid),
      .rollback_bypass(rollback_bypass),
      .swap_done      (swap_done),
      .copy_read      (copy_read),
      .restore_read   (restore_read),
      .entry          (seq_entry)
  );

  // Decode {window, term, entry, part}
  function automatic coef_addr_t decode(logic [MEM_ADDR_W-1:0] addr);
    coef_addr_t result;
    result.active = addr[WINDOW_BIT];
    result.term = addr[TERM_LSB+:TERM_ADDR_W];
    result.entry = addr[ENTRY_LSB+:LUT_ADDR_W];
    result.part = addr[PART_BIT];
    result.ok = addr[MEM_ADDR_W-1:WINDOW_ADDR_W] == '0 && result.term < TERM_ADDR_W'(NT);
    return result;
  endfunction

  assign host_addr = decode(host_req.addr);
  assign engine_addr = decode(engine_req.addr);

  // Refuse bad addresses, active-bank writes and host writes the engine owns
  assign host_error = !host_addr.ok || host_req.write && (host_addr.active || engine_own);
  assign engine_error = !engine_addr.ok || engine_addr.active || !engine_req.write || !engine_own;

  // Hold every other access while a swap is requested or pending
  assign access_open = !busy && !swap && !rollback;
  assign host_accept = host_req.valid && host_state == HOST_IDLE && !host_error && access_open;
  assign host_write = host_accept && host_req.write;
  assign engine_write = engine_req.valid && engine_state == ENGINE_IDLE && !engine_error && access_open;

  // Host port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state   <= HOST_IDLE;
      host_bank_q  <= 1'b0;
      host_term_q  <= '0;
      host_entry_q <= '0;
      host_part_q  <= 1'b0;
      host_error_q <= 1'b0;
      host_rdata_q <= '0;
    end else begin
      case (host_state)
        HOST_IDLE: begin
          if (host_req.valid && host_error) begin
            host_state   <= HOST_RESPOND;
            host_error_q <= 1'b1;
            host_rdata_q <= '0;
          end else if (host_write) begin
            host_state   <= HOST_RESPOND;
            host_error_q <= 1'b0;
            host_rdata_q <= '0;
          end else if (host_accept) begin
            host_state   <= HOST_READ;
            host_bank_q  <= host_addr.active ? active_bank : !active_bank;
            host_term_q  <= host_addr.term;
            host_entry_q <= host_addr.entry;
            host_part_q  <= host_addr.part;
          end
        end
        HOST_READ: begin
          host_state <= HOST_SELECT;
        end
        HOST_SELECT: begin
          host_state <= HOST_RESPOND;
          host_error_q <= 1'b0;
          host_rdata_q <= DATA_W'(host_part_q ? host_word[host_term_q].q : host_word[host_term_q].i);
        end
        default: begin
          host_state <= HOST_IDLE;
        end
      endcase
    end
  end

  // Take the word from an engine write that lands at the edge of the replica
  // read, or from one accepted with the read that is still being merged
  assign host_forward = last_valid_q && last_bank_q == host_bank_q && last_entry_q == host_entry_q;
  assign host_forward_merge = merge_valid_q && merge_bank_q == host_bank_q && merge_entry_q == host_entry_q;

  always_comb begin
    if (host_forward_merge) begin
      host_word = write_word;
    end else if (host_forward) begin
      host_word = last_word_q;
    end else begin
      host_word = read_replica_word;
    end
  end

  assign host_rsp = '{
          ready: host_state == HOST_RESPOND,
          error: host_error_q,
          rdata: host_rdata_q
      };

  // Engine port, shadow writes only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state   <= ENGINE_IDLE;
      engine_error_q <= 1'b0;
    end else begin
      if (engine_state == ENGINE_RESPOND) begin
        engine_state <= ENGINE_IDLE;
      end else if (engine_req.valid && (engine_error || engine_write)) begin
        engine_state   <= ENGINE_RESPOND;
        engine_error_q <= engine_error;
      end
    end
  end

  assign engine_rsp   = '{ready: engine_state == ENGINE_RESPOND, error: engine_error_q, rdata: '0};

  // Merge the shadow writers
  assign write_accept = host_write || engine_write;
  assign write_term   = host_write ? host_addr.term : engine_addr.term;
  assign write_entry  = host_write ? host_addr.entry : engine_addr.entry;
  assign write_part   = host_write ? host_addr.part : engine_addr.part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      merge_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= write_accept;
      merge_valid_q <= write_valid_q;
      last_valid_q  <= merge_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_bank_q  <= !active_bank;
      write_term_q  <= write_term;
      write_entry_q <= write_entry;
      write_part_q  <= write_part;
      write_value_q <= host_write ? host_req.wdata[LUT_W-1:0] : engine_req.wdata[LUT_W-1:0];
    end
    if (write_valid_q) begin
      merge_bank_q  <= write_bank_q;
      merge_term_q  <= write_term_q;
      merge_entry_q <= write_entry_q;
      merge_part_q  <= write_part_q;
      merge_value_q <= write_value_q;
    end
    if (merge_valid_q) begin
      last_bank_q  <= merge_bank_q;
      last_entry_q <= merge_entry_q;
      last_word_q  <= write_word;
    end
  end

  // Merge the new part into the word read, or into the word written at the read edge
  assign write_forward = last_valid_q && last_bank_q == merge_bank_q && last_entry_q == merge_entry_q;
  assign write_base = write_forward ? last_word_q : write_replica_word;

  always_comb begin
    write_word = write_base;
    for (int unsigned term = 0; term < NT; term++) begin
      if (merge_term_q == TERM_ADDR_W'(term)) begin
        if (merge_part_q) begin
          write_word[term].q = merge_value_q;
        end else begin
          write_word[term].i = merge_value_q;
        end
      end
    end
  end

  // Pace the copy writes and restore writes one clock behind their reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_we_q <= 1'b0;
      restore_we_q <= 1'b0;
    end else begin
      copy_we_q <= copy_read;
      restore_we_q <= restore_read;
    end
  end

  always_ff @(posedge clk) begin
    copy_index_q <= seq_entry;
    restore_index_q <= seq_entry;
  end

  // Write the shadow half of every replica, from a shadow write or the restore
  assign write_next = write_valid_q || restore_read;
  assign write_entry_next = restore_read ? seq_entry : write_entry_q;

  for (genvar term = 0; term < NT; term++) begin : g_term_write
    assign term_write_next[term] = restore_read || write_valid_q && write_term_q == TERM_ADDR_W'(term);
  end

  // Register the write ports of each term apart, because the flow adds no fanout
  // buffers. Each address copy loads only when its own term is written, so
  // synthesis does not merge the copies back into one flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write  <= 1'b0;
      lower_we_q <= '0;
      upper_we_q <= '0;
    end else begin
      ram_write  <= write_next;
      lower_we_q <= term_write_next;
      upper_we_q <= term_write_next & {NT{write_entry_next != '0}};
    end
  end

  always_ff @(posedge clk) begin
    if (write_next) begin
      ram_waddr <= {!active_bank, write_entry_next};
    end
    for (int unsigned term = 0; term < NT; term++) begin
      if (term_write_next[term]) begin
        lower_waddr_q[term] <= {!active_bank, write_entry_next};
        upper_waddr_q[term] <= {!active_bank, write_entry_next - 1'b1};
      end
    end
  end

  assign ram_word = restore_we_q ? restore_word : write_word;

  // Keep a bank select per term for the lookups, taken at the edge that registers
  // the indices, so that it follows active_bank one clock late. Each copy toggles
  // from its own value for the same reason.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_bank_q <= '0;
    end else if (swap_done) begin
      lookup_bank_q <= ~lookup_bank_q;
    end
  end

  // Write replica, read by shadow writes from registers, so that no port drives its pins
  assign write_replica_re = write_valid_q;
  assign write_replica_raddr = {write_bank_q, write_entry_q};

  sdf_ram_1r1w #(
      .T    (entry_word_t),
      .DEPTH(RAM_DEPTH)
  ) u_write_replica (
      .clk  (clk),
      .we   (ram_write),
      .waddr(ram_waddr),
      .wdata(ram_word),
      .re   (write_replica_re),
      .raddr(write_replica_raddr),
      .rdata(write_replica_word)
  );

  // Read replica, read by host reads and the copy
  assign read_replica_re = copy_read || host_state == HOST_READ;
  assign read_replica_raddr = busy ? {active_bank, seq_entry} : {host_bank_q, host_entry_q};

  sdf_ram_1r1w #(
      .T    (entry_word_t),
      .DEPTH(RAM_DEPTH)
  ) u_read_replica (
      .clk  (clk),
      .we   (ram_write),
      .waddr(ram_waddr),
      .wdata(ram_word),
      .re   (read_replica_re),
      .raddr(read_replica_raddr),
      .rdata(read_replica_word)
  );

  // Point RAMs, entry e in the lower one and entry e + 1 in the upper one
  for (genvar slot = 0; slot < NS; slot++) begin : g_slot
    for (genvar term = 0; term < NT; term++) begin : g_term
      lut_index_t index;
      lut_index_t lower_index_q;
      lut_index_t upper_index_q;
      ram_addr_t  lower_raddr;
      ram_addr_t  upper_raddr;

      // Register the index for each RAM, so that no port drives a macro pin.
      // Index 63 reads word 62 of the upper RAM, which holds entry 63.
      assign index = lut_req.index[slot][term];

      always_ff @(posedge clk) begin
        lower_index_q <= index;
        upper_index_q <= (index == LAST_ENTRY) ? LAST_ENTRY - 1'b1 : index;
      end

      assign lower_raddr = {lookup_bank_q[term], lower_index_q};
      assign upper_raddr = {lookup_bank_q[term], upper_index_q};

      sdf_ram_1r1w #(
          .T    (lut_entry_t),
          .DEPTH(RAM_DEPTH)
      ) u_lower (
          .clk  (clk),
          .we   (lower_we_q[term]),
          .waddr(lower_waddr_q[term]),
          .wdata(ram_word[term]),
          .re   (1'b1),
          .raddr(lower_raddr),
          .rdata(read_entry[slot][term][0])
      );

      sdf_ram_1r1w #(
          .T    (lut_entry_t),
          .DEPTH(RAM_DEPTH)
      ) u_upper (
          .clk  (clk),
          .we   (upper_we_q[term]),
          .waddr(upper_waddr_q[term]),
          .wdata(ram_word[term]),
          .re   (1'b1),
          .raddr(upper_raddr),
          .rdata(read_entry[slot][term][1])
      );
    end
  end

  // Answer with the bank state taken with the indices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_bypass_q <= 1'b1;
      read_bypass <= 1'b1;
      read_bank <= 1'b0;
    end else begin
      lookup_bypass_q <= bypass;
      read_bypass <= lookup_bypass_q;
      read_bank <= lookup_bank_q[0];
    end
  end

  assign lut_rsp = '{entry: read_entry, bypass: read_bypass, bank: read_bank};

  // Rollback copy
  for (genvar macro = 0; macro < COPY_MACROS; macro++) begin : g_copy
    copy_slice_t read_slice;

    sdf_ram_sp #(
        .T    (copy_slice_t),
        .DEPTH(NE)
    ) u_ram (
        .clk  (clk),
        .en   (copy_we_q || restore_read),
        .we   (copy_we_q),
        .addr (copy_we_q ? copy_index_q : seq_entry),
        .wdata(read_replica_word[macro*TERMS_PER_MACRO+:TERMS_PER_MACRO]),
        .rdata(read_slice)
    );

    assign restore_word[macro*TERMS_PER_MACRO+:TERMS_PER_MACRO] = read_slice;
  end

`ifndef SYNTHESIS
  // Mirror both banks in a plain array, so each response can be matched to one bank
  entry_word_t model_word[NB][NE];
  logic [NT-1:0] model_written[NB][NE];
  lut_index_t [NS-1:0][NT-1:0] model_index;
  lut_entry_t [NB-1:0][NS-1:0][NT-1:0][1:0] model_entry;
  logic [NB-1:0][NS-1:0][NT-1:0] model_known;
  logic mixed;

  initial begin
    assert (CFG.dpd_terms == NT);
    assert (CFG.lut_entries == NE);
    assert (NT % COPY_MACROS == 0);
  end

  // Track each term apart, because a shadow write leaves the point RAMs of the
  // other terms alone while the access replicas take the whole word
  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < NT; term++) begin
      if (lower_we_q[term]) begin
        model_word[ram_waddr[LUT_ADDR_W]][ram_waddr[LUT_ADDR_W-1:0]][term] <= ram_word[term];
      end
    end
  end

  // Count only writes made after reset has acted. In a clock with rst_n low the write
  // controls still hold their start values, and the RAMs may take a word that the
  // mirror would place elsewhere.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < NB; bank++) begin
        for (int unsigned entry = 0; entry < NE; entry++) begin
          model_written[bank][entry] <= '0;
        end
      end
    end else begin
      for (int unsigned term = 0; term < NT; term++) begin
        if (lower_we_q[term]) begin
          model_written[ram_waddr[LUT_ADDR_W]][ram_waddr[LUT_ADDR_W-1:0]][term] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    model_index <= lut_req.index;
    for (int unsigned bank = 0; bank < NB; bank++) begin
      for (int unsigned slot = 0; slot < NS; slot++) begin
        for (int unsigned term = 0; term < NT; term++) begin
          lut_index_t low;
          lut_index_t high;
          low  = model_index[slot][term];
          high = (low == LAST_ENTRY) ? LAST_ENTRY : low + 1'b1;
          model_entry[bank][slot][term][0] <= model_word[bank][low][term];
          model_entry[bank][slot][term][1] <= model_word[bank][high][term];
          model_known[bank][slot][term] <= model_written[bank][low][term] && model_written[bank][high][term];
        end
      end
    end
  end

  always_comb begin
    mixed = 1'b0;
    for (int unsigned slot = 0; slot < NS; slot++) begin
      for (int unsigned term = 0; term < NT; term++) begin
        if (model_known[lut_rsp.bank][slot][term] &&
            lut_rsp.entry[slot][term] !== model_entry[lut_rsp.bank][slot][term]) begin
          mixed = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> !mixed)
  else $error("sdf_coef_bank: LUT response mixes two banks");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> lut_rsp.bank == $past(
      active_bank, 2
  ) && lut_rsp.bypass == $past(
      bypass, 2
  ))
  else $error("sdf_coef_bank: LUT response not from the bank state of its request");

  // Commands and accesses
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !swap && !rollback)
  else $error("sdf_coef_bank: swap or rollback command while busy");
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |-> !busy && !restore_we_q)
  else $error("sdf_coef_bank: shadow write accepted during a swap");
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> write_bank_q == !active_bank)
  else $error("sdf_coef_bank: shadow write lands in the active bank");
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid_q |-> merge_bank_q == !active_bank)
  else $error("sdf_coef_bank: shadow write lands in the active bank");

  // One write per RAM per clock
  assert property (@(posedge clk) disable iff (!rst_n) !(host_write && engine_write))
  else $error("sdf_coef_bank: host and engine write together");
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_valid_q && restore_we_q))
  else $error("sdf_coef_bank: shadow write and restore write together");
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid_q && restore_read))
  else $error("sdf_coef_bank: shadow write and restore read together");
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_we_q && restore_read))
  else $error("sdf_coef_bank: copy write and restore read together");
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read && host_state == HOST_READ))
  else $error("sdf_coef_bank: copy and host read collide");

  // No replica word read at the edge of its write unless forwarded
  assert property (@(posedge clk) disable iff (!rst_n)
      write_replica_re && ram_write && write_replica_raddr == ram_waddr |=> write_forward)
  else $error("sdf_coef_bank: write replica read at its write edge without forwarding");
  assert property (@(posedge clk) disable iff (!rst_n)
      read_replica_re && ram_write && read_replica_raddr == ram_waddr |=>
      host_state == HOST_SELECT && host_forward)
  else $error("sdf_coef_bank: read replica read at its write edge without forwarding");

  for (genvar slot = 0; slot < NS; slot++) begin : g_slot_check
    for (genvar term = 0; term < NT; term++) begin : g_term_check
      assert property (@(posedge clk) disable iff (!rst_n)
          !(lower_we_q[term] && lower_waddr_q[term] == g_slot[slot].g_term[term].lower_raddr ||
            upper_we_q[term] && upper_waddr_q[term] == g_slot[slot].g_term[term].upper_raddr))
      else $error("sdf_coef_bank: point RAM read at the edge of its write");
    end
  end

  // Replicated write ports and bank selects
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> lookup_bank_q == {NT{$past(
      active_bank
  )}})
  else $error("sdf_coef_bank: lookup bank select copies differ");
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write == (merge_valid_q || restore_we_q) &&
      lower_we_q == (restore_we_q ? '1 : {NT{merge_valid_q}} & (NT'(1) << merge_term_q)))
  else $error("sdf_coef_bank: write enables out of step");
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write |-> ram_waddr == {!active_bank, restore_we_q ? restore_index_q : merge_entry_q})
  else $error("sdf_coef_bank: replica write address out of step");
  for (genvar term = 0; term < NT; term++) begin : g_write_check
    assert property (@(posedge clk) disable iff (!rst_n)
        lower_we_q[term] |-> lower_waddr_q[term] == ram_waddr &&
        (upper_we_q[term] == (ram_waddr[LUT_ADDR_W-1:0] != '0)) &&
        (!upper_we_q[term] || upper_waddr_q[term] == ram_waddr - 1'b1))
    else $error("sdf_coef_bank: point RAM write address out of step");
  end

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |-> host_req.valid)
  else $error("sdf_coef_bank: host response without a request");
  assert property (@(posedge clk) disable iff (!rst_n) host_req.valid && !host_rsp.ready |=> host_req.valid && $stable(
      host_req
  ))
  else $error("sdf_coef_bank: host request changed before its response");
  assert property (@(posedge clk) disable iff (!rst_n) engine_rsp.ready |-> engine_req.valid)
  else $error("sdf_coef_bank: engine response without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_req.valid && !engine_rsp.ready |=> engine_req.valid && $stable(
      engine_req
  ))
  else $error("sdf_coef_bank: engine request changed before its response");

  // Whole rollback copy behind every table rollback state
  logic [LUT_ADDR_W:0] copy_count;
  logic copy_whole;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_count <= '0;
      copy_whole <= 1'b0;
    end else if (copy_we_q) begin
      copy_count <= copy_count + 1'b1;
      copy_whole <= copy_count == (LUT_ADDR_W + 1)'(NE - 1);
    end else if (!busy) begin
      copy_count <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      copy_we_q |-> copy_index_q == copy_count[LUT_ADDR_W-1:0])
  else $error("sdf_coef_bank: rollback copy out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
      rollback_valid && !rollback_bypass && !busy |-> copy_whole)
  else $error("sdf_coef_bank: table rollback state without a whole copy");
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_read |-> read_replica_raddr[LUT_ADDR_W] == active_bank)
  else $error("sdf_coef_bank: rollback copy read from the shadow bank");
`endif

endmodule
