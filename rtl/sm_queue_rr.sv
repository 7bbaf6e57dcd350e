// Round-robin pick over a wide request vector, searched in groups of eight.
module sm_queue_rr #(
    parameter int N = 17,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] request,
    input  logic [IDX_W-1:0] last,     // previous winner, searched from the next index up
    output logic             valid,
    output logic [IDX_W-1:0] index
);

  localparam int GROUP = 8;
  localparam int GROUPS = (N + GROUP - 1) / GROUP;
  localparam int PAD = GROUPS * GROUP;
  localparam int GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int WIDE_W = GRP_W + 3;

  logic [     N-1:0] above;
  logic [   PAD-1:0] masked_pad;
  logic [   PAD-1:0] plain_pad;
  logic              masked_found;
  logic              plain_found;
  /* verilator lint_off UNUSEDSIGNAL */
  // With fewer than eight requesters the group search is wider than the index.
  logic [WIDE_W-1:0] masked_index;
  logic [WIDE_W-1:0] plain_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit: the first group with a request, then the first bit in it.
  function automatic logic [WIDE_W:0] lowest(input logic [PAD-1:0] vector);
    logic [GROUPS-1:0]      group_any;
    logic [GROUPS-1:0][2:0] group_low;
    logic [  WIDE_W:0]      result;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |vector[g*GROUP+:GROUP];
      group_low[g] = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (vector[g*GROUP+b]) begin
          group_low[g] = 3'(b);
        end
      end
    end
    result = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        result = {1'b1, GRP_W'(g), group_low[g]};
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) begin
      above[i] = (IDX_W'(i) > last);
    end
  end

  assign masked_pad = PAD'(request & above);
  assign plain_pad = PAD'(request);

  assign {masked_found, masked_index} = lowest(masked_pad);
  assign {plain_found, plain_index} = lowest(plain_pad);

  assign valid = plain_found;
  assign index = masked_found ? IDX_W'(masked_index) : IDX_W'(plain_index);

endmodule
