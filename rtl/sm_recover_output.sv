// Output stage of the die operation records: tag unit counts and the queues to the other units.
module sm_recover_output
  import sm_pkg::*;
  import sm_recover_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RECORD STAGE
    input  logic           record_valid,
    input  logic           outcome_valid,
    input  sm_op_outcome_t outcome,
    output logic           queue_room,

    // unit and status updates of a tag
    output logic                       tag_valid,
    output logic        [   TAG_W-1:0] tag_tag,
    output logic        [ ENTRY_W-1:0] tag_entry,
    output logic signed [ DELTA_W-1:0] tag_units,
    output logic        [  MASK_W-1:0] tag_mask,
    output logic        [STATUS_W-1:0] tag_status,
    input  logic                       tag_ready,

    output logic                        chunk_ev_valid,
    output sm_chunk_event_t             chunk_ev,
    input  logic                        chunk_ev_ready,
    output logic                        wbuf_ev_valid,
    output sm_wbuf_event_t              wbuf_ev,
    input  logic                        wbuf_ev_ready,
    input  logic                        op_done_valid,   // program op records read
    input  logic            [ OP_W-1:0] op_done,
    output logic                        free_valid,
    output logic            [ OP_W-1:0] free_op,
    input  logic                        free_ready,
    output logic                        retry_valid,
    output sm_op_t                      retry_op,
    input  logic                        retry_ready,
    output logic                        offline_valid,   // die missed its busy limit
    output logic            [DIE_W-1:0] offline_die,
    input  logic                        offline_ready,
    output logic                        copy_valid,      // a copy source failed for good
    output sm_copy_fail_t               copy_fail,
    input  logic                        copy_ready,

    output logic busy,
    output logic op_done_stray  // for the checker
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int HELD_DEPTH = 8;  // program ops whose free waits on sm_wbuf
  localparam int HELD_CNT_W = $clog2(HELD_DEPTH + 1);

  // UNIT COUNTS
  // Counts and entry masks that need the codeword masks are made here, a
  // stage after the record update.
  logic        [CW_CNT_W-1:0] settled_count;
  logic        [CW_CNT_W-1:0] open_count;
  logic        [  MASK_W-1:0] open_mask;
  logic                       out_tag_valid;
  logic signed [ DELTA_W-1:0] out_units;
  logic        [  MASK_W-1:0] out_mask;
  logic        [STATUS_W-1:0] out_status;

  always_comb begin
    settled_count = '0;
    open_count = '0;
    for (int i = 0; i < CW_SLOTS; i++) begin
      settled_count += CW_CNT_W'(outcome.settled[i]);
      open_count += CW_CNT_W'(outcome.open[i]);
    end
    open_mask = '0;
    for (int j = 0; j < SECTORS_PER_PAGE; j++) begin
      open_mask[j] = outcome.open_entry[outcome.op.entry[1:0]+2'(j)] && (3'(j) < outcome.op.nsectors);
    end
  end

  always_comb begin
    out_units  = outcome.completed;
    out_mask   = outcome.mask;
    out_status = outcome.status;
    case (outcome.tag_action)
      TAG_ADD_BACK: out_units = outcome.completed - DELTA_W'(settled_count);
      // Codewords settled on earlier passes were counted back in at the
      // retry and will not come again.
      TAG_OWED: begin
        out_units  = DELTA_W'(open_count) + DELTA_W'(settled_count);
        out_mask   = open_mask;
        out_status = ST_UNRECOVERED_READ;
      end
      TAG_UNSETTLED: begin
        out_units  = outcome.completed + DELTA_W'(open_count);
        out_mask   = outcome.mask | open_mask;
        out_status = ST_UNRECOVERED_READ;
      end
      default: ;
    endcase
  end

  assign out_tag_valid = outcome_valid && (outcome.tag_action != TAG_NONE) && ((out_units != '0) || (out_mask != '0));

  // OUTPUT QUEUES
  // An event is taken only when every queue has room for it and for the
  // events already in the two stages.
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic [ENTRY_W-1:0]        entry;
    logic signed [DELTA_W-1:0] completed;
    logic [MASK_W-1:0]         mask;
    logic [STATUS_W-1:0]       status;
  } tag_update_t;

  tag_update_t                 tag_in;
  tag_update_t                 tag_head;
  sm_op_t                      retry_in;
  logic        [OUT_CNT_W-1:0] tag_count;
  logic        [OUT_CNT_W-1:0] chunk_count;
  logic        [OUT_CNT_W-1:0] wbuf_count;
  logic        [OUT_CNT_W-1:0] free_count;
  logic        [OUT_CNT_W-1:0] retry_count;
  logic        [OUT_CNT_W-1:0] offline_count;
  logic        [OUT_CNT_W-1:0] copy_count;
  logic        [OUT_CNT_W-1:0] in_flight;
  logic        [OUT_CNT_W-1:0] fullest;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          6:0] out_in_ready;  // room is checked before an event is taken
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_in = '{
          tag: outcome.tag,
          entry: outcome.entry,
          completed: out_units,
          mask: out_mask,
          status: out_status
      };
  assign retry_in = '{
          id: outcome.op.id,
          kind: outcome.op.kind,
          die: outcome.op.die,
          chunk: outcome.op.chunk,
          page: outcome.op.page,
          sector: outcome.op.sector,
          nsectors: outcome.op.nsectors,
          tag: outcome.op.tag,
          entry: outcome.op.entry,
          dest: outcome.op.dest,
          retry: outcome.requeue ? outcome.op.retry : outcome.op.retry + 1'b1,
          win_valid: outcome.op.win_valid,
          window: outcome.op.window
      };

  sm_fifo #(
      .WIDTH($bits(tag_update_t)),
      .DEPTH(OUT_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_tag_valid),
      .in_ready (out_in_ready[0]),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_ready),
      .out_data (tag_head),
      .count    (tag_count)
  );

  assign tag_tag    = tag_head.tag;
  assign tag_entry  = tag_head.entry;
  assign tag_units  = tag_head.completed;
  assign tag_mask   = tag_head.mask;
  assign tag_status = tag_head.status;

  sm_fifo #(
      .WIDTH($bits(sm_chunk_event_t)),
      .DEPTH(OUT_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid && outcome.chunk_valid),
      .in_ready (out_in_ready[1]),
      .in_data  (outcome.chunk_ev),
      .out_valid(chunk_ev_valid),
      .out_ready(chunk_ev_ready),
      .out_data (chunk_ev),
      .count    (chunk_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_wbuf_event_t)),
      .DEPTH(OUT_DEPTH)
  ) u_wbuf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid && outcome.wbuf_valid),
      .in_ready (out_in_ready[2]),
      .in_data  (outcome.wbuf_ev),
      .out_valid(wbuf_ev_valid),
      .out_ready(wbuf_ev_ready),
      .out_data (wbuf_ev),
      .count    (wbuf_count)
  );

  // Frees of reads, erases and scan probes leave in event order. A program's
  // free waits for sm_wbuf's notice that it has read the op's records, and
  // the notices go out ahead of the other frees.
  logic                  other_free_valid;
  logic [      OP_W-1:0] other_free_op;
  logic                  other_free_pop;
  logic                  held_free_valid;
  logic [      OP_W-1:0] held_free_op;
  logic                  held_free_pop;
  logic                  held_in_ready;
  logic [HELD_CNT_W-1:0] held_count;
  logic [HELD_CNT_W-1:0] held_owed_q;  // program events sent, frees not yet given
  logic                  pick_held;
  logic                  free_wait_q;
  logic                  free_wait_held_q;

  sm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(OUT_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid && outcome.free && !outcome.free_later),
      .in_ready (out_in_ready[3]),
      .in_data  (outcome.id),
      .out_valid(other_free_valid),
      .out_ready(other_free_pop),
      .out_data (other_free_op),
      .count    (free_count)
  );

  sm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(HELD_DEPTH)
  ) u_held_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_done_valid),
      .in_ready (held_in_ready),
      .in_data  (op_done),
      .out_valid(held_free_valid),
      .out_ready(held_free_pop),
      .out_data (held_free_op),
      .count    (held_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_owed_q <= '0;
    end else begin
      held_owed_q <= held_owed_q + HELD_CNT_W'(outcome_valid && outcome.free_later) - HELD_CNT_W'(held_free_pop);
    end
  end

  // A free that waits keeps its source, so the payload holds until taken.
  assign pick_held      = free_wait_q ? free_wait_held_q : held_free_valid;
  assign free_valid     = pick_held ? held_free_valid : other_free_valid;
  assign free_op        = pick_held ? held_free_op : other_free_op;
  assign held_free_pop  = pick_held && held_free_valid && free_ready;
  assign other_free_pop = !pick_held && other_free_valid && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wait_q      <= 1'b0;
      free_wait_held_q <= 1'b0;
    end else begin
      free_wait_q      <= free_valid && !free_ready;
      free_wait_held_q <= pick_held;
    end
  end

  // The notice has no ready. Every notice answers a program event counted in
  // held_owed_q, and the queue is as deep as that count may grow.
  assign op_done_stray = op_done_valid && (!held_in_ready || (held_count >= held_owed_q));

  sm_fifo #(
      .WIDTH($bits(sm_op_t)),
      .DEPTH(OUT_DEPTH)
  ) u_retry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid && (outcome.retry || outcome.requeue)),
      .in_ready (out_in_ready[4]),
      .in_data  (retry_in),
      .out_valid(retry_valid),
      .out_ready(retry_ready),
      .out_data (retry_op),
      .count    (retry_count)
  );

  // DIE OFFLINE
  // Only the first timeout of a die is sent. The die stays offline until
  // rst_n, and every later op of it ends with timeout status too.
  logic [NUM_DIE_IDS-1:0] offline_sent_q;
  logic                   offline_push;

  assign offline_push = outcome_valid && outcome.die_timeout && !offline_sent_q[outcome.op.die];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_sent_q <= '0;
    end else if (offline_push) begin
      offline_sent_q[outcome.op.die] <= 1'b1;
    end
  end

  sm_fifo #(
      .WIDTH(DIE_W),
      .DEPTH(OUT_DEPTH)
  ) u_offline_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offline_push),
      .in_ready (out_in_ready[5]),
      .in_data  (outcome.op.die),
      .out_valid(offline_valid),
      .out_ready(offline_ready),
      .out_data (offline_die),
      .count    (offline_count)
  );

  // COPY SOURCE FAILURES
  // A read op carries up to four copy sources. Its notice waits in the queue
  // whole and leaves as one notice per failed source.
  sm_copy_op_fail_t                                           copy_in;
  logic                                                       copy_head_valid;
  sm_copy_op_fail_t                                           copy_head;
  logic                                                       copy_pop;
  logic             [SECTORS_PER_PAGE-1:0]                    copy_sent_q;
  logic             [SECTORS_PER_PAGE-1:0]                    copy_left;
  logic             [SECTORS_PER_PAGE-1:0]                    copy_pick;
  logic             [                 1:0]                    copy_offset;
  logic             [SECTORS_PER_PAGE-1:0][CW_PER_SECTOR-1:0] copy_good_of;
  sm_copy_fail_t                                              copy_next;
  logic                                                       copy_next_ready;
  logic                                                       copy_send;

  assign copy_in = '{
          tag: outcome.op.tag,
          entry: outcome.op.entry,
          failed: outcome.copy_failed,
          good: outcome.copy_good
      };

  sm_fifo #(
      .WIDTH($bits(sm_copy_op_fail_t)),
      .DEPTH(OUT_DEPTH)
  ) u_copy_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid && (outcome.copy_failed != '0)),
      .in_ready (out_in_ready[6]),
      .in_data  (copy_in),
      .out_valid(copy_head_valid),
      .out_ready(copy_pop),
      .out_data (copy_head),
      .count    (copy_count)
  );

  assign copy_left = copy_head.failed & ~copy_sent_q;
  assign copy_pick = copy_left & (~copy_left + 1'b1);
  assign copy_good_of = copy_head.good;

  always_comb begin
    copy_offset = '0;
    for (int s = SECTORS_PER_PAGE - 1; s >= 0; s--) begin
      if (copy_pick[s]) copy_offset = 2'(s);
    end
  end

  assign copy_next = '{
          tag: copy_head.tag,
          entry: copy_head.entry + ENTRY_W'(copy_offset),
          good: copy_good_of[copy_offset]
      };
  assign copy_send = copy_head_valid && copy_next_ready;
  assign copy_pop = copy_send && (copy_left == copy_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_sent_q <= '0;
    end else if (copy_pop) begin
      copy_sent_q <= '0;
    end else if (copy_send) begin
      copy_sent_q <= copy_sent_q | copy_pick;
    end
  end

  // The entry pick is a priority search over the queue head, so each notice
  // goes out through a slice to drive the port from flops.
  sm_skid #(
      .WIDTH($bits(sm_copy_fail_t))
  ) u_copy_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_head_valid),
      .in_ready (copy_next_ready),
      .in_data  (copy_next),
      .out_valid(copy_valid),
      .out_ready(copy_ready),
      .out_data (copy_fail)
  );

  always_comb begin
    fullest = tag_count;
    if (offline_count > fullest) fullest = offline_count;
    if (copy_count > fullest) fullest = copy_count;
    if (chunk_count > fullest) fullest = chunk_count;
    if (wbuf_count > fullest) fullest = wbuf_count;
    if (free_count > fullest) fullest = free_count;
    if (retry_count > fullest) fullest = retry_count;
  end

  assign in_flight = OUT_CNT_W'(record_valid) + OUT_CNT_W'(outcome_valid);
  assign queue_room = ((fullest + in_flight) < OUT_CNT_W'(OUT_DEPTH))
                   && ((held_owed_q + HELD_CNT_W'(in_flight)) < HELD_CNT_W'(HELD_DEPTH));

  assign busy = tag_valid || chunk_ev_valid || wbuf_ev_valid
             || free_valid || retry_valid || offline_valid || copy_head_valid || copy_valid || (held_owed_q != '0);

endmodule
