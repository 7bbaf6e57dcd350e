// FIFO rules: no push when full, no pop when empty, count within depth.
module sm_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [CNT_W-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("fifo count %0d over depth %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid)
  else $error("fifo valid while empty");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (in_valid && in_ready && !(out_valid && out_ready)) |=> count == $past(
      count
  ) + 1'b1)
  else $error("fifo count did not follow a push");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (out_valid && out_ready && !(in_valid && in_ready)) |=> count == $past(
      count
  ) - 1'b1)
  else $error("fifo count did not follow a pop");

endmodule
