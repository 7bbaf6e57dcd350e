// Single-port RAM wrapper, read data registered one cycle after the address.
module sm_ram_sp #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,       // access this cycle
  input  logic              we,       // write when en, else read
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // Behavioural model. Arrays over 4,096 bits are replaced by fakeram
  // macros in the layout build, which have no write mask, so every write
  // carries the whole word.
  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
