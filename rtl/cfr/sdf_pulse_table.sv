// CFR pulse table

module sdf_pulse_table #(
    parameter sdf_pkg::cfg_t CFG   = sdf_pkg::CFG_DEFAULT,
    parameter type           req_t = sdf_pkg::mem_req_t,
    parameter type           rsp_t = sdf_pkg::mem_rsp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  req_t                  req,
    output rsp_t                  rsp,
    output sdf_pkg::pulse_table_t pulse_table
);

  import sdf_pkg::*;

  localparam int unsigned ENTRY_W = $clog2(PULSE_HALF);
  localparam int unsigned CARRIER_W = $clog2(NUM_CARRIERS);
  localparam int unsigned WORD_W = CARRIER_W + ENTRY_W;

  pulse_table_t table_q;
  logic in_range;
  logic [CARRIER_W-1:0] carrier;
  logic [ENTRY_W-1:0] entry;

  // Decode the word address
  assign in_range = req.addr < MEM_ADDR_W'(NUM_CARRIERS * PULSE_HALF);
  assign carrier = req.addr[WORD_W-1:ENTRY_W];
  assign entry = req.addr[ENTRY_W-1:0];

  // Write on the accepting clock. The table is configuration data like the
  // LUT banks, so reset leaves it alone.
  always_ff @(posedge clk) begin
    if (req.valid && req.write && in_range) begin
      table_q[carrier][entry] <= req.wdata[PULSE_W-1:0];
    end
  end

  // Answer in the same clock
  always_comb begin
    rsp.ready = req.valid;
    rsp.error = req.valid && !in_range;
    rsp.rdata = '0;
    if (req.valid && !req.write && in_range) begin
      rsp.rdata = DATA_W'(signed'(table_q[carrier][entry]));
    end
  end

  assign pulse_table = table_q;

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_carriers == NUM_CARRIERS);
    assert (CFG.pulse_span == PULSE_SPAN);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsp.ready == req.valid)
  else $error("sdf_pulse_table: request not answered in its clock");
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> !$isunknown(
      {req.write, req.addr}
  ))
  else $error("sdf_pulse_table: unknown request");
  assert property (@(posedge clk) disable iff (!rst_n) rsp.error |-> !in_range)
  else $error("sdf_pulse_table: error inside the table");
`endif

endmodule
