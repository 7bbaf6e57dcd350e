// Random reads and writes of tiled RAM wrappers against a shadow array.
module sm_ram_tiles_tb;

  localparam int SIZES = 10;
  localparam int DEPTHS[SIZES] = '{274, 1024, 32, 64, 128, 64, 1024, 1024, 1024, 6144};
  localparam int WIDTHS[SIZES] = '{64, 107, 145, 78, 52, 128, 10, 8, 6, 13};
  localparam int CYCLES = 20000;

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

    // STIMULUS
    // Every word is written once before the random phase, so that a read
    // never returns an unwritten word.
    initial begin
      rd_en = 1'b0;
      wr_en = 1'b0;
      check = 1'b0;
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
        rd_en   = $urandom_range(1, 0) == 1;
        rd_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wr_en   = $urandom_range(1, 0) == 1;
        wr_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wr_data = {(WIDTH + 31) / 32{$urandom()}};
        if (rd_en) begin
          expected = shadow[rd_addr];
          check = 1'b1;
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

  localparam int SP_SIZES = 4;
  localparam int SP_DEPTHS[SP_SIZES] = '{1024, 4096, 300, 256};
  localparam int SP_WIDTHS[SP_SIZES] = '{45, 39, 64, 40};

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

    // STIMULUS
    initial begin
      en = 1'b0;
      we = 1'b0;
      check = 1'b0;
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
        en = $urandom_range(1, 0) == 1;
        we = $urandom_range(1, 0) == 1;
        addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wdata = {(WIDTH + 31) / 32{$urandom()}};
        if (en && we) begin
          shadow[addr] = wdata;
        end else if (en) begin
          expected = shadow[addr];
          check = 1'b1;
        end
      end
      @(negedge clk);
      en = 1'b0;
    end
  end

  // END
  initial begin
    repeat (CYCLES + 7000) @(posedge clk);
    if (errors == 0) begin
      $display("sm_ram_tiles_tb: pass");
    end else begin
      $error("sm_ram_tiles_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
