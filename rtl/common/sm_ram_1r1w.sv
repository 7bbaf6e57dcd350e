// Register file wrapper with one read and one write port, read data registered.
module sm_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,  // below DEPTH
    output logic [ WIDTH-1:0] rd_data,  // one cycle after rd_en
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,  // below DEPTH
    input  logic [ WIDTH-1:0] wr_data
);

  // A read of the address written in the same cycle returns the old word.
  // Callers that need the new word forward it themselves. An address at or
  // past DEPTH is never presented (see the checker). Where DEPTH is not a
  // power of two, the reads below keep such an address inside the array all
  // the same, so that synthesis is not free to choose the result.

  // MACRO CHOICE
  // The layout build tiles arrays over 4,096 bits from the platform's
  // register files (0 none, 1 128x64, 2 64x64, 3 32x46). A tiling counts
  // only with at most 16 macros that use at least half their bits, and the
  // smaller macro wins a tie. An array too narrow for that packs 2, 4 or 8
  // words into one macro word, and a write then changes only its own word
  // through the macro's bit mask. Packing is tried only where no plain
  // tiling fits, and the fewest macros win. Other arrays stay flops here
  // and are listed as needing banked one-port RAMs.
  localparam int MACRO_COUNT = 3;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{64, 64, 46};

  function automatic int tile_count(input int depth, input int width, input int pack,
                                    input int kind);
    int rows = ((depth + pack - 1) / pack + MACRO_DEPTHS[kind-1] - 1) / MACRO_DEPTHS[kind-1];
    int columns = (pack * width + MACRO_WIDTHS[kind-1] - 1) / MACRO_WIDTHS[kind-1];
    return rows * columns;
  endfunction

  function automatic int pick_macro(input int depth, input int width, input int pack);
    int best = 0;
    int best_tiles = 17;
    for (int kind = 1; kind <= MACRO_COUNT; kind++) begin
      int tiles = tile_count(depth, width, pack, kind);
      if (tiles <= best_tiles && 2 * depth * width >= tiles * MACRO_DEPTHS[kind-1] * MACRO_WIDTHS[kind-1]) begin
        best = kind;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  function automatic int pick_pack(input int depth, input int width);
    int best = 1;
    int best_tiles = 17;
    if (pick_macro(depth, width, 1) == 0) begin
      for (int pack = 2; pack <= 8; pack = 2 * pack) begin
        int kind = pick_macro(depth, width, pack);
        if (kind != 0 && tile_count(depth, width, pack, kind) < best_tiles) begin
          best = pack;
          best_tiles = tile_count(depth, width, pack, kind);
        end
      end
    end
    return best;
  endfunction

`ifdef SM_RAM_MACROS
  localparam int PACK = (DEPTH * WIDTH > 4096) ? pick_pack(DEPTH, WIDTH) : 1;
  localparam int MACRO = (DEPTH * WIDTH > 4096) ? pick_macro(DEPTH, WIDTH, PACK) : 0;
`else
  localparam int PACK = 1;
  localparam int MACRO = 0;
`endif

  if (MACRO != 0) begin : g_macro
    localparam int TILE_DEPTH = MACRO_DEPTHS[MACRO-1];
    localparam int TILE_WIDTH = MACRO_WIDTHS[MACRO-1];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int LANE_W = $clog2(PACK);
    localparam int LINE_WIDTH = PACK * WIDTH;
    localparam int ROWS = ((DEPTH + PACK - 1) / PACK + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (LINE_WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] rd_index;
    logic [TILE_ADDR_W-1:0] wr_index;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_word;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_mask;
    logic [COLUMNS*TILE_WIDTH-1:0] rd_words[ROWS];
    logic [LINE_WIDTH-1:0] rd_line;

    assign rd_index = TILE_ADDR_W'(rd_addr >> LANE_W);
    assign wr_index = TILE_ADDR_W'(wr_addr >> LANE_W);

    if (ROWS > 1) begin : g_rows
      assign rd_row = ROW_W'(rd_addr >> (LANE_W + TILE_ADDR_W));
      assign wr_row = ROW_W'(wr_addr >> (LANE_W + TILE_ADDR_W));
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    if (ROWS == (1 << ROW_W)) begin : g_rows_read
      assign rd_line = LINE_WIDTH'(rd_words[rd_row_q]);
    end else begin : g_rows_read_bounded
      function automatic logic [ROW_W-1:0] bounded(input logic [ROW_W-1:0] row);
        return (row > ROW_W'(ROWS - 1)) ? ROW_W'(ROWS - 1) : row;
      endfunction

      assign rd_line = LINE_WIDTH'(rd_words[bounded(rd_row_q)]);
    end

    // WORD LANES
    if (PACK > 1) begin : g_lanes
      logic [LANE_W-1:0] rd_lane;
      logic [LANE_W-1:0] wr_lane;
      logic [LANE_W-1:0] rd_lane_q;
      logic [LINE_WIDTH-1:0] wr_lane_mask;
      logic [WIDTH-1:0] rd_lane_words[PACK];

      assign rd_lane = LANE_W'(rd_addr);
      assign wr_lane = LANE_W'(wr_addr);

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_lane_q <= rd_lane;
        end
      end

      for (genvar lane = 0; lane < PACK; lane++) begin : g_lane
        assign wr_lane_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_W'(lane)}};
        assign rd_lane_words[lane] = rd_line[lane*WIDTH+:WIDTH];
      end

      assign wr_word = (COLUMNS * TILE_WIDTH)'({PACK{wr_data}});
      assign wr_mask = (COLUMNS * TILE_WIDTH)'(wr_lane_mask);
      assign rd_data = rd_lane_words[rd_lane_q];
    end else begin : g_one_lane
      assign wr_word = (COLUMNS * TILE_WIDTH)'(wr_data);
      assign wr_mask = '1;
      assign rd_data = rd_line;
    end

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));
      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign rd_words[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        if (MACRO == 1) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(tile_rd_data),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == 2) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(tile_rd_data),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_index),
              .rdata_out(tile_rd_data),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_index),
              .wdata_in (wr_word[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    if (DEPTH == (1 << ADDR_W)) begin : g_read
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
    end else begin : g_read_bounded
      always_ff @(posedge clk) begin
        if (rd_en) begin
          if (rd_addr < ADDR_W'(DEPTH)) begin
            rd_data <= mem[rd_addr];
          end
        end
      end
    end
  end

endmodule
