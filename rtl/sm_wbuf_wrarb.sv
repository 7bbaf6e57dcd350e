// DRAM write arbitration between host fills, NAND copy data and slot copies.
module sm_wbuf_wrarb
  import sm_pkg::*;
#(
    parameter int N = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic        [N-1:0] in_valid,
    input  sm_dram_wr_t [N-1:0] in_beat,
    output logic        [N-1:0] in_ready,

    output logic                        out_valid,
    output sm_dram_wr_t                 out_beat,
    output logic        [$clog2(N)-1:0] out_source,
    input  logic                        out_ready
);

  localparam int IDX_W = $clog2(N);
  localparam int BURST_W = 4;  // 16 beats

  // A grant holds until its stream ends a 256-byte burst, a fill or a
  // cancel, so bursts stay whole and every stream gets a turn.
  logic             locked_q;
  logic [IDX_W-1:0] owner_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    N-1:0] grant;  // the index form is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;
  logic             advance;
  logic [IDX_W-1:0] owner;
  logic             burst_end;

  sm_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (locked_q ? '0 : in_valid),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // The owner is always below N. Codes past it read the last stream, so
  // that the reads stay inside the vectors when N is not a power of two.
  function automatic logic [IDX_W-1:0] bounded(input logic [IDX_W-1:0] index);
    return (index >= IDX_W'(N - 1)) ? IDX_W'(N - 1) : index;
  endfunction

  assign owner      = locked_q ? owner_q : grant_index;
  assign out_valid  = locked_q ? in_valid[bounded(owner_q)] : grant_valid;
  assign out_beat   = in_beat[bounded(owner)];
  assign out_source = owner;
  assign burst_end  = out_beat.last || out_beat.cancel || (out_beat.beat[BURST_W-1:0] == '1);
  assign advance    = !locked_q && grant_valid && out_ready;

  always_comb begin
    in_ready = '0;
    in_ready[owner] = out_ready && (locked_q || grant_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      owner_q  <= '0;
    end else if (out_valid && out_ready) begin
      locked_q <= !burst_end;
      owner_q  <= owner;
    end
  end

endmodule
