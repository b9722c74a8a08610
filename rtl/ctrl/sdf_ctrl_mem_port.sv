// Memory window port

module sdf_ctrl_mem_port #(
    parameter type req_t = sdf_pkg::mem_req_t,
    parameter type rsp_t = sdf_pkg::mem_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           write,
    input  logic [sdf_pkg::MEM_ADDR_W-1:0] addr,
    input  logic [    sdf_pkg::DATA_W-1:0] wdata,
    output logic                           done,
    output logic                           error,
    output logic [    sdf_pkg::DATA_W-1:0] rdata,
    output req_t                           req,
    input  rsp_t                           rsp
);

  // Hold the request until the memory answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req   <= '0;
      error <= 1'b0;
      rdata <= '0;
    end else if (start) begin
      req.valid <= 1'b1;
      req.write <= write;
      req.addr  <= addr;
      req.wdata <= wdata;
    end else if (req.valid && rsp.ready) begin
      req.valid <= 1'b0;
      error <= rsp.error;
      rdata <= rsp.rdata;
    end
  end

  assign done = req.valid && rsp.ready;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) req.valid && !rsp.ready |=> req.valid && $stable(
      req
  ))
  else $error("sdf_ctrl_mem_port: request changed before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !req.valid)
  else $error("sdf_ctrl_mem_port: second request outstanding");
`endif

endmodule
