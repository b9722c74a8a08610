// Allocator proof harness

module sdf_cfr_alloc_formal (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear,
    input logic [sdf_pkg::NUM_GROUPS-1:0][3:0] guaranteed,
    input logic                                request,
    input logic                                request_owner,
    input logic                                request_slot
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned NUMBER_W = $clog2(NUM_CPG + 1);

  typedef logic [NUMBER_W-1:0] number_t;

  logic grant;
  logic [CPG_INDEX_W-1:0] grant_index;
  logic [NUM_GROUPS-1:0] drop;
  logic [NUM_CPG-1:0] busy;
  logic started = 1'b0;

  sdf_cfr_alloc #(
      .CFG(CFG_DEFAULT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .guaranteed   (guaranteed),
      .request      (request),
      .request_owner(request_owner),
      .request_slot (request_slot),
      .grant        (grant),
      .grant_index  (grant_index),
      .drop         (drop),
      .busy         (busy)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep a hold count and an owner per generator from the grants alone
  logic [NUM_CPG-1:0][COUNT_W-1:0] hold;
  logic [NUM_CPG-1:0] holder;
  logic request_last;
  logic owner_last;
  logic slot_last;
  logic room_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
      holder <= '0;
      request_last <= 1'b0;
      owner_last <= 1'b0;
      slot_last <= 1'b0;
    end else begin
      request_last <= request && !clear;
      owner_last <= request_owner;
      slot_last <= request_slot;
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        if (clear) begin
          hold[index] <= '0;
        end else if (grant && 32'(grant_index) == index) begin
          hold[index]   <= COUNT_W'(HOLD_CLOCKS) + COUNT_W'(slot_last) - 1'b1;
          holder[index] <= owner_last;
        end else if (hold[index] != '0) begin
          hold[index] <= hold[index] - 1'b1;
        end
      end
    end
  end

  // Find the room of the requesting group from the same counts
  number_t [NUM_GROUPS-1:0] share;
  number_t [NUM_GROUPS-1:0] held;
  number_t free;
  number_t other_unused;
  logic other;
  logic [NUM_CPG-1:0] taken;

  always_comb begin
    share[0] = number_t'(guaranteed[0]) > number_t'(NUM_CPG) ? number_t'(NUM_CPG)
                                                             : number_t'(guaranteed[0]);
    share[1] = number_t'(guaranteed[1]) > number_t'(NUM_CPG) - share[0]
             ? number_t'(NUM_CPG) - share[0] : number_t'(guaranteed[1]);
    held = '0;
    free = '0;
    for (int unsigned index = 0; index < NUM_CPG; index++) begin
      taken[index] = hold[index] != '0 || grant && 32'(grant_index) == index;
      if (taken[index]) begin
        held[holder_now(index)] = held[holder_now(index)] + 1'b1;
      end else begin
        free = free + 1'b1;
      end
    end
    other = !request_owner;
    other_unused = share[other] > held[other] ? share[other] - held[other] : '0;
  end

  function automatic logic holder_now(int unsigned index);
    return grant && 32'(grant_index) == index ? owner_last : holder[index];
  endfunction

  logic [NUM_CPG-1:0] free_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_last <= 1'b0;
      free_last <= '0;
    end else begin
      room_last <= free > other_unused;
      free_last <= ~taken;
    end
  end

  // Check every grant and drop
  always_comb begin
    if (rst_n && started) begin
      if (grant) assert (free_last[grant_index]);
      if (grant) assert (request_last && room_last);
      if (request_last && room_last) assert (grant);
      if (request_last && !room_last) assert (drop[owner_last] && !drop[!owner_last]);
      if (!request_last) assert (!grant && drop == '0);
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        assert (busy[index] == taken[index]);
      end
    end
  end

  // Tie the harness counts to the allocator state, which makes the proof inductive
  always_comb begin
    if (rst_n && started) begin
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        if (grant && 32'(grant_index) == index) begin
          assert (dut.remaining[index] == COUNT_W'(HOLD_CLOCKS) + COUNT_W'(slot_last));
        end else begin
          assert (dut.remaining[index] == hold[index]);
        end
        if (taken[index]) assert (dut.owner[index] == holder_now(index));
      end
    end
  end

  // Reach a grant of the last generator and a drop beside free generators
  always_comb begin
    if (rst_n && started) begin
      cover (grant && 32'(grant_index) == NUM_CPG - 1);
      cover (request_last && !room_last && free != '0 && !clear);
      cover (grant && owner_last && held[0] < share[0]);
    end
  end

endmodule
