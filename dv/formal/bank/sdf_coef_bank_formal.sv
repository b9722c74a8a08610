// Coefficient bank proof harness

module sdf_coef_bank_formal (
    input logic                 clk,
    input logic                 rst_n,
    input sdf_pkg::mem_req_t    host_req,
    input logic                 swap,
    input logic                 rollback,
    input logic                 engine_own,
    input sdf_pkg::mem_req_t    engine_req,
    input sdf_pkg::lut_rd_req_t lut_req
);

  import sdf_pkg::*;

  localparam int unsigned NS = SAMPLES_PER_CLK;
  localparam int unsigned NT = DPD_TERMS;
  localparam int unsigned COUNT_W = LUT_ADDR_W + 1;

  mem_rsp_t host_rsp;
  mem_rsp_t engine_rsp;
  lut_rd_rsp_t lut_rsp;
  logic busy;
  logic active_bank;
  logic bypass;
  logic rollback_valid;
  logic rollback_bypass;
  logic swap_done;
  logic started = 1'b0;

  sdf_coef_bank #(
      .CFG(CFG_DEFAULT)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .swap           (swap),
      .rollback       (rollback),
      .engine_own     (engine_own),
      .engine_req     (engine_req),
      .engine_rsp     (engine_rsp),
      .lut_req        (lut_req),
      .lut_rsp        (lut_rsp),
      .busy           (busy),
      .active_bank    (active_bank),
      .bypass         (bypass),
      .rollback_valid (rollback_valid),
      .rollback_bypass(rollback_bypass),
      .swap_done      (swap_done)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Send no command while a swap is pending
  always_comb begin
    if (busy) assume (!swap && !rollback);
  end

  // Keep the bank state of the last two clocks
  logic active_last;
  logic bypass_last;
  logic active_before;
  logic bypass_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_last <= 1'b0;
      bypass_last <= 1'b1;
      active_before <= 1'b0;
      bypass_before <= 1'b1;
    end else begin
      active_last <= active_bank;
      bypass_last <= bypass;
      active_before <= active_last;
      bypass_before <= bypass_last;
    end
  end

  // Follow the copy of the active table into the rollback RAM
  logic [COUNT_W-1:0] copy_count;
  logic copy_whole;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_count <= '0;
      copy_whole <= 1'b0;
    end else if (dut.copy_we_q) begin
      copy_count <= copy_count + 1'b1;
      copy_whole <= copy_count == COUNT_W'(LUT_ENTRIES - 1);
    end else if (!busy) begin
      copy_count <= '0;
    end
  end

  // Check every read of the clock against the bank taken with its index
  for (genvar slot = 0; slot < NS; slot++) begin : g_slot
    for (genvar term = 0; term < NT; term++) begin : g_term
      always_comb begin
        if (rst_n && started) begin
          assert (dut.g_slot[slot].g_term[term].lower_raddr[LUT_ADDR_W] == active_last);
          assert (dut.g_slot[slot].g_term[term].upper_raddr[LUT_ADDR_W] == active_last);
          if (dut.lower_we_q[term]) begin
            assert (dut.lower_waddr_q[term][LUT_ADDR_W] !=
                    dut.g_slot[slot].g_term[term].lower_raddr[LUT_ADDR_W]);
          end
          if (dut.upper_we_q[term]) begin
            assert (dut.upper_waddr_q[term][LUT_ADDR_W] !=
                    dut.g_slot[slot].g_term[term].upper_raddr[LUT_ADDR_W]);
          end
        end
      end
    end
  end

  // Check that no write lands in the bank being read
  always_comb begin
    if (rst_n && started) begin
      for (int unsigned term = 0; term < NT; term++) begin
        if (dut.lower_we_q[term]) assert (dut.lower_waddr_q[term][LUT_ADDR_W] != active_bank);
        if (dut.upper_we_q[term]) assert (dut.upper_waddr_q[term][LUT_ADDR_W] != active_bank);
      end
      if (dut.ram_write) assert (dut.ram_waddr[LUT_ADDR_W] != active_bank);
    end
  end

  // Check the response bank and the rollback state
  always_comb begin
    if (rst_n && started) begin
      assert (lut_rsp.bank == active_before);
      assert (lut_rsp.bypass == bypass_before);
      if (dut.copy_read) assert (dut.read_replica_raddr[LUT_ADDR_W] == active_bank);
      if (dut.copy_we_q) assert (dut.copy_index_q == copy_count[LUT_ADDR_W-1:0]);
      if (rollback_valid && !rollback_bypass && !busy) assert (copy_whole);
      if (bypass) assert (!rollback_valid || rollback_bypass);
    end
  end

  // Reach a swap out of bypass and a reset in mid-swap
  logic busy_last;

  always_ff @(posedge clk) busy_last <= busy;

  always_comb begin
    if (rst_n && started) begin
      cover (swap_done && !bypass && rollback_valid && rollback_bypass);
      cover (dut.ram_write && !dut.restore_we_q && swap);
    end
    if (started) cover (!rst_n && busy_last);
  end

endmodule
