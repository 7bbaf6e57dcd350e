// Handshake and invariant checks for the die scheduler.
module sm_sched_checker
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cancel,          // as the queues see it
    input logic sched_regs_idle,

    input logic              sched_vector_opid_valid,
    input logic   [OP_W-1:0] sched_vector_opid,
    input logic              vector_sched_opid_ready,
    input logic              vector_sched_op_valid,
    input sm_op_t            vector_sched_op,
    input logic              sched_vector_op_ready,

    input logic          chunk_sched_scan_valid,
    input sm_op_t        chunk_sched_scan,
    input logic          sched_chunk_scan_ready,
    input logic          wbuf_sched_fill_valid,
    input sm_fill_done_t wbuf_sched_fill,
    input logic          sched_wbuf_fill_ready,

    input logic                   chunk_sched_mark_free_valid,
    input logic [CHUNK_IDX_W-1:0] chunk_sched_mark_free,
    input logic                   sched_chunk_mark_free_ready,
    input logic                   sched_chunk_mark_done_valid,
    input logic [CHUNK_IDX_W-1:0] sched_chunk_mark_done,

    input logic           [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op_valid,
    input sm_op_t         [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op,
    input sm_op_pair_t    [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_pair,
    input logic           [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] chan_sched_op_ready,
    input logic           [NUM_CHANNELS-1:0]                       chan_sched_done_valid,
    input sm_op_done_t    [NUM_CHANNELS-1:0]                       chan_sched_done,
    input logic           [NUM_CHANNELS-1:0]                       sched_chan_done_ready,
    input sm_pair_start_t [NUM_CHANNELS-1:0]                       chan_sched_pair_start,

    input logic                  sched_recover_start_valid,
    input sm_op_t                sched_recover_start,
    input logic                  recover_sched_start_ready,
    input logic                  sched_recover_end_valid,
    input sm_op_end_t            sched_recover_end,
    input logic                  recover_sched_end_ready,
    input logic                  recover_sched_free_valid,
    input logic       [OP_W-1:0] recover_sched_free,
    input logic                  sched_recover_free_ready,
    input logic                  recover_sched_retry_valid,
    input sm_op_t                recover_sched_retry,
    input logic                  sched_recover_retry_ready,

    input logic [31:0] sched_regs_pair_programs,
    input logic [31:0] sched_regs_pair_erases,

    // internal state
    input logic   [NUM_OPS-1:0] fill_done,
    input logic   [NUM_OPS-1:0] fill_failed,
    input logic   [     OP_W:0] allocated,
    input logic                 drop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sm_op_t               drop_op,      // kind, id, die, chunk and page only
    input logic                 enq_valid,    // a new op enters its die's queue
    input sm_op_t               enq_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // input slices, as the op and event stages take them
    input logic                     scan_slice_valid,
    input logic                     scan_slice_ready,
    input sm_op_t                   scan_slice,
    input logic                     vector_slice_valid,
    input logic                     vector_slice_ready,
    input sm_op_t                   vector_slice,
    input logic                     fill_slice_valid,
    input logic                     fill_slice_ready,
    input sm_fill_done_t            fill_slice,
    input logic                     free_slice_valid,
    input logic                     free_slice_ready,
    input logic          [OP_W-1:0] free_slice
);

  // An op starts on a die when the channel takes it.
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] chan_start;

  assign chan_start = sched_chan_op_valid & chan_sched_op_ready;

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("sched_vector_opid")
  ) u_opid (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sched_vector_opid_valid),
      .ready  (vector_sched_opid_ready),
      .payload(sched_vector_opid)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("vector_sched_op")
  ) u_vector_op (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_sched_op_valid),
      .ready  (sched_vector_op_ready),
      .payload(vector_sched_op)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("chunk_sched_scan")
  ) u_scan (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chunk_sched_scan_valid),
      .ready  (sched_chunk_scan_ready),
      .payload(chunk_sched_scan)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_fill_done_t)),
      .NAME ("wbuf_sched_fill")
  ) u_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wbuf_sched_fill_valid),
      .ready  (sched_wbuf_fill_ready),
      .payload(wbuf_sched_fill)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("sched_recover_start")
  ) u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sched_recover_start_valid),
      .ready  (recover_sched_start_ready),
      .payload(sched_recover_start)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("sched_recover_end")
  ) u_end (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sched_recover_end_valid),
      .ready  (recover_sched_end_ready),
      .payload(sched_recover_end)
  );

  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("recover_sched_free")
  ) u_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_sched_free_valid),
      .ready  (sched_recover_free_ready),
      .payload(recover_sched_free)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("recover_sched_retry")
  ) u_retry (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_sched_retry_valid),
      .ready  (sched_recover_retry_ready),
      .payload(recover_sched_retry)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("scan_slice")
  ) u_scan_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (scan_slice_valid),
      .ready  (scan_slice_ready),
      .payload(scan_slice)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("vector_slice")
  ) u_vector_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_slice_valid),
      .ready  (vector_slice_ready),
      .payload(vector_slice)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_fill_done_t)),
      .NAME ("fill_slice")
  ) u_fill_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fill_slice_valid),
      .ready  (fill_slice_ready),
      .payload(fill_slice)
  );

  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("free_slice")
  ) u_free_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (free_slice_valid),
      .ready  (free_slice_ready),
      .payload(free_slice)
  );

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    sm_hs_checker #(
        .WIDTH($bits(sm_op_done_t)),
        .NAME ("chan_sched_done")
    ) u_done (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (chan_sched_done_valid[ch]),
        .ready  (sched_chan_done_ready[ch]),
        .payload(chan_sched_done[ch])
    );

    for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
      sm_hs_checker #(
          .WIDTH($bits(sm_op_t) + $bits(sm_op_pair_t)),
          .NAME ("sched_chan_op")
      ) u_op (
          .clk    (clk),
          .rst_n  (rst_n),
          .valid  (sched_chan_op_valid[ch][lun]),
          .ready  (chan_sched_op_ready[ch][lun]),
          .payload({sched_chan_pair[ch][lun], sched_chan_op[ch][lun]})
      );

      // An op is offered only to its own die after that die was idle, and
      // only a scan probe or media op while cancelling. An op that left its
      // queue before the cancel was seen may still start in the first cycle
      // of the cancel.
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          sched_chan_op_valid[ch][lun]
      ) |-> $past(
          chan_sched_op_ready[ch][lun]
      ))
      else $error("sched: op offered to a busy die %0d/%0d", ch, lun);

      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun]
                       |-> sched_chan_op[ch][lun].die == DIE_W'((ch << LUN_W) | lun))
      else $error("sched: op for die %0h offered to %0d/%0d", sched_chan_op[ch][lun].die, ch, lun);

      assert property (@(posedge clk) disable iff (!rst_n) chan_start[ch][lun] && cancel && $past(
          cancel
      ) |-> (sched_chan_op[ch][lun].kind inside {OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE,
                                                 OPK_SCAN_PAD}) ||
          (sched_chan_op[ch][lun].dest == DEST_MEDIA))
      else $error("sched: op other than a scan probe or media op started while cancelling");

      // A program starts only with its data complete and not failed. A media
      // program makes its own data.
      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] && sched_chan_op[ch][lun].kind == OPK_PROGRAM
                       |-> (sched_chan_op[ch][lun].dest == DEST_MEDIA)
                           || (fill_done[sched_chan_op[ch][lun].id] && !fill_failed[sched_chan_op[ch][lun].id]))
      else $error("sched: program %0d started without its data", sched_chan_op[ch][lun].id);
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chan_start[ch]))
    else $error("sched: two ops started on channel %0d in one cycle", ch);
  end

  // OPS AS ENQUEUED
  // Kind, die, chunk and page of every op in the table, so that a partner
  // named by id alone can be checked.
  logic                      is_pe_q[NUM_OPS];
  sm_op_kind_e               kind_q [NUM_OPS];
  logic        [  DIE_W-1:0] die_q  [NUM_OPS];
  logic        [CHUNK_W-1:0] chunk_q[NUM_OPS];
  logic        [ PAGE_W-1:0] page_q [NUM_OPS];

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      is_pe_q[enq_op.id] <= enq_op.kind inside {OPK_PROGRAM, OPK_ERASE};
      kind_q[enq_op.id]  <= enq_op.kind;
      die_q[enq_op.id]   <= enq_op.die;
      chunk_q[enq_op.id] <= enq_op.chunk;
      page_q[enq_op.id]  <= enq_op.page;
    end
  end

  // TWO-PLANE PAIRS
  // A pair is offered as its plane 0 op, with the plane 1 op of the same
  // block, kind and word line as partner.
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_pair
    for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
      logic   [OP_W-1:0] partner;
      /* verilator lint_off UNUSEDSIGNAL */
      sm_op_t            op;  // kind, id, die, chunk and page only
      /* verilator lint_on UNUSEDSIGNAL */

      assign partner = sched_chan_pair[ch][lun].id;
      assign op      = sched_chan_op[ch][lun];

      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] && sched_chan_pair[ch][lun].valid
                       |-> (op.kind inside {OPK_PROGRAM, OPK_ERASE}) && !op.chunk[0]
                           && kind_q[partner] == op.kind && die_q[partner] == op.die
                           && chunk_q[partner] == (op.chunk | CHUNK_W'(1))
                           && (op.kind == OPK_ERASE || page_q[partner] == op.page))
      else
        $error(
            "sched: ops %0d and %0d paired across kind, block, plane or word line", op.id, partner
        );

      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] && sched_chan_pair[ch][lun].valid
                       && op.kind == OPK_PROGRAM
                       |-> fill_done[partner] && !fill_failed[partner])
      else $error("sched: program %0d paired without its data", partner);
    end
  end

  // Programs and erases of one plane of a die leave in the order they
  // entered, whether alone, paired or dropped. Each gets a rank per die and
  // plane at entry, and the next to leave must hold the lowest rank.
  localparam int DIE_IDS = 1 << DIE_W;

  logic [OP_W:0] rank_q   [NUM_OPS];
  logic [OP_W:0] entered_q[DIE_IDS] [PLANES];
  logic [OP_W:0] left_q   [DIE_IDS] [PLANES];


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < DIE_IDS; d++) begin
        for (int p = 0; p < PLANES; p++) begin
          entered_q[d][p] <= '0;
          left_q[d][p]    <= '0;
        end
      end
    end else begin
      if (enq_valid && (enq_op.kind inside {OPK_PROGRAM, OPK_ERASE})) begin
        entered_q[enq_op.die][enq_op.chunk[0]] <= entered_q[enq_op.die][enq_op.chunk[0]] + 1'b1;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
          if (chan_start[ch][lun] && is_pe_q[sched_chan_op[ch][lun].id]) begin
            left_q[sched_chan_op[ch][lun].die][sched_chan_op[ch][lun].chunk[0]]
                <= left_q[sched_chan_op[ch][lun].die][sched_chan_op[ch][lun].chunk[0]] + 1'b1;
            if (sched_chan_pair[ch][lun].valid) begin
              left_q[sched_chan_op[ch][lun].die][1] <= left_q[sched_chan_op[ch][lun].die][1] + 1'b1;
            end
          end
        end
      end
      if (drop_valid && is_pe_q[drop_op.id]) begin
        left_q[drop_op.die][drop_op.chunk[0]] <= left_q[drop_op.die][drop_op.chunk[0]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      rank_q[enq_op.id] <= entered_q[enq_op.die][enq_op.chunk[0]];
    end
  end

  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0]           start_in_order;
  logic                                                    drop_in_order;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][OP_W-1:0] start_id;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][OP_W-1:0] partner_id;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
        start_id[ch][lun] = sched_chan_op[ch][lun].id;
        partner_id[ch][lun] = sched_chan_pair[ch][lun].id;
        start_in_order[ch][lun] =
            (!is_pe_q[start_id[ch][lun]]
             || (rank_q[start_id[ch][lun]] == left_q[die_q[start_id[ch][lun]]][chunk_q[start_id[ch][lun]][0]]))
            && (!sched_chan_pair[ch][lun].valid
                || (rank_q[partner_id[ch][lun]]
                    == left_q[die_q[partner_id[ch][lun]]][chunk_q[partner_id[ch][lun]][0]]));
      end
    end
    drop_in_order = !is_pe_q[drop_op.id]
                 || (rank_q[drop_op.id] == left_q[die_q[drop_op.id]][chunk_q[drop_op.id][0]]);
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_order
    for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] |-> start_in_order[ch][lun])
      else
        $error("sched: op %0d or its partner passed an older op of its plane", start_id[ch][lun]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> drop_in_order)
  else $error("sched: dropped op %0d passed an older op of its plane", drop_op.id);

  // OP ACCOUNTING
  assert property (@(posedge clk) disable iff (!rst_n) allocated <= (OP_W + 1)'(NUM_OPS))
  else $error("sched: %0d ops allocated", allocated);

  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_sched_free_valid && sched_recover_free_ready |-> allocated != '0)
  else $error("sched: free with no op allocated");

  assert property (@(posedge clk) disable iff (!rst_n) sched_regs_idle |-> $past(allocated) == '0)
  else $error("sched: idle with ops allocated");

  assert property (@(posedge clk) disable iff (!rst_n)
                   wbuf_sched_fill_valid |-> !fill_done[wbuf_sched_fill.op])
  else $error("sched: second fill notice for op %0d", wbuf_sched_fill.op);

  // DROPPED PROGRAMS WAIT FOR THEIR FILL NOTICE
  // Fills of a word line may still be queued when its program is dropped.
  // The end reaches recover only after the notice, so the command cannot
  // complete and free its tag under them.
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_valid && drop_op.kind == OPK_PROGRAM && (drop_op.dest != DEST_MEDIA)
                   |-> fill_done[drop_op.id])
  else $error("sched: program %0d dropped before its fill notice", drop_op.id);

  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_recover_end_valid && sched_recover_end.op.kind == OPK_PROGRAM
                   && (sched_recover_end.op.dest != DEST_MEDIA)
                   |-> fill_done[sched_recover_end.op.id])
  else $error("sched: end of program %0d reported before its fill notice", sched_recover_end.op.id);

  // FAILED WORD LINES
  // The checker keeps its own record per {die, chunk}: the lowest word line
  // dropped for a failed fill or failed on the die. Later word lines of the
  // chunk must not start until a program at or below it (the chunk written
  // again from RP) or an erase of the chunk leaves the head.
  localparam int MARK_IDS = 1 << CHUNK_IDX_W;

  logic                   mark_q           [MARK_IDS];
  logic                   mark_fail_q      [MARK_IDS];  // set by a program that failed on the die
  logic [     PAGE_W-1:0] mark_page_q      [MARK_IDS];
  logic [CHUNK_IDX_W-1:0] started_chunk_q  [ NUM_OPS];
  logic [     PAGE_W-1:0] started_page_q   [ NUM_OPS];
  logic                   started_program_q[ NUM_OPS];
  logic [CHUNK_IDX_W-1:0] drop_index;
  logic                   drop_beyond;

  assign drop_index  = {drop_op.die, drop_op.chunk};
  assign drop_beyond = mark_q[drop_index] && (drop_op.page > mark_page_q[drop_index]);

  // An erase of a chunk that failed a program must not reach the die.
  logic drop_erase_blocked;

  assign drop_erase_blocked = mark_q[drop_index] && mark_fail_q[drop_index];

  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][CHUNK_IDX_W-1:0] start_index;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0]                  start_beyond;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][CHUNK_IDX_W-1:0] partner_index;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0]                  partner_beyond;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
        start_index[ch][lun] = {sched_chan_op[ch][lun].die, sched_chan_op[ch][lun].chunk};
        start_beyond[ch][lun] = mark_q[start_index[ch][lun]]
                             && (sched_chan_op[ch][lun].page > mark_page_q[start_index[ch][lun]]);
        partner_index[ch][lun] = {
          sched_chan_op[ch][lun].die, sched_chan_op[ch][lun].chunk | CHUNK_W'(1)
        };
        partner_beyond[ch][lun] = sched_chan_pair[ch][lun].valid && mark_q[partner_index[ch][lun]]
                               && (sched_chan_op[ch][lun].page > mark_page_q[partner_index[ch][lun]]);
      end
    end
  end

  // Clears come before sets, so a set in the same cycle wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < MARK_IDS; i++) begin
        mark_q[i]      <= 1'b0;
        mark_fail_q[i] <= 1'b0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
          if (chan_start[ch][lun]
              && ((sched_chan_op[ch][lun].kind == OPK_ERASE)
                  || ((sched_chan_op[ch][lun].kind == OPK_PROGRAM) && !start_beyond[ch][lun]))) begin
            mark_q[start_index[ch][lun]] <= 1'b0;
            if (sched_chan_pair[ch][lun].valid) begin
              mark_q[partner_index[ch][lun]] <= 1'b0;
            end
          end
        end
      end

      if (drop_valid && (((drop_op.kind == OPK_ERASE) && !drop_erase_blocked)
                         || ((drop_op.kind == OPK_PROGRAM) && !drop_beyond))) begin
        mark_q[drop_index] <= 1'b0;
      end
      if (drop_valid && (drop_op.kind == OPK_PROGRAM) && !drop_beyond && fill_failed[drop_op.id]) begin
        mark_q[drop_index]      <= 1'b1;
        mark_fail_q[drop_index] <= 1'b0;
        mark_page_q[drop_index] <= drop_op.page;
      end

      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (chan_sched_done_valid[ch] && sched_chan_done_ready[ch]
            && (chan_sched_done[ch].status == OPST_FAIL) && started_program_q[chan_sched_done[ch].id]) begin
          mark_q[started_chunk_q[chan_sched_done[ch].id]] <= 1'b1;
          mark_fail_q[started_chunk_q[chan_sched_done[ch].id]] <= 1'b1;
          mark_page_q[started_chunk_q[chan_sched_done[ch].id]] <= started_page_q[chan_sched_done[ch].id];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
        if (chan_start[ch][lun]) begin
          started_chunk_q[sched_chan_op[ch][lun].id] <= start_index[ch][lun];
          started_page_q[sched_chan_op[ch][lun].id] <= sched_chan_op[ch][lun].page;
          started_program_q[sched_chan_op[ch][lun].id] <= (sched_chan_op[ch][lun].kind == OPK_PROGRAM);
        end
        if (chan_start[ch][lun] && sched_chan_pair[ch][lun].valid) begin
          started_chunk_q[sched_chan_pair[ch][lun].id] <= partner_index[ch][lun];
          started_page_q[sched_chan_pair[ch][lun].id] <= sched_chan_op[ch][lun].page;
          started_program_q[sched_chan_pair[ch][lun].id] <= (sched_chan_op[ch][lun].kind == OPK_PROGRAM);
        end
      end
    end
  end

  // MARK FREE ORDER
  // A free clears the marks of word lines that ended before its chunk
  // drained. No word line of the chunk may fail on the die or lose its data
  // between the take of the free and its answer, since the free would clear
  // that newer mark.
  logic free_open_q[MARK_IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < MARK_IDS; i++) begin
        free_open_q[i] <= 1'b0;
      end
    end else begin
      if (sched_chunk_mark_done_valid) begin
        free_open_q[sched_chunk_mark_done] <= 1'b0;
      end
      if (chunk_sched_mark_free_valid && sched_chunk_mark_free_ready) begin
        free_open_q[chunk_sched_mark_free] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_chunk_mark_done_valid |-> free_open_q[sched_chunk_mark_done])
  else
    $error("sched: mark free answered for chunk %0h, which has none open", sched_chunk_mark_done);

  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_valid && (drop_op.kind == OPK_PROGRAM) && fill_failed[drop_op.id] |-> !free_open_q[drop_index])
  else
    $error(
        "sched: word line of chunk %0h dropped for its data while a mark free of the chunk is open",
        drop_index
    );

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_free_order
    assert property (@(posedge clk) disable iff (!rst_n)
                     chan_sched_done_valid[ch] && sched_chan_done_ready[ch]
                     && (chan_sched_done[ch].status == OPST_FAIL) && started_program_q[chan_sched_done[ch].id]
                     |-> !free_open_q[started_chunk_q[chan_sched_done[ch].id]])
    else $error("sched: program failed while a mark free of its chunk is open");
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_failed
    for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] && sched_chan_op[ch][lun].kind == OPK_PROGRAM
                       |-> !start_beyond[ch][lun] && !partner_beyond[ch][lun])
      else $error("sched: program started above a failed word line of its chunk");

      assert property (@(posedge clk) disable iff (!rst_n)
                       sched_chan_op_valid[ch][lun] && sched_chan_op[ch][lun].kind == OPK_ERASE
                       |-> !(mark_q[start_index[ch][lun]] && mark_fail_q[start_index[ch][lun]]))
      else $error("sched: erase started on a chunk that failed a program");
    end
  end

  // Outside a cancel a program is dropped only for its own failed fill or
  // above a failed word line of its chunk, an erase only when its chunk
  // failed a program, and a scan probe never is.
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_valid
                   |-> (cancel && !(drop_op.kind inside {OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD}))
                       || (drop_op.kind == OPK_PROGRAM && (fill_failed[drop_op.id] || drop_beyond))
                       || (drop_op.kind == OPK_ERASE && drop_erase_blocked))
  else $error("sched: op %0d dropped without a cause", drop_op.id);

  // PAIR COUNTS
  // A pair is open from its take until its channel reports the final confirm
  // or its first done arrives. A report must name a die with an open pair of
  // its kind, and a pair may end unreported only as a timeout (offline die,
  // or a timeout of the poll before it). PAIRED_PROGRAMS and PAIRED_ERASES
  // trail the reports by three cycles and count nothing else.
  localparam int PAIRS_W = $clog2(NUM_CHANNELS + 1);

  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] pair_open_q;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] pair_erase_q;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0][OP_W-1:0] pair_id_q;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] pair_reported;
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] pair_ended;
  logic [PAIRS_W-1:0] reported_programs;
  logic [PAIRS_W-1:0] reported_erases;
  logic [31:0] expected_programs_q;
  logic [31:0] expected_erases_q;
  logic [31:0] programs_late_q;  // expected_programs_q a cycle later
  logic [31:0] programs_shown_q;  // and two cycles later, as the register shows it
  logic [31:0] erases_late_q;
  logic [31:0] erases_shown_q;

  always_comb begin
    reported_programs = '0;
    reported_erases   = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      reported_programs = reported_programs
                        + PAIRS_W'(chan_sched_pair_start[ch].valid && !chan_sched_pair_start[ch].erase);
      reported_erases = reported_erases
                      + PAIRS_W'(chan_sched_pair_start[ch].valid && chan_sched_pair_start[ch].erase);
      for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
        pair_reported[ch][lun] = chan_sched_pair_start[ch].valid
                              && (chan_sched_pair_start[ch].lun == LUN_W'(lun));
        pair_ended[ch][lun] = chan_sched_done_valid[ch] && sched_chan_done_ready[ch]
                           && pair_open_q[ch][lun] && (chan_sched_done[ch].id == pair_id_q[ch][lun]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q         <= '0;
      pair_erase_q        <= '0;
      pair_id_q           <= '0;
      expected_programs_q <= '0;
      expected_erases_q   <= '0;
      programs_late_q     <= '0;
      programs_shown_q    <= '0;
      erases_late_q       <= '0;
      erases_shown_q      <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int lun = 0; lun < DIES_PER_CHANNEL; lun++) begin
          if (chan_start[ch][lun] && sched_chan_pair[ch][lun].valid) begin
            pair_open_q[ch][lun]  <= 1'b1;
            pair_erase_q[ch][lun] <= (sched_chan_op[ch][lun].kind == OPK_ERASE);
            pair_id_q[ch][lun]    <= sched_chan_op[ch][lun].id;
          end else if (pair_reported[ch][lun] || pair_ended[ch][lun]) begin
            pair_open_q[ch][lun] <= 1'b0;
          end
        end
      end
      expected_programs_q <= expected_programs_q + 32'(reported_programs);
      expected_erases_q   <= expected_erases_q + 32'(reported_erases);
      programs_late_q     <= expected_programs_q;
      programs_shown_q    <= programs_late_q;
      erases_late_q       <= expected_erases_q;
      erases_shown_q      <= erases_late_q;
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_pair_count
    assert property (@(posedge clk) disable iff (!rst_n)
                     chan_sched_pair_start[ch].valid
                     |-> pair_open_q[ch][chan_sched_pair_start[ch].lun]
                         && (pair_erase_q[ch][chan_sched_pair_start[ch].lun] == chan_sched_pair_start[ch].erase))
    else
      $error(
          "sched: pair start reported for die %0d/%0d, which has no open pair of that kind",
          ch,
          chan_sched_pair_start[ch].lun
      );

    for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
      assert property (@(posedge clk) disable iff (!rst_n)
                       pair_ended[ch][lun] |-> chan_sched_done[ch].status == OPST_TIMEOUT)
      else
        $error(
            "sched: pair %0d on die %0d/%0d ended with a die status but was never reported started",
            pair_id_q[ch][lun],
            ch,
            lun
        );

      cover property (@(posedge clk) disable iff (!rst_n) pair_ended[ch][lun]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   (sched_regs_pair_programs == programs_shown_q)
                   && (sched_regs_pair_erases == erases_shown_q))
  else
    $error(
        "sched: pair counts read %0d and %0d, the reported starts give %0d and %0d",
        sched_regs_pair_programs,
        sched_regs_pair_erases,
        programs_shown_q,
        erases_shown_q
    );

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n)
                  recover_sched_retry_valid && sched_recover_retry_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
                  wbuf_sched_fill_valid && sched_wbuf_fill_ready && wbuf_sched_fill.failed);
  cover property (@(posedge clk) disable iff (!rst_n)
                  sched_recover_end_valid && cancel && sched_recover_end.status == OPST_FAIL);
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_beyond && !cancel);
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_pair_cover
    cover property (@(posedge clk) disable iff (!rst_n)
                    sched_chan_op_valid[ch][0] && sched_chan_pair[ch][0].valid
                    && sched_chan_op[ch][0].kind == OPK_PROGRAM);
    cover property (@(posedge clk) disable iff (!rst_n)
                    sched_chan_op_valid[ch][0] && sched_chan_pair[ch][0].valid
                    && sched_chan_op[ch][0].kind == OPK_ERASE);
  end

