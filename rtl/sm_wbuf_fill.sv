// Per-op fill tracking: tells sm_sched when the 12 slots of a word line have their data.
module sm_wbuf_fill
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              init_valid,
    input logic [SLOT_W-1:0] init_index,

    // slot reserved for an op
    input logic              reserved_valid,
    input logic [SLOT_W-1:0] reserved_slot,
    input logic [  OP_W-1:0] reserved_op,

    // fill of a slot ended, taken when end_take is high
    output logic              end_room,
    input  logic              end_take,
    input  logic [SLOT_W-1:0] end_slot,
    input  logic              end_cancel,
    input  logic              end_copy,    // the cancel is a failed copy source's

    // SM_SCHED
    output logic          fill_valid,
    output sm_fill_done_t fill,
    input  logic          fill_ready,

    output logic busy,
    output logic overflow  // for the checker
);

  localparam int FILL_CNT_W = $clog2(SECTORS_PER_WL + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [FILL_CNT_W-1:0] ended;   // fills ended so far
    logic                  failed;  // one of them was cancelled
    logic                  copy;    // a cancel came from a failed copy source
  } op_fill_t;

  // STAGE 0: SLOT TO OP
  logic [OP_W-1:0] slot_op;

  sm_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(OP_W)
  ) u_slot_op_ram (
      .clk    (clk),
      .rd_en  (end_take),
      .rd_addr(end_slot),
      .rd_data(slot_op),
      .wr_en  (reserved_valid),
      .wr_addr(reserved_slot),
      .wr_data(reserved_op)
  );

  // STAGE 1: OP COUNT READ
  logic lookup_valid_q;
  logic lookup_cancel_q;
  logic lookup_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= end_take;
    end
  end

  always_ff @(posedge clk) begin
    if (end_take) begin
      lookup_cancel_q <= end_cancel;
      lookup_copy_q   <= end_cancel && end_copy;
    end
  end

  // STAGE 2: COUNT AND WRITE
  logic                count_valid_q;
  logic     [OP_W-1:0] count_op_q;
  logic                count_cancel_q;
  logic                count_copy_q;
  logic                count_forward_q;
  op_fill_t            written_q;
  op_fill_t            ram_fill;
  op_fill_t            old_fill;
  op_fill_t            new_fill;
  logic                op_done;
  logic                init_op;

  assign init_op = init_valid && (init_index < SLOT_W'(NUM_OPS));

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH($bits(op_fill_t))
  ) u_count_ram (
      .clk    (clk),
      .rd_en  (lookup_valid_q),
      .rd_addr(slot_op),
      .rd_data(ram_fill),
      .wr_en  (init_op || count_valid_q),
      .wr_addr(init_op ? OP_W'(init_index) : count_op_q),
      .wr_data(init_op ? '0 : new_fill)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q   <= 1'b0;
      count_forward_q <= 1'b0;
    end else begin
      count_valid_q   <= lookup_valid_q;
      count_forward_q <= lookup_valid_q && count_valid_q && (slot_op == count_op_q);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      count_op_q     <= slot_op;
      count_cancel_q <= lookup_cancel_q;
      count_copy_q   <= lookup_copy_q;
    end
    if (count_valid_q) begin
      written_q <= new_fill;
    end
  end

  // The record returns to zero when the word line is reported, ready for the
  // next op that takes this id.
  assign old_fill = count_forward_q ? written_q : ram_fill;
  assign op_done  = (old_fill.ended == FILL_CNT_W'(SECTORS_PER_WL - 1));

  always_comb begin
    new_fill        = old_fill;
    new_fill.ended  = old_fill.ended + 1'b1;
    new_fill.failed = old_fill.failed || count_cancel_q;
    new_fill.copy   = old_fill.copy || count_copy_q;
    if (op_done) begin
      new_fill = '0;
    end
  end

  // REPORT TO SM_SCHED
  // Input is taken only with room for every fill end already in flight.
  sm_fill_done_t                 done;
  logic          [OUT_CNT_W-1:0] out_count;
  logic                          out_in_ready;

  assign done.op          = count_op_q;
  assign done.failed      = old_fill.failed || count_cancel_q;
  assign done.copy_source = old_fill.copy || count_copy_q;

  sm_fifo #(
      .WIDTH($bits(sm_fill_done_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (count_valid_q && op_done),
      .in_ready (out_in_ready),
      .in_data  (done),
      .out_valid(fill_valid),
      .out_ready(fill_ready),
      .out_data (fill),
      .count    (out_count)
  );

  assign end_room = !init_valid
                 && ((out_count + OUT_CNT_W'(lookup_valid_q) + OUT_CNT_W'(count_valid_q)) < OUT_CNT_W'(OUT_DEPTH));
  assign busy = lookup_valid_q || count_valid_q || fill_valid;
  assign overflow = count_valid_q && op_done && !out_in_ready;

endmodule
