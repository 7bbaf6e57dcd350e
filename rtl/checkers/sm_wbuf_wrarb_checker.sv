// Assertions on the DRAM write arbitration: whole bursts and turns among waiting streams.
module sm_wbuf_wrarb_checker
  import sm_pkg::*;
#(
    parameter int N = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] in_valid,
    input logic [        N-1:0] in_ready,
    input logic                 out_valid,
    input logic                 out_ready,
    input logic [$clog2(N)-1:0] out_source,
    input logic                 locked_q,
    input logic [$clog2(N)-1:0] owner_q,
    input logic                 advance
);

  // Beats of one stream's burst are never split by another stream.
  property burst_whole;
    @(posedge clk) disable iff (!rst_n) locked_q |-> (out_source == owner_q);
  endproperty

  property one_ready;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        in_ready
    ) && (((in_ready & in_valid) == '0) || (out_valid && out_ready && in_ready[out_source]));
  endproperty

  // A new grant goes to another stream whenever one other than the last
  // owner is waiting, so neither host fills nor copies starve.
  logic granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else if (advance) begin
      granted_q <= 1'b1;
    end
  end

  property turns;
    @(posedge clk) disable iff (!rst_n)
      (advance && granted_q && ((in_valid & ~(N'(1) << owner_q)) != '0)) |-> (out_source != owner_q);
  endproperty

  assert property (burst_whole)
  else $error("write arbitration: burst split between streams");
  assert property (one_ready)
  else $error("write arbitration: ready without the grant");
  assert property (turns)
  else $error("write arbitration: the last owner granted again ahead of a waiting stream");

endmodule

bind sm_wbuf_wrarb sm_wbuf_wrarb_checker #(
    .N(N)
) u_wrarb_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_source(out_source),
    .locked_q  (locked_q),
    .owner_q   (owner_q),
    .advance   (advance)
);
