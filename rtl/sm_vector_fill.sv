// Reservation hand-off: reservations to sm_wbuf, then the host fills and copy requests behind them.
module sm_vector_fill
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FROM DISPATCH
    input  logic          reserve_valid,
    input  reserve_fill_t reserve,
    output logic          reserve_ready,
    input  logic          copy_dest_valid,
    input  sm_copy_dest_t copy_dest,
    output logic          copy_dest_ready,
    input  logic          drop_valid,
    input  sm_slot_copy_t drop,
    output logic          drop_ready,

    // BUFFER
    output logic          vector_wbuf_reserve_valid,
    output sm_reserve_t   vector_wbuf_reserve,
    input  logic          wbuf_vector_reserve_ready,
    output logic          vector_wbuf_copy_valid,
    output sm_slot_copy_t vector_wbuf_copy,
    input  logic          wbuf_vector_copy_ready,

    // SM_DMA
    output logic          vector_dma_fill_valid,
    output sm_fill_req_t  vector_dma_fill,
    input  logic          dma_vector_fill_ready,
    output logic          vector_dma_copy_dest_valid,
    output sm_copy_dest_t vector_dma_copy_dest,
    input  logic          dma_vector_copy_dest_ready,

    output logic [FILL_CNT_W-1:0] fill_used
);

  // RESERVATIONS
  // A slot's fill, host or copy, starts only after sm_wbuf has taken its
  // reservation, which counts the fill reference. Reservations leave from a
  // register slice. A taken reservation is registered, and its fill or copy
  // request is queued from that register in the next cycle, so the buffer's
  // ready reaches no queue write.
  reserve_fill_t                            reserve_out;
  logic                                     reserve_out_valid;
  logic                                     reserve_accept;
  logic                                     reserve_push;
  logic          [                     1:0] reserve_count_q;
  logic                                     taken_valid_q;
  reserve_fill_t                            taken_q;
  logic                                     out_copy;
  logic                                     taken_copy;
  logic                                     copy_room_q;
  logic          [                     1:0] slot_copy_count;
  sm_fill_req_t                             fill_in;
  logic                                     fill_push;
  sm_slot_copy_t                            slot_copy_in;
  logic          [$clog2(FILL_DEPTH+3)-1:0] fill_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     fill_in_ready;  // room was promised at admission
  /* verilator lint_on UNUSEDSIGNAL */

  sm_skid #(
      .WIDTH($bits(reserve_fill_t))
  ) u_reserve (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reserve_valid),
      .in_ready (reserve_ready),
      .in_data  (reserve),
      .out_valid(reserve_out_valid),
      .out_ready(reserve_accept),
      .out_data (reserve_out)
  );

  assign reserve_push = reserve_valid && reserve_ready;
  assign out_copy = (reserve_out.fill == FILL_SLOT) || (reserve_out.fill == FILL_NONE);
  assign taken_copy = taken_valid_q && ((taken_q.fill == FILL_SLOT) || (taken_q.fill == FILL_NONE));

  // A copy request leaves with its reservation, so it needs room first. The
  // room flag counts the request in the taken register and ignores the
  // copy queue's pops of the last cycle, so it can only be late.
  assign vector_wbuf_reserve_valid = reserve_out_valid && (!out_copy || copy_room_q);
  assign vector_wbuf_reserve = reserve_out.reserve;
  assign reserve_accept = vector_wbuf_reserve_valid && wbuf_vector_reserve_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_count_q <= '0;
      taken_valid_q   <= 1'b0;
      copy_room_q     <= 1'b0;
    end else begin
      if (reserve_push != reserve_accept) begin
        reserve_count_q <= reserve_push ? reserve_count_q + 1'b1 : reserve_count_q - 1'b1;
      end
      taken_valid_q <= reserve_accept;
      copy_room_q <= (3'(slot_copy_count) + 3'(taken_copy) + 3'(reserve_accept && out_copy)) < 3'd2;
    end
  end

  always_ff @(posedge clk) begin
    taken_q <= reserve_out;
  end

  // HOST FILLS
  assign fill_in.tag = taken_q.tag;
  assign fill_in.entry = taken_q.entry;
  assign fill_in.slot = taken_q.reserve.slot;
  assign fill_push = taken_valid_q && (taken_q.fill == FILL_HOST);

  logic         fill_out_valid;
  logic         fill_out_ready;
  sm_fill_req_t fill_out;

  sm_fifo_ram #(
      .WIDTH($bits(sm_fill_req_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fills (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_push),
      .in_ready (fill_in_ready),
      .in_data  (fill_in),
      .out_valid(fill_out_valid),
      .out_ready(fill_out_ready),
      .out_data (fill_out),
      .count    (fill_count)
  );

  // The slice keeps sm_dma's ready off the RAM's read enable.
  sm_skid #(
      .WIDTH($bits(sm_fill_req_t))
  ) u_fill_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_out_valid),
      .in_ready (fill_out_ready),
      .in_data  (fill_out),
      .out_valid(vector_dma_fill_valid),
      .out_ready(dma_vector_fill_ready),
      .out_data (vector_dma_fill)
  );

  assign fill_used = FILL_CNT_W'(fill_count) + FILL_CNT_W'(reserve_count_q) + FILL_CNT_W'(fill_push);

  // COPY DESTINATIONS READ FROM NAND
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] copy_dest_count;
  logic [1:0] drop_count;
  logic       slot_copy_in_ready;  // room is kept by the room flag
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(sm_copy_dest_t)),
      .DEPTH(2)
  ) u_copy_dest (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_dest_valid),
      .in_ready (copy_dest_ready),
      .in_data  (copy_dest),
      .out_valid(vector_dma_copy_dest_valid),
      .out_ready(dma_vector_copy_dest_ready),
      .out_data (vector_dma_copy_dest),
      .count    (copy_dest_count)
  );

  // COPIES INSIDE THE BUFFER
  logic          slot_copy_valid;
  sm_slot_copy_t slot_copy_head;
  logic          drop_out_valid;
  sm_slot_copy_t drop_head;

  assign slot_copy_in.kind   = (taken_q.fill == FILL_SLOT) ? SCOPY_COPY : SCOPY_CANCEL_DEST;
  assign slot_copy_in.source = taken_q.source;
  assign slot_copy_in.dest   = taken_q.reserve.slot;

  sm_fifo #(
      .WIDTH($bits(sm_slot_copy_t)),
      .DEPTH(2)
  ) u_slot_copy (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(taken_copy),
      .in_ready(slot_copy_in_ready),
      .in_data(slot_copy_in),
      .out_valid(slot_copy_valid),
      .out_ready(wbuf_vector_copy_ready && slot_copy_valid),
      .out_data(slot_copy_head),
      .count(slot_copy_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_slot_copy_t)),
      .DEPTH(2)
  ) u_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_valid),
      .in_ready (drop_ready),
      .in_data  (drop),
      .out_valid(drop_out_valid),
      .out_ready(wbuf_vector_copy_ready && !slot_copy_valid),
      .out_data (drop_head),
      .count    (drop_count)
  );

  assign vector_wbuf_copy_valid = slot_copy_valid || drop_out_valid;
  assign vector_wbuf_copy       = slot_copy_valid ? slot_copy_head : drop_head;

endmodule
