// Round-robin arbiter: one-hot grant, priority moves past the winner on advance.
module sm_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] request,
    input  logic             advance,      // grant taken this cycle
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_index,
    output logic             grant_valid
);

  logic [N-1:0] mask_q;  // requesters above the last winner
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & mask_q;

  // lowest set bit of each
  assign masked_grant   = masked_request & ~(masked_request - 1'b1);
  assign plain_grant    = request & ~(request - 1'b1);

  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid    = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = IDX_W'(i);
      end
    end
  end

  // PRIORITY MASK
  if (N == 1) begin : g_single
    // one requester needs no rotation
    logic unused_single;
    assign unused_single = clk ^ rst_n ^ advance;
    assign mask_q = '1;
  end else begin : g_mask
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask_q <= '1;
      end else if (advance && grant_valid) begin
        // every requester strictly above the winner goes first next time
        mask_q <= ~((grant << 1) - 1'b1);
      end
    end
  end

endmodule
