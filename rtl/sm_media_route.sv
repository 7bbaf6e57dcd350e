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

  logic start_media;
  logic end_media;

  assign start_media         = (sched_start.dest == DEST_MEDIA);
  assign end_media           = (sched_end.op.dest == DEST_MEDIA);

  // STARTS
  // A media op start carries nothing that a later stage needs.
  assign recover_start_valid = sched_start_valid && !start_media;
  assign recover_start       = sched_start;
  assign sched_start_ready   = start_media || recover_start_ready;

  // ENDS
  logic free_in_ready;
  logic media_take;

  assign recover_end_valid = sched_end_valid && !end_media;
  assign recover_end       = sched_end;
  assign media_end_valid   = sched_end_valid && end_media && free_in_ready;
  assign media_end         = sched_end;
  assign media_take        = media_end_valid && media_end_ready;
  assign sched_end_ready   = end_media ? (media_end_ready && free_in_ready) : recover_end_ready;

  // FREES
  // sm_recover's frees go first. A media op id waits in a short queue.
  logic                            media_free_valid;
  logic [                OP_W-1:0] media_free;
  logic                            media_free_pop;
  logic [$clog2(FREE_DEPTH+1)-1:0] media_free_count;

  sm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (media_take),
      .in_ready (free_in_ready),
      .in_data  (sched_end.op.id),
      .out_valid(media_free_valid),
      .out_ready(media_free_pop),
      .out_data (media_free),
      .count    (media_free_count)
  );

  assign sched_free_valid   = recover_free_valid || media_free_valid;
  assign sched_free         = recover_free_valid ? recover_free : media_free;
  assign recover_free_ready = sched_free_ready;
  assign media_free_pop     = !recover_free_valid && sched_free_ready;

  assign idle               = (media_free_count == '0);

endmodule
