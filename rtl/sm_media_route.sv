// Media op routing: starts, ends and frees of record and padding ops bypass sm_recover.
module sm_media_route
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FROM THE SCHEDULER
    input  logic       sched_start_valid,
    input  sm_op_t     sched_start,
    output logic       sched_start_ready,
    input  logic       sched_end_valid,
    input  sm_op_end_t sched_end,
    output logic       sched_end_ready,

    // TO RECOVER
    output logic       recover_start_valid,
    output sm_op_t     recover_start,
    input  logic       recover_start_ready,
    output logic       recover_end_valid,
    output sm_op_end_t recover_end,
    input  logic       recover_end_ready,

    // MEDIA OP ENDS TO THE CHUNK TABLE
    output logic       media_end_valid,
    output sm_op_end_t media_end,
    input  logic       media_end_ready,

    // FREES TO THE SCHEDULER
    input  logic            recover_free_valid,
    input  logic [OP_W-1:0] recover_free,
    output logic            recover_free_ready,
    output logic            sched_free_valid,
    output logic [OP_W-1:0] sched_free,
    input  logic            sched_free_ready,

    output logic idle
);

  localparam int FREE_DEPTH = 4;

  typedef struct packed {
    logic       media;
    sm_op_end_t op_end;
  } end_entry_t;

  // Every stream crosses a skid buffer here, so each output and each
  // returned ready comes from a flop. The ports on both sides belong to
  // other units, whose budgets leave no time for logic in between.

  // STARTS
  // A media op start carries nothing that a later stage needs. It is taken
  // whenever the buffer has room and then dropped.
  logic start_in_valid;

  assign start_in_valid = sched_start_valid && (sched_start.dest != DEST_MEDIA);

  sm_skid #(
      .WIDTH($bits(sm_op_t))
  ) u_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_in_valid),
      .in_ready (sched_start_ready),
      .in_data  (sched_start),
      .out_valid(recover_start_valid),
      .out_ready(recover_start_ready),
      .out_data (recover_start)
  );

  // ENDS
  end_entry_t end_in;
  end_entry_t end_head;
  logic       end_valid;
  logic       end_ready;
  logic       free_in_ready;
  logic       media_take;

  assign end_in.media  = (sched_end.op.dest == DEST_MEDIA);
  assign end_in.op_end = sched_end;

  sm_skid #(
      .WIDTH($bits(end_entry_t))
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_end_valid),
      .in_ready (sched_end_ready),
      .in_data  (end_in),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_head)
  );

  // A media op end is offered only while its id has a place in the free
  // queue. Nothing else fills that queue, so the offer holds until taken.
  assign recover_end_valid = end_valid && !end_head.media;
  assign recover_end = end_head.op_end;
  assign media_end_valid = end_valid && end_head.media && free_in_ready;
  assign media_end = end_head.op_end;
  assign media_take = media_end_valid && media_end_ready;
  assign end_ready = end_head.media ? (media_end_ready && free_in_ready) : recover_end_ready;

  // FREES
  // sm_recover's frees go first. A media op id waits in a short queue.
  logic                            media_free_valid;
  logic [                OP_W-1:0] media_free;
  logic                            media_free_pop;
  logic [$clog2(FREE_DEPTH+1)-1:0] media_free_count;
  logic                            free_out_valid;
  logic [                OP_W-1:0] free_out;

  sm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (media_take),
      .in_ready (free_in_ready),
      .in_data  (end_head.op_end.op.id),
      .out_valid(media_free_valid),
      .out_ready(media_free_pop),
      .out_data (media_free),
      .count    (media_free_count)
  );

  assign free_out_valid = recover_free_valid || media_free_valid;
  assign free_out       = recover_free_valid ? recover_free : media_free;
  assign media_free_pop = !recover_free_valid && recover_free_ready;

  sm_skid #(
      .WIDTH(OP_W)
  ) u_free_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_out_valid),
      .in_ready (recover_free_ready),
      .in_data  (free_out),
      .out_valid(sched_free_valid),
      .out_ready(sched_free_ready),
      .out_data (sched_free)
  );

  // IDLE
  // A skid buffer holds a second entry only behind a valid output, so the
  // output valids tell whether the buffers are empty.
  assign idle = (media_free_count == '0) && !recover_start_valid && !end_valid && !sched_free_valid;

endmodule
