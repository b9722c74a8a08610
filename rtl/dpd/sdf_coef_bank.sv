// DPD coefficient bank

module sdf_coef_bank #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  sdf_pkg::mem_req_t    host_req,
    output sdf_pkg::mem_rsp_t    host_rsp,
    input  logic                 swap,
    input  logic                 rollback,
    input  logic                 engine_own,
    input  sdf_pkg::mem_req_t    engine_req,
    output sdf_pkg::mem_rsp_t    engine_rsp,
    input  sdf_pkg::lut_rd_req_t lut_req,
    output sdf_pkg::lut_rd_rsp_t lut_rsp,
    output logic                 busy,
    output logic                 active_bank,
    output logic                 bypass,
    output logic                 rollback_valid,
    output logic                 rollback_bypass,
    output logic                 swap_done
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned NT = DPD_TERMS;
  localparam int unsigned NE = LUT_ENTRIES;
  localparam int unsigned NB = 2;

  typedef lut_entry_t [NE-1:0] lut_t;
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

  // Banks
  lut_t [NB-1:0][NT-1:0] bank_entries;
  lut_t [NT-1:0] active_entries;
  lut_t [NT-1:0] next_entries;

  // Copy, restore and host read path
  logic aux_bank;
  lut_index_t aux_index;
  entry_word_t aux_word;
  logic copy_we_q;
  lut_index_t copy_index_q;
  entry_word_t restore_word;
  logic restore_we_q;
  lut_index_t restore_index_q;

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
  logic engine_error_q;

  // Shadow write port
  logic write_valid;
  logic [TERM_ADDR_W-1:0] write_term;
  lut_index_t write_entry;
  logic write_part;
  logic [LUT_W-1:0] write_value;

  // Active-bank read
  lut_entry_t [NS-1:0][NT-1:0][1:0] read_entry;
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
          host_state   <= HOST_RESPOND;
          host_error_q <= 1'b0;
          host_rdata_q <= DATA_W'(host_part_q ? aux_word[host_term_q].q : aux_word[host_term_q].i);
        end
        default: begin
          host_state <= HOST_IDLE;
        end
      endcase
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

  assign engine_rsp  = '{ready: engine_state == ENGINE_RESPOND, error: engine_error_q, rdata: '0};

  // Merge the shadow writers; host and engine exclude each other through engine_own
  assign write_valid = host_write || engine_write;
  assign write_term  = host_write ? host_addr.term : engine_addr.term;
  assign write_entry = host_write ? host_addr.entry : engine_addr.entry;
  assign write_part  = host_write ? host_addr.part : engine_addr.part;
  assign write_value = host_write ? host_req.wdata[LUT_W-1:0] : engine_req.wdata[LUT_W-1:0];

  // Bank storage, written only while it is the shadow
  for (genvar bank = 0; bank < NB; bank++) begin : g_bank
    for (genvar term = 0; term < NT; term++) begin : g_term
      logic write_this;
      logic write_i;
      logic write_q;
      lut_index_t write_index;
      lut_entry_t write_data;

      assign write_this = write_valid && write_term == TERM_ADDR_W'(term);
      assign write_i = active_bank != 1'(bank) && (restore_we_q || write_this && !write_part);
      assign write_q = active_bank != 1'(bank) && (restore_we_q || write_this && write_part);
      assign write_index = restore_we_q ? restore_index_q : write_entry;
      assign write_data = restore_we_q ? restore_word[term] : '{i: write_value, q: write_value};

      sdf_dpd_lut u_lut (
          .clk        (clk),
          .write_i    (write_i),
          .write_q    (write_q),
          .write_index(write_index),
          .write_data (write_data),
          .entries    (bank_entries[bank][term])
      );
    end
  end

  // Select the active bank, and wire each entry to its upper neighbour
  always_comb begin
    for (int unsigned term = 0; term < NT; term++) begin
      active_entries[term] = active_bank ? bank_entries[1][term] : bank_entries[0][term];
      for (int unsigned index = 0; index < NE; index++) begin
        next_entries[term][index] = active_entries[term][(index==NE-1)?index : index+1];
      end
    end
  end

  // Read every term of both samples from the active bank
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NS; slot++) begin
      for (int unsigned term = 0; term < NT; term++) begin
        read_entry[slot][term][0] <= active_entries[term][lut_req.index[slot][term]];
        read_entry[slot][term][1] <= next_entries[term][lut_req.index[slot][term]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bypass <= 1'b1;
      read_bank   <= 1'b0;
    end else begin
      read_bypass <= bypass;
      read_bank   <= active_bank;
    end
  end

  assign lut_rsp   = '{entry: read_entry, bypass: read_bypass, bank: read_bank};

  // Read one entry index of every term, for the copy or for the host
  assign aux_bank  = busy ? active_bank : host_bank_q;
  assign aux_index = busy ? seq_entry : host_entry_q;

  always_ff @(posedge clk) begin
    if (copy_read || host_state == HOST_READ) begin
      for (int unsigned term = 0; term < NT; term++) begin
        aux_word[term] <= aux_bank ? bank_entries[1][term][aux_index] : bank_entries[0][term][aux_index];
      end
    end
  end

  // Pace the copy writes and restore writes one clock behind their reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_we_q <= 1'b0;
      copy_index_q <= '0;
      restore_we_q <= 1'b0;
      restore_index_q <= '0;
    end else begin
      copy_we_q <= copy_read;
      copy_index_q <= seq_entry;
      restore_we_q <= restore_read;
      restore_index_q <= seq_entry;
    end
  end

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
        .wdata(aux_word[macro*TERMS_PER_MACRO+:TERMS_PER_MACRO]),
        .rdata(read_slice)
    );

    assign restore_word[macro*TERMS_PER_MACRO+:TERMS_PER_MACRO] = read_slice;
  end

`ifndef SYNTHESIS
  lut_entry_t [NB-1:0][NS-1:0][NT-1:0][1:0] check_entry;

  initial begin
    assert (CFG.dpd_terms == NT);
    assert (CFG.lut_entries == NE);
    assert (NT % COPY_MACROS == 0);
  end

  // Read both banks separately, so the response can be matched to one of them
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < NB; bank++) begin
      for (int unsigned slot = 0; slot < NS; slot++) begin
        for (int unsigned term = 0; term < NT; term++) begin
          int unsigned index;
          index = int'(lut_req.index[slot][term]);
          check_entry[bank][slot][term][0] <= bank_entries[bank][term][index];
          check_entry[bank][slot][term][1] <= bank_entries[bank][term][(index<NE-1)?index+1 : NE-1];
        end
      end
    end
  end

  // Compare with === because the banks are not reset and read as unknown before the first load
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> lut_rsp.entry === check_entry[lut_rsp.bank])
  else $error("sdf_coef_bank: LUT response mixes two banks");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> lut_rsp.bank == $past(
      active_bank
  ) && lut_rsp.bypass == $past(
      bypass
  ))
  else $error("sdf_coef_bank: LUT response not from the active bank");
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !swap && !rollback)
  else $error("sdf_coef_bank: swap or rollback command while busy");
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !busy && !restore_we_q)
  else $error("sdf_coef_bank: shadow written during a swap");
  assert property (@(posedge clk) disable iff (!rst_n) !(host_write && engine_write))
  else $error("sdf_coef_bank: host and engine write together");
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_read && host_state == HOST_READ))
  else $error("sdf_coef_bank: copy and host read collide");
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
`endif

endmodule
