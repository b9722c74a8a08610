// Coefficient bank swap sequencer

module sdf_coef_swap (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           swap,
    input  logic                           rollback,
    output logic                           busy,
    output logic                           active_bank,
    output logic                           bypass,
    output logic                           rollback_valid,
    output logic                           rollback_bypass,
    output logic                           swap_done,
    output logic                           copy_read,
    output logic                           restore_read,
    output logic [sdf_pkg::LUT_ADDR_W-1:0] entry
);

  import sdf_pkg::*;
  import sdf_dpd_pkg::*;

  localparam int unsigned COUNT_W = LUT_ADDR_W + 1;
  localparam logic [COUNT_W-1:0] FLIP_COUNT = COUNT_W'(SWAP_FLIP_CLOCKS - 1);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SWAP_COPY,
    SEQ_SWAP_BYPASS,
    SEQ_ROLLBACK_COPY,
    SEQ_ROLLBACK_BYPASS
  } seq_state_t;

  seq_state_t state;
  logic [COUNT_W-1:0] count;
  logic moving;
  logic flip;

  // Start on a request, flip after a fixed count whatever the kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      count <= '0;
      active_bank <= 1'b0;
      bypass <= 1'b1;
      rollback_valid <= 1'b0;
      rollback_bypass <= 1'b0;
      swap_done <= 1'b0;
    end else begin
      swap_done <= 1'b0;
      if (state == SEQ_IDLE) begin
        count <= '0;
        if (rollback && rollback_valid) begin
          state <= rollback_bypass ? SEQ_ROLLBACK_BYPASS : SEQ_ROLLBACK_COPY;
        end else if (swap && bypass) begin
          state <= SEQ_SWAP_BYPASS;
        end else if (swap) begin
          state <= SEQ_SWAP_COPY;
          rollback_valid <= 1'b0;
        end
      end else if (flip) begin
        state <= SEQ_IDLE;
        count <= '0;
        active_bank <= !active_bank;
        swap_done <= 1'b1;
        bypass <= state == SEQ_ROLLBACK_BYPASS;
        if (state == SEQ_SWAP_COPY || state == SEQ_SWAP_BYPASS) begin
          rollback_valid  <= 1'b1;
          rollback_bypass <= state == SEQ_SWAP_BYPASS;
        end
      end else begin
        count <= count + 1'b1;
      end
    end
  end

  assign busy = state != SEQ_IDLE;
  assign flip = busy && count == FLIP_COUNT;
  assign moving = count < COUNT_W'(LUT_ENTRIES);
  assign copy_read = state == SEQ_SWAP_COPY && moving;
  assign restore_read = state == SEQ_ROLLBACK_COPY && moving;
  assign entry = count[LUT_ADDR_W-1:0];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !swap && !rollback)
  else $error("sdf_coef_swap: command while a swap is pending");
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> count == '0)
  else $error("sdf_coef_swap: count left running");
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> count <= FLIP_COUNT)
  else $error("sdf_coef_swap: count past the flip");
  assert property (@(posedge clk) disable iff (!rst_n) !bypass && state != SEQ_SWAP_COPY |-> rollback_valid)
  else $error("sdf_coef_swap: active table without a rollback state");
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> !rollback_valid || rollback_bypass)
  else $error("sdf_coef_swap: bypass with a table as rollback state");
  assert property (@(posedge clk) disable iff (!rst_n) $changed(active_bank) |-> swap_done)
  else $error("sdf_coef_swap: select flipped without a swap");
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap || rollback && rollback_valid) && !busy |-> ##(SWAP_FLIP_CLOCKS + 1) swap_done)
  else $error("sdf_coef_swap: swap did not take effect at its fixed time");
`endif

endmodule
