// Single-port RAM wrapper for ASAP7 synthesis

module sdf_ram_sp #(
  parameter type T = logic [31:0],
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  T                  wdata,
  output T                  rdata
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned FLOP_LIMIT = 4096;

  // Platform macros, depth by width, with area in square micrometres
  localparam int unsigned NUM_MACROS = 9;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{62, 79, 88, 1556, 361, 351, 375, 2793, 3387};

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
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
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

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [COLUMNS*TILE_WIDTH-1:0] write_word;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] read_word;

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
      assign tile_addr = addr[TILE_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign tile_addr = TILE_ADDR_W'(addr);
    end

    assign write_word = (COLUMNS * TILE_WIDTH)'(wdata);

    // Remember which row the last read came from
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = T'(read_word[read_row][WIDTH-1:0]);

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        (* sdf_ram_depth = DEPTH, sdf_ram_width = WIDTH, sdf_ram_macro_depth = TILE_DEPTH, sdf_ram_macro_width = TILE_WIDTH *)
        sdf_asap7_ram_macro #(
          .DEPTH(TILE_DEPTH),
          .WIDTH(TILE_WIDTH)
        ) u_tile (
          .clk  (clk),
          .ce   (en && row == ROW_W'(r)),
          .we   (we),
          .addr (tile_addr),
          .wdata(write_word[c*TILE_WIDTH+:TILE_WIDTH]),
          .rdata(read_word[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

endmodule
