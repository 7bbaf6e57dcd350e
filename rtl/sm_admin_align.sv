// Realigns 16-byte log page beats to a dword offset.
module sm_admin_align
  import sm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,  // a new stream follows
    input logic [1:0] shift,  // dwords to drop from the first beat

    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [HOST_DATA_W-1:0] in_data,

    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [HOST_DATA_W-1:0] out_data
);

  logic                    primed_q;
  logic [HOST_DATA_W-1:32] hold_q;  // the lowest dword is never sent
  logic                    pass;
  logic                    take;

  // An offset stream asks for one beat more than it sends, and the first is
  // only held, so every later beat finds its lower part waiting.
  assign pass      = (shift == 2'd0) || primed_q;
  assign out_valid = in_valid && pass;
  assign in_ready  = !pass || out_ready;
  assign take      = in_valid && in_ready;

  always_comb begin
    case (shift)
      2'd1:    out_data = {in_data[31:0], hold_q[HOST_DATA_W-1:32]};
      2'd2:    out_data = {in_data[63:0], hold_q[HOST_DATA_W-1:64]};
      2'd3:    out_data = {in_data[95:0], hold_q[HOST_DATA_W-1:96]};
      default: out_data = in_data;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (start) begin
      primed_q <= 1'b0;
    end else if (take) begin
      primed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hold_q <= in_data[HOST_DATA_W-1:32];
    end
  end

endmodule
