// Assertions on the register file wrapper: every address below the depth.
module sm_ram_1r1w_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // The wrapper has no reset, and the users' flops can keep their start
  // values up to the first clock edge, which resets them. Each check
  // therefore looks at the edge after the one that starts it, and ports that
  // are still unknown are skipped.
  logic read_unknown;
  logic write_unknown;

  assign read_unknown  = $isunknown({rd_en, rd_addr});
  assign write_unknown = $isunknown({wr_en, wr_addr});

  assert property (@(posedge clk) disable iff (read_unknown) 1'b1 |=> (rd_en |-> (32'(rd_addr) < DEPTH)))
  else $error("%m: read at %0d, past the depth of %0d", $sampled(rd_addr), DEPTH);

  assert property (@(posedge clk) disable iff (write_unknown) 1'b1 |=> (wr_en |-> (32'(wr_addr) < DEPTH)))
  else $error("%m: write at %0d, past the depth of %0d", $sampled(wr_addr), DEPTH);

endmodule

bind sm_ram_1r1w sm_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
