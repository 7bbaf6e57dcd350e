// Random reads and writes of tiled RAM wrappers against a shadow array.
module sm_ram_tiles_tb;

  localparam int CYCLES = 20000;
  localparam int MAX_DEPTH = 16384;

  // Every shape gives the macro (depth and width), the macro count and the
  // words packed in one macro word that the tiling rule must choose. A
  // macro depth of 0 means the array must stay flops.
  localparam int SIZES = 12;
  localparam int DEPTHS[SIZES] = '{274, 1024, 32, 64, 128, 64, 1024, 1024, 1024, 6144, 8192, 2048};
  localparam int WIDTHS[SIZES] = '{64, 107, 145, 78, 52, 128, 10, 8, 6, 13, 22, 64};
  localparam int TILE_DEPTHS[SIZES] = '{128, 128, 32, 64, 128, 64, 128, 128, 128, 128, 0, 128};
  localparam int TILE_WIDTHS[SIZES] = '{64, 64, 46, 64, 64, 64, 64, 64, 64, 64, 0, 64};
  localparam int TILES[SIZES] = '{3, 16, 4, 2, 1, 2, 2, 1, 1, 12, 0, 16};
  localparam int PACKS[SIZES] = '{1, 1, 1, 1, 1, 1, 4, 8, 8, 4, 1, 1};

  localparam int SP_SIZES = 15;
  localparam int SP_DEPTHS[SP_SIZES] = '{1024, 4096, 300, 256, 1024, 1024, 2048, 4096, 1024, 3072, 512,
                                         16384, 8192, 256, 1024};
  localparam int SP_WIDTHS[SP_SIZES] = '{45, 39, 64, 40, 64, 208, 208, 88, 128, 52, 384, 128, 64, 256, 256};
  localparam int SP_TILE_DEPTHS[SP_SIZES] = '{256, 2048, 256, 256, 256, 256, 2048, 2048, 256, 2048, 256,
                                              0, 2048, 256, 256};
  localparam int SP_TILE_WIDTHS[SP_SIZES] = '{64, 39, 64, 64, 64, 256, 39, 39, 128, 39, 256, 0, 39, 256, 256};
  localparam int SP_TILES[SP_SIZES] = '{4, 2, 2, 1, 4, 4, 6, 6, 4, 4, 4, 0, 8, 1, 4};

  logic clk = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int DEPTH = DEPTHS[size];
    localparam int WIDTH = WIDTHS[size];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic [ WIDTH-1:0] shadow   [DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              check;
    logic              idle;

    sm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    // TILING
    if (TILE_DEPTHS[size] == 0) begin : g_flops
      initial begin
        if (u_ram.MACRO != 0) begin
          $error("%0dx%0d: tiled, expected flops", DEPTH, WIDTH);
          errors++;
        end
      end
    end else begin : g_tiled
      initial begin
        if (u_ram.g_macro.TILE_DEPTH != TILE_DEPTHS[size] || u_ram.g_macro.TILE_WIDTH != TILE_WIDTHS[size]
            || u_ram.g_macro.ROWS * u_ram.g_macro.COLUMNS != TILES[size] || u_ram.PACK != PACKS[size]) begin
          $error("%0dx%0d: %0d of %0dx%0d with %0d words a macro word, expected %0d of %0dx%0d with %0d",
                 DEPTH, WIDTH, u_ram.g_macro.ROWS * u_ram.g_macro.COLUMNS, u_ram.g_macro.TILE_DEPTH,
                 u_ram.g_macro.TILE_WIDTH, u_ram.PACK, TILES[size], TILE_DEPTHS[size],
                 TILE_WIDTHS[size], PACKS[size]);
          errors++;
        end
      end
    end

    // STIMULUS
    // Every word is written once before the random phase, so that a read
    // never returns an unwritten word. Read data counts only in the cycle
    // after a read, and a macro's read data must be unknown after a cycle
    // without one.
    initial begin
      rd_en = 1'b0;
      wr_en = 1'b0;
      check = 1'b0;
      idle  = 1'b0;
      for (int address = 0; address < DEPTH; address++) begin
        @(negedge clk);
        wr_en = 1'b1;
        wr_addr = ADDR_W'(address);
        wr_data = {(WIDTH + 31) / 32{$urandom()}};
        shadow[address] = wr_data;
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (check && rd_data !== expected) begin
          $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          errors++;
        end
        if (idle && TILE_DEPTHS[size] != 0 && !$isunknown(rd_data)) begin
          $error("%0dx%0d: read data %h known after a cycle without a read", DEPTH, WIDTH, rd_data);
          errors++;
        end
        rd_en   = $urandom_range(1, 0) == 1;
        rd_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wr_en   = $urandom_range(1, 0) == 1;
        wr_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wr_data = {(WIDTH + 31) / 32{$urandom()}};
        check   = rd_en;
        idle    = !rd_en;
        if (rd_en) begin
          expected = shadow[rd_addr];
        end
        if (wr_en) begin
          shadow[wr_addr] = wr_data;
        end
      end
      @(negedge clk);
      rd_en = 1'b0;
      wr_en = 1'b0;
    end
  end

  for (genvar size = 0; size < SP_SIZES; size++) begin : g_sp_size
    localparam int DEPTH = SP_DEPTHS[size];
    localparam int WIDTH = SP_WIDTHS[size];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] shadow   [DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              check;
    logic              idle;

    sm_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // TILING
    if (SP_TILE_DEPTHS[size] == 0) begin : g_flops
      initial begin
        if (u_ram.MACRO != 0) begin
          $error("sp %0dx%0d: tiled, expected flops", DEPTH, WIDTH);
          errors++;
        end
      end
    end else begin : g_tiled
      initial begin
        if (u_ram.g_macro.TILE_DEPTH != SP_TILE_DEPTHS[size]
            || u_ram.g_macro.TILE_WIDTH != SP_TILE_WIDTHS[size]
            || u_ram.g_macro.ROWS * u_ram.g_macro.COLUMNS != SP_TILES[size]) begin
          $error("sp %0dx%0d: %0d of %0dx%0d, expected %0d of %0dx%0d", DEPTH, WIDTH,
                 u_ram.g_macro.ROWS * u_ram.g_macro.COLUMNS, u_ram.g_macro.TILE_DEPTH,
                 u_ram.g_macro.TILE_WIDTH, SP_TILES[size], SP_TILE_DEPTHS[size], SP_TILE_WIDTHS[size]);
          errors++;
        end
      end
    end

    // STIMULUS
    initial begin
      en = 1'b0;
      we = 1'b0;
      check = 1'b0;
      idle = 1'b0;
      for (int address = 0; address < DEPTH; address++) begin
        @(negedge clk);
        en = 1'b1;
        we = 1'b1;
        addr = ADDR_W'(address);
        wdata = {(WIDTH + 31) / 32{$urandom()}};
        shadow[address] = wdata;
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (check && rdata !== expected) begin
          $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
          errors++;
        end
        if (idle && SP_TILE_DEPTHS[size] != 0 && !$isunknown(rdata)) begin
          $error("sp %0dx%0d: read data %h known after a cycle without an access", DEPTH, WIDTH, rdata);
          errors++;
        end
        en = $urandom_range(1, 0) == 1;
        we = $urandom_range(1, 0) == 1;
        addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wdata = {(WIDTH + 31) / 32{$urandom()}};
        check = en && !we;
        idle = !en;
        if (en && we) begin
          shadow[addr] = wdata;
        end else if (en) begin
          expected = shadow[addr];
        end
      end
      @(negedge clk);
      en = 1'b0;
    end
  end

  // END
  initial begin
    repeat (CYCLES + MAX_DEPTH + 10) @(posedge clk);
    if (errors == 0) begin
      $display("sm_ram_tiles_tb: pass");
    end else begin
      $error("sm_ram_tiles_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
