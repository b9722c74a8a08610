// One-read one-write RAM wrapper for ASAP7 synthesis

module sdf_ram_1r1w #(
  parameter type T = logic [31:0],
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  T                  wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output T                  rdata
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned FLOP_LIMIT = 4096;

  // Platform register files, depth by width, with area in square micrometres
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{102, 234, 281};

  // Pick the fewest macros, then the least area
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_count = '1;
    int unsigned best_area = '1;
    for (int unsigned index = 0; index < NUM_MACROS; index++) begin
      int unsigned rows = (DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index];
      int unsigned columns = (WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index];
      int unsigned count = rows * columns;
      int unsigned area = count * MACRO_AREA[index];
      if (count < best_count || (count == best_count && area < best_area)) begin
        best = index;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops
    T mem[DEPTH];

    // Keep small arrays in flip-flops, read data one clock after the address
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [COLUMNS*TILE_WIDTH-1:0] write_word;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] read_word;

    // Split the addresses into macro row and word
    if (ROWS > 1) begin : g_rows
      assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];
      assign read_row = raddr[ADDR_W-1:TILE_ADDR_W];
      assign tile_waddr = waddr[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr[TILE_ADDR_W-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row = '0;
      assign tile_waddr = TILE_ADDR_W'(waddr);
      assign tile_raddr = TILE_ADDR_W'(raddr);
    end

    assign write_word = (COLUMNS * TILE_WIDTH)'(wdata);

    // Remember which row the last read came from
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = T'(read_word[read_row_q][WIDTH-1:0]);

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        (* sdf_ram_depth = DEPTH, sdf_ram_width = WIDTH, sdf_ram_macro_depth = TILE_DEPTH, sdf_ram_macro_width = TILE_WIDTH *)
        sdf_asap7_regfile_macro #(
          .DEPTH(TILE_DEPTH),
          .WIDTH(TILE_WIDTH)
        ) u_tile (
          .clk  (clk),
          .we   (we && write_row == ROW_W'(r)),
          .waddr(tile_waddr),
          .wdata(write_word[c*TILE_WIDTH+:TILE_WIDTH]),
          .re   (re && read_row == ROW_W'(r)),
          .raddr(tile_raddr),
          .rdata(read_word[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

endmodule
