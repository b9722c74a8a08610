// Sum index walker

module sdf_basis_schedule (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   restart,
    input  logic                                                   step,
    input  logic                      [sdf_pkg::BASIS_COUNT_W-1:0] basis_count,
    output sdf_basis_pkg::sum_entry_t [                       1:0] entry,
    output logic                      [                       1:0] diagonal,
    output logic                      [                       1:0] writes,
    output logic                                                   more,
    output logic                                                   exhausted
);

  import sdf_pkg::*;
  import sdf_basis_pkg::*;

  typedef logic [BASIS_INDEX_W-1:0] index_t;

  index_t last_index;
  sum_entry_t current;
  sum_entry_t second;
  sum_entry_t following;

  assign last_index = index_t'(basis_count - 1'b1);

  // Walk R row by row, then r, h and the two energies
  function automatic sum_entry_t advance(sum_entry_t present, index_t last);
    sum_entry_t next;
    next = present;
    unique case (present.kind)
      SUM_GRAM: begin
        next.addr = present.addr + 1'b1;
        if (present.column != last) begin
          next.column = present.column + 1'b1;
        end else if (present.row != last) begin
          next.row = present.row + 1'b1;
          next.column = present.row + 1'b1;
        end else begin
          next.kind = SUM_CORR;
          next.row = '0;
          next.column = '0;
          next.addr = WS_ADDR_W'(WS_CORR_BASE);
        end
      end
      SUM_CORR: begin
        next.addr = present.addr + 1'b1;
        if (present.row != last) begin
          next.row = present.row + 1'b1;
        end else begin
          next.kind = SUM_GAIN;
          next.row  = '0;
          next.addr = WS_ADDR_W'(WS_GAIN_CORR_BASE);
        end
      end
      SUM_GAIN: begin
        next.addr = present.addr + 1'b1;
        if (present.row != last) begin
          next.row = present.row + 1'b1;
        end else begin
          next.kind = SUM_ENERGY;
          next.row  = '0;
        end
      end
      SUM_ENERGY: begin
        if (present.row == '0) begin
          next.row = BASIS_INDEX_W'(1);
        end else begin
          next.kind = SUM_NONE;
          next.row  = '0;
        end
      end
      default: begin
      end
    endcase
    return next;
  endfunction

  function automatic logic has_word(sum_kind_e kind);
    return kind == SUM_GRAM || kind == SUM_CORR || kind == SUM_GAIN;
  endfunction

  // Step two entries at a time
  assign second = advance(current, last_index);
  assign following = advance(second, last_index);
  assign entry = {second, current};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '{kind: SUM_NONE, default: '0};
    end else if (restart) begin
      current <= '{kind: SUM_GRAM, addr: WS_ADDR_W'(WS_GRAM_BASE), default: '0};
    end else if (step) begin
      current <= following;
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign diagonal[slot] = entry[slot].kind == SUM_GRAM && entry[slot].row == entry[slot].column;
    assign writes[slot]   = has_word(entry[slot].kind);
  end

  assign more = has_word(following.kind);
  assign exhausted = current.kind == SUM_NONE;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) step && !exhausted |-> basis_count != '0)
  else $error("sdf_basis_schedule: step with no basis term");
  assert property (@(posedge clk) disable iff (!rst_n) current.kind == SUM_GRAM |-> current.row <= current.column)
  else $error("sdf_basis_schedule: Gram entry below the diagonal");
  assert property (@(posedge clk) disable iff (!rst_n) writes[0] |-> 33'(current.addr) < 33'(WS_DEPTH))
  else $error("sdf_basis_schedule: workspace address out of range");
`endif

endmodule
