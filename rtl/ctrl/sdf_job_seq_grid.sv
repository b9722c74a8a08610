// Job sequencer slot grid and builds

module sdf_job_seq_grid #(
    parameter  sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches
) (
    input  logic                               clk,
    // Assertions sample rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  sdf_pkg::MAX_BRANCHES-1:0] requests,
    input  logic [    sdf_pkg::SLOT_LEN_W-1:0] slot_len,
    input  logic [                     NB-1:0] build_request,
    input  logic [                     NB-1:0] swap_busy,
    // Scheduler answer and the sequencer taking up slots
    input  logic                               grant_now,
    input  logic [sdf_pkg::BRANCH_INDEX_W-1:0] grant_branch_now,
    input  logic                               idle,
    output logic                               slot_waiting,
    output logic                               pickup_adapt,
    output logic                               pickup_build,
    output logic [sdf_pkg::BRANCH_INDEX_W-1:0] pickup_branch,
    output logic                               decide_next,
    output logic                               slot_last,
    output logic                               slot_second_last,
    output logic [                       15:0] slot_count,
    // Swaps that the sequencer requests and builds that end without one
    input  logic                               swap_issue,
    input  logic                               swap_build,
    input  logic [                     NB-1:0] swap_hot,
    input  logic [                     NB-1:0] build_drop,
    output logic [                     NB-1:0] build_busy,
    output logic [                     NB-1:0] swap_complete
);

  import sdf_pkg::*;

  localparam int unsigned MIN_SLOT_LEN = 256;

  typedef logic [BRANCH_INDEX_W-1:0] branch_t;

  // Pick the lowest branch of a mask
  function automatic branch_t lowest(logic [NB-1:0] mask);
    branch_t index = '0;
    for (int position = NB - 1; position >= 0; position--) begin
      if (mask[position]) begin
        index = BRANCH_INDEX_W'(position);
      end
    end
    return index;
  endfunction

  logic grid_on;
  logic [SLOT_LEN_W-1:0] slot_left;
  logic [SLOT_LEN_W-1:0] slot_clocks;
  logic [NB-1:0] build_waiting;
  logic boundary_next;
  branch_t build_choice;

  assign slot_last = grid_on && slot_left == '0;
  assign slot_second_last = grid_on && slot_left == SLOT_LEN_W'(1);
  assign boundary_next = (slot_last || !grid_on) && (build_waiting != '0 || requests != '0);
  assign decide_next = boundary_next && build_waiting == '0;
  assign build_choice = lowest(build_waiting);
  assign slot_clocks = (slot_len < SLOT_LEN_W'(MIN_SLOT_LEN)) ? SLOT_LEN_W'(MIN_SLOT_LEN) : slot_len;

  // Slots waiting to be taken up
  logic build_slot_ready;
  branch_t build_slot_branch;
  logic grant_ready;
  branch_t grant_branch;

  // A slot granted or begun while the one before it still stops is waiting
  logic build_slot_late;

  assign slot_waiting = grant_ready || build_slot_late;
  assign pickup_build = idle && build_slot_ready;
  assign pickup_adapt = idle && !build_slot_ready && (grant_ready || grant_now);
  assign pickup_branch = build_slot_ready ? build_slot_branch :
      grant_ready ? grant_branch : grant_branch_now;

  // Count slots from their boundaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_on <= 1'b0;
      slot_left <= '0;
      slot_count <= '0;
      build_slot_ready <= 1'b0;
      build_slot_late <= 1'b0;
      build_slot_branch <= '0;
      grant_ready <= 1'b0;
      grant_branch <= '0;
    end else begin
      if (boundary_next) begin
        grid_on <= 1'b1;
        slot_left <= slot_clocks - 1'b1;
        slot_count <= slot_count + 1'b1;
      end else if (slot_last) begin
        grid_on <= 1'b0;
      end else if (grid_on) begin
        slot_left <= slot_left - 1'b1;
      end

      if (boundary_next && build_waiting != '0) begin
        build_slot_ready  <= 1'b1;
        build_slot_branch <= build_choice;
      end else if (pickup_build) begin
        build_slot_ready <= 1'b0;
      end
      build_slot_late <= build_slot_ready && !pickup_build;

      if (grant_now && !pickup_adapt) begin
        grant_ready  <= 1'b1;
        grant_branch <= grant_branch_now;
      end else if (pickup_adapt) begin
        grant_ready <= 1'b0;
      end
    end
  end

  // Track builds from request to swap
  logic [NB-1:0] swap_watch;
  logic [NB-1:0] swap_watch_build;
  logic [NB-1:0] busy_before;

  assign swap_complete = swap_watch & busy_before & ~swap_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_waiting <= '0;
      build_busy <= '0;
      swap_watch <= '0;
      swap_watch_build <= '0;
      busy_before <= '0;
    end else begin
      busy_before <= swap_busy;
      for (int unsigned index = 0; index < NB; index++) begin
        if (build_request[index]) begin
          build_waiting[index] <= 1'b1;
          build_busy[index] <= 1'b1;
        end else if (boundary_next && build_waiting != '0 &&
                     build_choice == BRANCH_INDEX_W'(index)) begin
          build_waiting[index] <= 1'b0;
        end

        // Watch a swap from its request to its flip
        if (swap_complete[index]) begin
          swap_watch[index] <= 1'b0;
          swap_watch_build[index] <= 1'b0;
          if (swap_watch_build[index]) begin
            build_busy[index] <= 1'b0;
          end
        end
        if (swap_issue && swap_hot[index]) begin
          swap_watch[index] <= 1'b1;
          swap_watch_build[index] <= swap_build;
        end

        if (build_drop[index]) begin
          build_busy[index] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Slots taken up before the next boundary
  assert property (@(posedge clk) disable iff (!rst_n) boundary_next |->
      !build_slot_ready && !grant_ready)
  else $error("sdf_job_seq_grid: slot not taken up before the next boundary");

  assert property (@(posedge clk) disable iff (!rst_n) grant_now |-> !grant_ready)
  else $error("sdf_job_seq_grid: scheduler answered twice");

  assert property (@(posedge clk) disable iff (!rst_n) (build_request & build_busy) == '0)
  else $error("sdf_job_seq_grid: build requested while one is busy");

  assert property (@(posedge clk) disable iff (!rst_n) (build_drop & ~build_busy) == '0)
  else $error("sdf_job_seq_grid: dropped a build that was not busy");
`endif

endmodule
