// Single-port RAM wrapper, read data registered one cycle after the address.
module sm_ram_sp #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // The platform's one-port macros have no write mask, so every write
  // carries the whole word. Read data is valid only in the cycle after a
  // read. The macros return an unknown word after a cycle without a read
  // and the old word of the written address after a write.

  // MACRO CHOICE
  // The layout build tiles arrays over 4,096 bits from the platform's
  // one-port RAMs (0 none, 1 2048x39, 2 256x256, 3 256x128, 4 256x64,
  // 5 128x64, 6 256x32) by the rule of sm_ram_1r1w: at most 16 macros that
  // use at least half their bits, the fewest macros, and the smaller macro
  // on a tie. Other arrays stay flops.
  localparam int MACRO_COUNT = 6;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{2048, 256, 256, 256, 128, 256};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{39, 256, 128, 64, 64, 32};

  function automatic int pick_macro(input int depth, input int width);
    int best = 0;
    int best_tiles = 17;
    for (int kind = 1; kind <= MACRO_COUNT; kind++) begin
      int rows = (depth + MACRO_DEPTHS[kind-1] - 1) / MACRO_DEPTHS[kind-1];
      int columns = (width + MACRO_WIDTHS[kind-1] - 1) / MACRO_WIDTHS[kind-1];
      int tiles = rows * columns;
      if (tiles <= best_tiles && 2 * depth * width >= tiles * MACRO_DEPTHS[kind-1] * MACRO_WIDTHS[kind-1]) begin
        best = kind;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

`ifdef SM_RAM_MACROS
  localparam int MACRO = (DEPTH * WIDTH > 4096) ? pick_macro(DEPTH, WIDTH) : 0;
`else
  localparam int MACRO = 0;
`endif

  if (MACRO != 0) begin : g_macro
    localparam int TILE_DEPTH = MACRO_DEPTHS[MACRO-1];
    localparam int TILE_WIDTH = MACRO_WIDTHS[MACRO-1];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] index;
    logic [ROW_W-1:0] row_select;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_word;
    logic [COLUMNS*TILE_WIDTH-1:0] rd_words[ROWS];

    assign index = TILE_ADDR_W'(addr);

    if (ROWS > 1) begin : g_rows
      assign row_select = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_select = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rd_row_q <= row_select;
      end
    end

    assign wr_word = (COLUMNS * TILE_WIDTH)'(wdata);

    if (ROWS == (1 << ROW_W)) begin : g_rows_read
      assign rdata = WIDTH'(rd_words[rd_row_q]);
    end else begin : g_rows_read_bounded
      function automatic logic [ROW_W-1:0] bounded(input logic [ROW_W-1:0] row);
        return (row > ROW_W'(ROWS - 1)) ? ROW_W'(ROWS - 1) : row;
      endfunction

      assign rdata = WIDTH'(rd_words[bounded(rd_row_q)]);
    end

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign rd_words[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (MACRO == 1) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 2) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 3) begin : g_256x128
          fakeram_256x128 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 4) begin : g_256x64
          fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 5) begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(index),
              .wd_in  (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
