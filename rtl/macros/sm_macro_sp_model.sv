// Simulation model of a platform one-port RAM without a write mask.
module sm_macro_sp_model #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  // As in the platform's behavioural view, read data is unknown after a
  // cycle without ce_in, a write cycle returns the old word at its address,
  // and an unknown address or write enable spoils the whole array. The view
  // ORs a written word into the old one, which we take for a flaw of the
  // view, so a write here replaces the word. An unknown ce_in spoils the
  // array too, since it may be a write.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in)) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in) begin
      if ($isunknown(we_in) || $isunknown(addr_in)) begin
        for (int word = 0; word < DEPTH; word++) begin
          mem[word] <= 'x;
        end
        rd_out <= 'x;
      end else begin
        if (we_in) begin
          mem[addr_in] <= wd_in;
        end
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
