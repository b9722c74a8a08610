// CFR pulse allocator

module sdf_cfr_alloc #(
    parameter sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned INDEX_W = sdf_cfr_stage_pkg::CPG_INDEX_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic [sdf_pkg::NUM_GROUPS-1:0][3:0] guaranteed,
    input  logic                                request,
    input  logic                                request_owner,
    input  logic                                request_slot,
    output logic                                grant,
    output logic [            INDEX_W-1:0]      grant_index,
    output logic [sdf_pkg::NUM_GROUPS-1:0]      drop,
    output logic [   sdf_pkg::NUM_CPG-1:0]      busy
);

  import sdf_pkg::*;
  import sdf_cfr_stage_pkg::*;

  localparam int unsigned COUNT_BITS = $clog2(NUM_CPG + 1);

  typedef logic [COUNT_BITS-1:0] number_t;

  logic [NUM_CPG-1:0][COUNT_W-1:0] remaining;
  logic [NUM_CPG-1:0] owner;
  number_t [NUM_GROUPS-1:0] share;
  number_t [NUM_GROUPS-1:0] used;
  number_t [NUM_GROUPS-1:0] unused;
  number_t free_count;
  logic found;
  logic [INDEX_W-1:0] lowest_free;
  logic allowed;
  logic take;

  // Clamp the shares to the generator count, group 0 first
  always_comb begin
    share[0] = (number_t'(guaranteed[0]) > number_t'(NUM_CPG))
             ? number_t'(NUM_CPG) : number_t'(guaranteed[0]);
    share[1] = (number_t'(guaranteed[1]) > number_t'(NUM_CPG) - share[0])
             ? number_t'(NUM_CPG) - share[0] : number_t'(guaranteed[1]);
  end

  // Count busy generators per group and free ones
  always_comb begin
    used = '0;
    free_count = '0;
    for (int unsigned index = 0; index < NUM_CPG; index++) begin
      busy[index] = remaining[index] != '0;
      if (busy[index]) begin
        used[owner[index]] = used[owner[index]] + 1'b1;
      end else begin
        free_count = free_count + 1'b1;
      end
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      unused[group] = (share[group] > used[group]) ? share[group] - used[group] : '0;
    end
  end

  // Pick the lowest-numbered free generator
  always_comb begin
    found = 1'b0;
    lowest_free = '0;
    for (int index = NUM_CPG - 1; index >= 0; index--) begin
      if (!busy[index]) begin
        found = 1'b1;
        lowest_free = INDEX_W'(index);
      end
    end
  end

  // Leave the other group's unused share free
  assign allowed = free_count > unused[!request_owner];
  assign take = request && found && allowed;

  // Grant or drop, and count down the hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
      owner <= '0;
      grant <= 1'b0;
      grant_index <= '0;
      drop <= '0;
    end else if (clear) begin
      remaining <= '0;
      owner <= '0;
      grant <= 1'b0;
      grant_index <= '0;
      drop <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        if (remaining[index] != '0) begin
          remaining[index] <= remaining[index] - 1'b1;
        end
      end
      if (take) begin
        remaining[lowest_free] <= COUNT_W'(HOLD_CLOCKS) + COUNT_W'(request_slot);
        owner[lowest_free] <= request_owner;
      end
      grant <= take;
      grant_index <= lowest_free;
      drop <= '0;
      if (request && !take) begin
        drop[request_owner] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cpg == NUM_CPG);
  end

  // No generator holds two peaks
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy[lowest_free])
  else $error("sdf_cfr_alloc: busy generator assigned");

  for (genvar index = 0; index < NUM_CPG; index++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      grant && grant_index == index |=> !(grant && grant_index == index) [* HOLD_CLOCKS])
    else $error("sdf_cfr_alloc: generator %0d granted again inside its span", index);
  end

  // Guaranteed share of the other group stays free
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free_count > unused[!request_owner])
  else $error("sdf_cfr_alloc: other group's share taken");
  assert property (@(posedge clk) disable iff (!rst_n) (share[0] + share[1]) <= number_t'(NUM_CPG))
  else $error("sdf_cfr_alloc: shares exceed the generators");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop) && !(grant && drop != '0))
  else $error("sdf_cfr_alloc: grant and drop together");
`endif

endmodule
