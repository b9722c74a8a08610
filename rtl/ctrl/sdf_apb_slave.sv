// APB4 slave front end

module sdf_apb_slave #(
    parameter int unsigned ADDR_W = 18,
    parameter type req_t = sdf_ctrl_pkg::apb_req_t,
    parameter type rsp_t = sdf_pkg::mem_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [         ADDR_W-1:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [sdf_pkg::DATA_W-1:0] pwdata,
    input  logic [                3:0] pstrb,
    input  logic [                2:0] pprot,
    output logic                       pready,
    output logic [sdf_pkg::DATA_W-1:0] prdata,
    output logic                       pslverr,
    output req_t                       req,
    input  rsp_t                       rsp
);

  typedef enum logic [1:0] {
    IDLE,
    BUSY,
    DONE
  } state_e;

  state_e state;

  // Take one transfer at a time and answer it once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      req <= '0;
      pready <= 1'b0;
      prdata <= '0;
      pslverr <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          if (psel && penable) begin
            req.valid <= 1'b1;
            req.write <= pwrite;
            req.addr <= paddr;
            req.wdata <= pwdata;
            req.strb <= pwrite ? pstrb : '0;
            req.prot <= pprot;
            state <= BUSY;
          end
        end
        BUSY: begin
          if (rsp.ready) begin
            req.valid <= 1'b0;
            pready <= 1'b1;
            pslverr <= rsp.error;
            prdata <= (req.write || rsp.error) ? '0 : rsp.rdata;
            state <= DONE;
          end
        end
        DONE: begin
          pready  <= 1'b0;
          pslverr <= 1'b0;
          prdata  <= '0;
          state   <= IDLE;
        end
        default: state <= IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("sdf_apb_slave: pready outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("sdf_apb_slave: pready longer than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("sdf_apb_slave: pslverr without pready");
  assert property (@(posedge clk) disable iff (!rst_n) req.valid && !rsp.ready |=> req.valid)
  else $error("sdf_apb_slave: request dropped before its answer");
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ))
  else $error("sdf_apb_slave: master changed a transfer before pready");
`endif

endmodule
