// Sum index walker

module sdf_basis_schedule (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  restart,
    input  logic                                  step,
    input  logic      [sdf_pkg::BASIS_COUNT_W-1:0] basis_count,
    output sdf_basis_pkg::sum_kind_e               kind,
    output logic      [sdf_pkg::BASIS_INDEX_W-1:0] row,
    output logic      [sdf_pkg::BASIS_INDEX_W-1:0] column,
    output logic      [      sdf_pkg::WS_ADDR_W-1:0] addr,
    output logic                                  diagonal,
    output logic                                  writes,
    output logic                                  exhausted
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  typedef logic [BASIS_INDEX_W-1:0] index_t;

  index_t last_index;

  assign last_index = index_t'(basis_count - 1'b1);

  // Walk R row by row, then r, h and the two energies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind <= SUM_NONE;
      row <= '0;
      column <= '0;
      addr <= '0;
    end else if (restart) begin
      kind <= SUM_GRAM;
      row <= '0;
      column <= '0;
      addr <= WS_ADDR_W'(WS_GRAM_BASE);
    end else if (step) begin
      unique case (kind)
        SUM_GRAM: begin
          addr <= addr + 1'b1;
          if (column != last_index) begin
            column <= column + 1'b1;
          end else if (row != last_index) begin
            row <= row + 1'b1;
            column <= row + 1'b1;
          end else begin
            kind <= SUM_CORR;
            row <= '0;
            column <= '0;
            addr <= WS_ADDR_W'(WS_CORR_BASE);
          end
        end
        SUM_CORR: begin
          addr <= addr + 1'b1;
          if (row != last_index) begin
            row <= row + 1'b1;
          end else begin
            kind <= SUM_GAIN;
            row <= '0;
            addr <= WS_ADDR_W'(WS_GAIN_CORR_BASE);
          end
        end
        SUM_GAIN: begin
          addr <= addr + 1'b1;
          if (row != last_index) begin
            row <= row + 1'b1;
          end else begin
            kind <= SUM_ENERGY;
            row <= '0;
          end
        end
        SUM_ENERGY: begin
          if (row == '0) begin
            row <= BASIS_INDEX_W'(1);
          end else begin
            kind <= SUM_NONE;
            row <= '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign diagonal = kind == SUM_GRAM && row == column;
  assign writes = kind == SUM_GRAM || kind == SUM_CORR || kind == SUM_GAIN;
  assign exhausted = kind == SUM_NONE;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) step && !exhausted |-> basis_count != '0)
  else $error("sdf_basis_schedule: step with no basis term");
  assert property (@(posedge clk) disable iff (!rst_n) kind == SUM_GRAM |-> row <= column)
  else $error("sdf_basis_schedule: Gram entry below the diagonal");
  assert property (@(posedge clk) disable iff (!rst_n) writes |-> 33'(addr) < 33'(WS_DEPTH))
  else $error("sdf_basis_schedule: workspace address out of range");
`endif

endmodule