endmodule

bind sm_sched sm_sched_checker u_sched_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .cancel                     (cancel_q),
    .sched_regs_idle            (sched_regs_idle),
    .sched_vector_opid_valid    (sched_vector_opid_valid),
    .sched_vector_opid          (sched_vector_opid),
    .vector_sched_opid_ready    (vector_sched_opid_ready),
    .vector_sched_op_valid      (vector_sched_op_valid),
    .vector_sched_op            (vector_sched_op),
    .sched_vector_op_ready      (sched_vector_op_ready),
    .chunk_sched_scan_valid     (chunk_sched_scan_valid),
    .chunk_sched_scan           (chunk_sched_scan),
    .sched_chunk_scan_ready     (sched_chunk_scan_ready),
    .wbuf_sched_fill_valid      (wbuf_sched_fill_valid),
    .wbuf_sched_fill            (wbuf_sched_fill),
    .sched_wbuf_fill_ready      (sched_wbuf_fill_ready),
    .chunk_sched_mark_free_valid(chunk_sched_mark_free_valid),
    .chunk_sched_mark_free      (chunk_sched_mark_free),
    .sched_chunk_mark_free_ready(sched_chunk_mark_free_ready),
    .sched_chunk_mark_done_valid(sched_chunk_mark_done_valid),
    .sched_chunk_mark_done      (sched_chunk_mark_done),
    .sched_chan_op_valid        (sched_chan_op_valid),
    .sched_chan_op              (sched_chan_op),
    .sched_chan_pair            (sched_chan_pair),
    .chan_sched_op_ready        (chan_sched_op_ready),
    .chan_sched_done_valid      (chan_sched_done_valid),
    .chan_sched_done            (chan_sched_done),
    .sched_chan_done_ready      (sched_chan_done_ready),
    .chan_sched_pair_start      (chan_sched_pair_start),
    .sched_recover_start_valid  (sched_recover_start_valid),
    .sched_recover_start        (sched_recover_start),
    .recover_sched_start_ready  (recover_sched_start_ready),
    .sched_recover_end_valid    (sched_recover_end_valid),
    .sched_recover_end          (sched_recover_end),
    .recover_sched_end_ready    (recover_sched_end_ready),
    .recover_sched_free_valid   (recover_sched_free_valid),
    .recover_sched_free         (recover_sched_free),
    .sched_recover_free_ready   (sched_recover_free_ready),
    .recover_sched_retry_valid  (recover_sched_retry_valid),
    .recover_sched_retry        (recover_sched_retry),
    .sched_recover_retry_ready  (sched_recover_retry_ready),
    .sched_regs_pair_programs   (sched_regs_pair_programs),
    .sched_regs_pair_erases     (sched_regs_pair_erases),
    .fill_done                  (u_alloc.fill_done_q),
    .fill_failed                (u_alloc.fill_failed_q),
    .allocated                  (u_alloc.allocated_q),
    .drop_valid                 (drop_valid),
    .drop_op                    (drop_op),
    .enq_valid                  (e1_valid_q && !e1_retry_q),
    .enq_op                     (e1_op_q),
    .scan_slice_valid           (scan_valid),
    .scan_slice_ready           (take_scan),
    .scan_slice                 (scan_in),
    .vector_slice_valid         (vector_valid),
    .vector_slice_ready         (take_vector),
    .vector_slice               (vector_op),
    .fill_slice_valid           (u_alloc.fill_in_valid),
    .fill_slice_ready           (u_alloc.take_fill),
    .fill_slice                 (u_alloc.fill_in),
    .free_slice_valid           (u_alloc.free_in_valid),
    .free_slice_ready           (u_alloc.take_free),
    .free_slice                 (u_alloc.free_in)
);
