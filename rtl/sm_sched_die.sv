// Queues of one die: read and program/erase lists, prefetched heads, offer and erase barrier.
module sm_sched_die
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       cancel,
    input logic [3:0] read_guard,

    // ENQUEUE
    input  logic              enq_valid,
    input  logic              enq_retry,        // back to the head of the read queue
    input  sm_op_t            enq_op,
    input  logic              enq_fill_done,
    input  logic              enq_fill_failed,
    input  logic              enq_fill_copy,    // the failed fill was a copy source's
    output logic              next_wr_valid,
    output logic   [OP_W-1:0] next_wr_addr,
    output logic   [OP_W-1:0] next_wr_data,
    output logic              bucket,           // read bucket for ops entering now

    // READ FREED
    input logic read_free_valid,
    input logic read_free_bucket,

    // FILL NOTICE
    input logic            fill_valid,
    input logic [OP_W-1:0] fill_id,
    input logic            fill_failed,
    input logic            fill_copy,

    // CHANNEL DONES
    input logic            done_valid,  // a done of this die's channel came in last cycle
    input logic [OP_W-1:0] done_id,
    input logic            done_failed,

    // MARK FREE
    input logic               mark_free_valid,  // the chunk has drained
    input logic [CHUNK_W-1:0] mark_free_chunk,

    // HEAD REFILL AND DROP
    input logic hold,  // a retry for this die is being accepted or inserted
    output logic [1:0] refill_req,
    output logic [1:0][OP_W-1:0] refill_addr,
    output logic [1:0] drop_req,
    output sm_drop_cause_e drop_cause,  // of a program dropped from the program queue
    output sm_op_t [1:0] pf_op,
    input logic [1:0] refill_issue,
    input logic [1:0] drop_issue,
    input logic refill_done,
    input logic refill_queue,
    input sm_op_t refill_op,
    input logic [OP_W-1:0] refill_next,
    input logic refill_fill_done,
    input logic refill_fill_failed,
    input logic refill_fill_copy,
    output logic read_pending,  // read queue head refill in flight

    // OFFER TO THE CHANNEL
    input  logic        block,          // retry insert this cycle
    output logic        offer_valid,
    output sm_op_t      offer_op,
    output sm_op_pair_t offer_pair,     // partner of a two-plane op
    output sm_op_t      offer_partner,  // the partner op, for its start report
    input  logic        take
);

  localparam int QR = 0;  // reads, retries and scans
  localparam int QP = 1;  // programs and erases
  localparam int COUNT_W = OP_W + 1;

  // program/erase slot: a prefetched op with its fill flags
  typedef struct packed {
    sm_op_t op;
    logic   fill_done;
    logic   fill_failed;
    logic   fill_copy;
  } slot_t;

  slot_t  [1:0]              qp_cur;
  slot_t  [1:0]              qp_next;
  logic   [1:0]              qp_valid_next;
  logic                      qp_load;
  slot_t                     qp_load_slot;

  // LIST AND HEAD STATE
  logic   [1:0][   OP_W-1:0] head_q;
  logic   [1:0][   OP_W-1:0] tail_q;
  logic   [1:0]              nonempty_q;
  logic   [1:0]              pf_valid_q;
  logic   [1:0]              pf_pending_q;
  logic   [1:0]              pending_more_q;  // the list kept ops behind the one in flight
  sm_op_t [1:0]              pf_op_q;
  logic                      pf_fill_done_q;
  logic                      pf_fill_failed_q;
  logic                      pf_fill_copy_q;  // the failed fill was a copy source's

  // SECOND PROGRAM/ERASE OP
  // The op behind the program/erase head is also prefetched, so that it can
  // go with the head as a two-plane pair.
  logic                      pf2_valid_q;
  sm_op_t                    pf2_op_q;
  logic                      pf2_fill_done_q;
  logic                      pf2_fill_failed_q;
  logic                      pf2_fill_copy_q;
  logic                      pair_match_q;  // pf2 is the head's ready partner, a cycle late
  logic                      reads_clear_q;  // no read of the die outstanding, a cycle late

  // BARRIER AND GUARD STATE
  logic   [1:0][COUNT_W-1:0] reads_q;  // reads entered and not yet freed, per bucket
  logic                      cur_q;  // bucket of reads entering now
  logic                      armed_q;  // head erase waits on the other bucket
  logic                      barrier_ok_q;  // older reads all freed, a cycle late
  logic   [3:0]              guard_q;  // reads taken while a program or erase was ready

  logic                      enq_queue;
  logic                      enq_read;
  logic                      enq_new;
  logic                      enq_insert;
  logic                      pe_ready;
  logic                      pe_due;
  logic                      scan_head;
  logic                      media_head;  // record or padding op, never cancelled
  logic                      choose_pe;
  logic   [3:0]              guard_limit;
  logic                      arm;
  logic   [1:0]              leave;
  logic                      leave_pair;
  logic   [1:0]              direct;  // new op goes straight to a prefetch slot

  // FAILED WORD LINE STATE
  // One mark per chunk whose later word lines must not be programmed, as
  // many as the chunks that can be open on a die. Programs of a chunk stay
  // in check order in this queue, so a mark is only compared at the head.
  localparam int MARKS = WINDOWS_PER_PU;
  localparam int MARK_IDX_W = (MARKS > 1) ? $clog2(MARKS) : 1;

  typedef struct packed {
    logic               valid;
    logic [CHUNK_W-1:0] chunk;
    logic [PAGE_W-1:0]  page;   // first page of the failed word line
    sm_drop_cause_e     cause;
  } fail_mark_t;

  fail_mark_t [MARKS-1:0] mark_q;
  logic [MARK_IDX_W-1:0] mark_next_q;  // mark replaced when no mark has the chunk
  // Slot 1 holds the second program of a pair.
  logic [1:0] prog_valid_q;  // a program is on the die, its done not yet in
  logic [1:0] prog_done_q;  // its done came in
  logic [1:0] prog_failed_q;  // and it failed
  logic [1:0][OP_W-1:0] prog_id_q;
  logic [1:0][CHUNK_W-1:0] prog_chunk_q;
  logic [PAGE_W-1:0] prog_page_q;
  logic drop_mark_q;  // a program dropped for its fill, its mark not yet set
  logic [CHUNK_W-1:0] drop_chunk_q;
  logic [PAGE_W-1:0] drop_page_q;
  logic drop_copy_q;
  logic program_ok_q;  // head program checked, below every mark
  logic beyond_q;  // head program checked, above a mark of its chunk
  sm_drop_cause_e beyond_cause_q;

  logic head_program;
  logic head_erase;
  logic [MARKS-1:0] mark_same;
  logic [MARKS-1:0] mark_clear;
  logic beyond_fail;
  sm_drop_cause_e beyond_cause;
  logic erase_block;
  logic erase_ok_q;  // head erase checked, no program failure marked on its chunk
  logic erase_drop_q;  // head erase checked, its chunk failed a program
  logic program_ready;
  logic [1:0] prog_match;
  logic [MARKS-1:0] mark_same2;
  logic mark_set;
  logic [CHUNK_W-1:0] mark_set_chunk;
  logic [PAGE_W-1:0] mark_set_page;
  logic mark_found;
  logic [MARK_IDX_W-1:0] mark_index;
  logic [PAGE_W-1:0] mark_write_page;
  sm_drop_cause_e mark_set_cause;
  sm_drop_cause_e mark_write_cause;

  assign enq_read = enq_op.kind inside {OPK_READ, OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD};
  assign enq_queue = enq_read ? 1'(QR) : 1'(QP);
  assign enq_new = enq_valid && !enq_retry;
  assign enq_insert = enq_valid && enq_retry;
  assign bucket = cur_q;
  assign pf_op = pf_op_q;
  assign read_pending = pf_pending_q[QR];

  // FAILED WORD LINE MARKS AT THE HEAD
  // A program above a marked word line of its chunk is dropped. A program at
  // or below it (written again after the chunk drained), an erase of the
  // chunk leaving for the die, or the chunk's drain end clears the mark. An
  // erase of a chunk marked by a program failure is dropped, because the
  // chunk is offline and must not be erased.
  assign head_program = pf_valid_q[QP] && (pf_op_q[QP].kind == OPK_PROGRAM);
  assign head_erase = pf_valid_q[QP] && (pf_op_q[QP].kind == OPK_ERASE);
  assign media_head = pf_valid_q[QP] && (pf_op_q[QP].dest == DEST_MEDIA);

  always_comb begin
    beyond_fail  = 1'b0;
    beyond_cause = DROP_NONE;
    erase_block  = 1'b0;
    for (int m = 0; m < MARKS; m++) begin
      mark_same[m] = mark_q[m].valid && (mark_q[m].chunk == pf_op_q[QP].chunk);
      mark_clear[m] = (mark_same[m] && ((head_erase && take && choose_pe)
                                        || (head_program && (pf_op_q[QP].page <= mark_q[m].page))))
                   || (mark_free_valid && mark_q[m].valid && (mark_q[m].chunk == mark_free_chunk));
      if (head_erase && mark_same[m] && (mark_q[m].cause == DROP_PROGRAM_FAIL)) begin
        erase_block = 1'b1;
      end
      if (head_program && mark_same[m] && (pf_op_q[QP].page > mark_q[m].page)) begin
        beyond_fail  = 1'b1;
        beyond_cause = mark_q[m].cause;
      end
    end
  end

  // OFFER
  // An erase is ready once the bucket of reads that entered before it has
  // drained. A program is ready once its data is complete in the buffer.
  // Both also wait until the die's previous program has reported, so a
  // program failure is marked before a later word line or an erase of that
  // chunk can start. The mark check of a
  // new head or after a new mark takes a cycle, to keep the compare off the
  // offer and drop paths.
  assign program_ready = pf_fill_done_q && !pf_fill_failed_q && program_ok_q;

  // A head that waits only for the previous program's report is due. Reads
  // taken while it is due count against the guard, because the die goes
  // idle a few cycles before that report reaches the queue.
  always_comb begin
    pe_due = 1'b0;
    if (pf_valid_q[QP] && (!cancel || media_head)) begin
      case (pf_op_q[QP].kind)
        OPK_PROGRAM: pe_due = program_ready;
        OPK_ERASE:   pe_due = armed_q && barrier_ok_q && erase_ok_q;
        default:     pe_due = 1'b1;
      endcase
    end
  end

  assign pe_ready = pe_due && (prog_valid_q == '0);

  assign guard_limit = (read_guard == '0) ? 4'd1 : read_guard;
  assign choose_pe = pe_ready && (!pf_valid_q[QR] || (guard_q >= guard_limit));
  // Scan probes keep running through a cancel, because the drain waits for
  // the rebuild to finish. Everything else at a head is dropped instead.
  assign scan_head   = pf_valid_q[QR]
                    && (pf_op_q[QR].kind inside {OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD});
  assign offer_valid = (choose_pe || pf_valid_q[QR]) && (!cancel || scan_head || (choose_pe && media_head)) && !block;

  // A pair is offered as its plane 0 op, with the plane 1 op as partner.
  always_comb begin
    offer_op         = choose_pe ? pf_op_q[QP] : pf_op_q[QR];
    offer_partner    = pf2_op_q;
    offer_pair.valid = choose_pe && pair_match_q;
    offer_pair.id    = pair_match_q ? pf2_op_q.id : '0;  // no unknown id beside a clear valid
    if (choose_pe && pair_match_q && pf_op_q[QP].chunk[0]) begin
      offer_op      = pf2_op_q;
      offer_partner = pf_op_q[QP];
      offer_pair.id = pf_op_q[QP].id;
    end
  end

  // REFILL AND DROP REQUESTS
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      refill_req[q]  = nonempty_q[q] && !pf_valid_q[q] && !pf_pending_q[q];
      refill_addr[q] = head_q[q];
    end
    refill_req[QP] = nonempty_q[QP] && !(pf_valid_q[QP] && pf2_valid_q) && !pf_pending_q[QP];
    if (hold || block) begin
      refill_req[QR] = 1'b0;
    end
    drop_req[QR] = pf_valid_q[QR] && cancel && !scan_head && !block;
    // A program leaves only after its fill notice, so its end never reaches
    // recover while fills of its word line are still on their way. It is
    // dropped only once the die's previous program has reported and its mark
    // check is fresh, so its cause is that of the lowest failed word line
    // below it, whatever the order of host data and program status.
    if (head_program) begin
      drop_req[QP] = pf_fill_done_q && ((cancel && !media_head) || pf_fill_failed_q || beyond_q)
                  && (program_ok_q || beyond_q) && !mark_set && (prog_valid_q == '0);
    end else if (head_erase) begin
      drop_req[QP] = ((cancel && !media_head) || erase_drop_q) && !mark_set && (prog_valid_q == '0);
    end else begin
      drop_req[QP] = pf_valid_q[QP] && cancel && !media_head && !mark_set;
    end
  end

  // DROP CAUSE
  // A mark of the chunk names the cause of its first failure. A program
  // whose own fill failed is a transfer error, and one dropped only for the
  // cancel has no cause.
  always_comb begin
    if (head_erase && erase_drop_q) begin
      drop_cause = DROP_PROGRAM_FAIL;
    end else if (head_program && beyond_q) begin
      drop_cause = beyond_cause_q;
    end else if (head_program && pf_fill_failed_q) begin
      drop_cause = pf_fill_copy_q ? DROP_COPY_SOURCE : DROP_TRANSFER;
    end else begin
      drop_cause = DROP_NONE;
    end
  end

  assign leave[QR]  = (take && !choose_pe) || drop_issue[QR];
  assign leave[QP]  = (take && choose_pe) || drop_issue[QP];
  assign leave_pair = take && choose_pe && pair_match_q;

  assign direct[QR] = !nonempty_q[QR] && !pf_valid_q[QR] && !pf_pending_q[QR];
  assign direct[QP] = !nonempty_q[QP] && !(pf_valid_q[QP] && pf2_valid_q) && !pf_pending_q[QP];

  // NEXT POINTER WRITES
  // An op joining a list links the old tail to it. A retry put ahead of the
  // prefetched head pushes that head back onto the front of the list.
  always_comb begin
    next_wr_valid = 1'b0;
    next_wr_addr  = tail_q[enq_queue];
    next_wr_data  = enq_op.id;
    if (enq_new && nonempty_q[enq_queue]) begin
      next_wr_valid = 1'b1;
    end else if (enq_insert && pf_valid_q[QR] && nonempty_q[QR]) begin
      next_wr_valid = 1'b1;
      next_wr_addr  = pf_op_q[QR].id;
      next_wr_data  = head_q[QR];
    end
  end

  // LISTS AND PREFETCHED HEADS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= '0;
      tail_q         <= '0;
      nonempty_q     <= '0;
      pf_valid_q     <= '0;
      pf_pending_q   <= '0;
      pending_more_q <= '0;
    end else begin
      pf_valid_q[QP] <= qp_valid_next[0];
      for (int q = 0; q < 2; q++) begin
        if (leave[q] && (q == QR)) begin
          pf_valid_q[q] <= 1'b0;
        end

        // head refill issued and returned
        if (refill_issue[q]) begin
          pf_pending_q[q]   <= 1'b1;
          pending_more_q[q] <= (head_q[q] != tail_q[q]);
          if (head_q[q] == tail_q[q]) begin
            nonempty_q[q] <= 1'b0;
          end
        end
        if (refill_done && (refill_queue == 1'(q))) begin
          if (q == QR) begin
            pf_valid_q[q] <= 1'b1;
          end
          pf_pending_q[q] <= 1'b0;
          if (pending_more_q[q]) begin
            head_q[q] <= refill_next;
          end
        end

        // new op: straight to the head when the queue is empty, else to the tail
        if (enq_new && (enq_queue == 1'(q))) begin
          if (direct[q]) begin
            if (q == QR) begin
              pf_valid_q[q] <= 1'b1;
            end
          end else if (nonempty_q[q]) begin
            tail_q[q] <= enq_op.id;
            if (refill_issue[q] && (head_q[q] == tail_q[q])) begin
              head_q[q]     <= enq_op.id;
              nonempty_q[q] <= 1'b1;
            end
          end else begin
            head_q[q]     <= enq_op.id;
            tail_q[q]     <= enq_op.id;
            nonempty_q[q] <= 1'b1;
          end
        end
      end

      // retry: the prefetched read goes back to the front of the list
      if (enq_insert) begin
        pf_valid_q[QR] <= 1'b1;
        if (pf_valid_q[QR]) begin
          head_q[QR]     <= pf_op_q[QR].id;
          nonempty_q[QR] <= 1'b1;
          if (!nonempty_q[QR]) begin
            tail_q[QR] <= pf_op_q[QR].id;
          end
        end
      end
    end
  end

  // Prefetched op contents. A fill notice for the program at the head sets
  // its flags here; one for an op being loaded comes with the load.
  always_ff @(posedge clk) begin
    if (refill_done && (refill_queue == 1'(QR))) begin
      pf_op_q[QR] <= refill_op;
    end
    if (enq_valid && (enq_queue == 1'(QR)) && direct[QR]) begin
      pf_op_q[QR] <= enq_op;
    end
    if (enq_insert) begin
      pf_op_q[QR] <= enq_op;
    end
  end

  // PROGRAM/ERASE SLOTS
  // Slot 0 is the head and slot 1 the op behind it. A head leaving alone
  // moves slot 1 up, and a pair empties both. A loaded op takes the first
  // slot still free after that, with fill flags from its lookup, while a
  // fill notice sets the flags of the slot its op ends up in.
  assign qp_load = (refill_done && (refill_queue == 1'(QP))) || (enq_new && (enq_queue == 1'(QP)) && direct[QP]);

  always_comb begin
    qp_cur[0] = '{
        op: pf_op_q[QP],
        fill_done: pf_fill_done_q,
        fill_failed: pf_fill_failed_q,
        fill_copy: pf_fill_copy_q
    };
    qp_cur[1] = '{
        op: pf2_op_q,
        fill_done: pf2_fill_done_q,
        fill_failed: pf2_fill_failed_q,
        fill_copy: pf2_fill_copy_q
    };
    for (int i = 0; i < 2; i++) begin
      if (fill_valid && (qp_cur[i].op.id == fill_id)) begin
        qp_cur[i].fill_done   = 1'b1;
        qp_cur[i].fill_failed = fill_failed;
        qp_cur[i].fill_copy   = fill_copy;
      end
    end

    if (refill_done && (refill_queue == 1'(QP))) begin
      qp_load_slot = '{
          op: refill_op,
          fill_done: refill_fill_done,
          fill_failed: refill_fill_failed,
          fill_copy: refill_fill_copy
      };
    end else begin
      qp_load_slot = '{
          op: enq_op,
          fill_done: enq_fill_done,
          fill_failed: enq_fill_failed,
          fill_copy: enq_fill_copy
      };
    end

    qp_next          = qp_cur;
    qp_valid_next[0] = pf_valid_q[QP];
    qp_valid_next[1] = pf2_valid_q;
    if (leave[QP]) begin
      qp_next[0]       = qp_cur[1];
      qp_valid_next[0] = pf2_valid_q && !leave_pair;
      qp_valid_next[1] = 1'b0;
    end
    if (qp_load) begin
      if (!qp_valid_next[0]) begin
        qp_next[0]       = qp_load_slot;
        qp_valid_next[0] = 1'b1;
      end else begin
        qp_next[1]       = qp_load_slot;
        qp_valid_next[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pf_op_q[QP] <= qp_next[0].op;
    pf2_op_q    <= qp_next[1].op;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf2_valid_q       <= 1'b0;
      pf_fill_done_q    <= 1'b0;
      pf_fill_failed_q  <= 1'b0;
      pf_fill_copy_q    <= 1'b0;
      pf2_fill_done_q   <= 1'b0;
      pf2_fill_failed_q <= 1'b0;
      pf2_fill_copy_q   <= 1'b0;
    end else begin
      pf2_valid_q       <= qp_valid_next[1];
      pf_fill_done_q    <= qp_next[0].fill_done;
      pf_fill_failed_q  <= qp_next[0].fill_failed;
      pf_fill_copy_q    <= qp_next[0].fill_copy;
      pf2_fill_done_q   <= qp_next[1].fill_done;
      pf2_fill_failed_q <= qp_next[1].fill_failed;
      pf2_fill_copy_q   <= qp_next[1].fill_copy;
    end
  end

  // PAIR MATCH
  // Slot 1 pairs with the head when it is the same kind on the other plane of
  // the same block, at the same word line for a program, and ready by itself.
  // Record and padding programs keep their own data source, so they go alone.
  // A second erase also needs every read of the die freed, since reads may
  // have entered between the two erases. The match is registered and cleared
  // for a cycle after the head changes or a mark is set, so it is never stale.
  logic pair_same;
  logic pair_ready;

  always_comb begin
    for (int m = 0; m < MARKS; m++) begin
      mark_same2[m] = mark_q[m].valid && (mark_q[m].chunk == pf2_op_q.chunk);
    end
    pair_same = (pf_op_q[QP].kind == pf2_op_q.kind)
             && (pf_op_q[QP].dest != DEST_MEDIA) && (pf2_op_q.dest != DEST_MEDIA)
             && (pf_op_q[QP].chunk[CHUNK_W-1:1] == pf2_op_q.chunk[CHUNK_W-1:1])
             && (pf_op_q[QP].chunk[0] != pf2_op_q.chunk[0])
             && ((pf2_op_q.kind == OPK_ERASE)
                 || ((pf2_op_q.kind == OPK_PROGRAM) && (pf_op_q[QP].page == pf2_op_q.page)));
    // An erase of a chunk with a failed word line mark is never paired, so
    // that it meets the mark at the head.
    case (pf2_op_q.kind)
      OPK_PROGRAM: pair_ready = pf2_fill_done_q && !pf2_fill_failed_q && (mark_same2 == '0);
      OPK_ERASE:   pair_ready = reads_clear_q && (mark_same2 == '0) && (mark_same == '0);
      default:     pair_ready = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_match_q  <= 1'b0;
      reads_clear_q <= 1'b0;
    end else begin
      pair_match_q  <= pf_valid_q[QP] && pf2_valid_q && pair_same && pair_ready
                    && !leave[QP] && !mark_set && !cancel;
      reads_clear_q <= (reads_q[0] == '0) && (reads_q[1] == '0);
    end
  end

  // ERASE BARRIER
  // Reads are counted in one of two buckets. An erase reaching the head
  // switches new reads to the other bucket once that one is empty, then
  // waits until the bucket of older reads drains. No read ever waits on it.
  assign arm = pf_valid_q[QP] && (pf_op_q[QP].kind == OPK_ERASE) && !armed_q
            && (reads_q[!cur_q] == '0) && !drop_issue[QP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q      <= '0;
      cur_q        <= 1'b0;
      armed_q      <= 1'b0;
      barrier_ok_q <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        reads_q[b] <= reads_q[b]
                    + COUNT_W'(enq_new && enq_read && (cur_q == 1'(b)))
                    - COUNT_W'(read_free_valid && (read_free_bucket == 1'(b)));
      end
      if (arm) begin
        cur_q   <= !cur_q;
        armed_q <= 1'b1;
      end else if (leave[QP]) begin
        armed_q <= 1'b0;
      end
      // registered off the offer path; lagging a cycle only delays the erase
      barrier_ok_q <= armed_q && (reads_q[!cur_q] == '0);
    end
  end

  // PROGRAM ON THE DIE
  // The done is matched a cycle after it came in, to keep the compare off
  // the drop path. Until then no other program of the die can start.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      prog_match[i] = prog_valid_q[i] && done_valid && (done_id == prog_id_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_valid_q  <= '0;
      prog_done_q   <= '0;
      prog_failed_q <= '0;
    end else begin
      prog_done_q   <= prog_match;
      prog_failed_q <= prog_match & {2{done_failed}};
      if (take && choose_pe && head_program) begin
        prog_valid_q <= {leave_pair, 1'b1};
      end else begin
        prog_valid_q <= prog_valid_q & ~prog_done_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && choose_pe && head_program) begin
      prog_id_q[0]    <= pf_op_q[QP].id;
      prog_chunk_q[0] <= pf_op_q[QP].chunk;
      prog_id_q[1]    <= pf2_op_q.id;
      prog_chunk_q[1] <= pf2_op_q.chunk;
      prog_page_q     <= pf_op_q[QP].page;
    end
  end

  // PROGRAM DROPPED FOR ITS FILL
  // Its mark is set from a register. It waits one more cycle when a program
  // failure is marked at the same time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_mark_q <= 1'b0;
    end else if (drop_issue[QP] && head_program && pf_fill_failed_q) begin
      drop_mark_q <= 1'b1;
    end else if (prog_failed_q == '0) begin
      drop_mark_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_issue[QP] && head_program && pf_fill_failed_q) begin
      drop_chunk_q <= pf_op_q[QP].chunk;
      drop_page_q  <= pf_op_q[QP].page;
      drop_copy_q  <= pf_fill_copy_q;
    end
  end

  // MARK UPDATES
  // A mark is set by a program failure on the die or by a program dropped
  // for its own failed fill, one a cycle. A chunk's mark only moves down, and
  // a head program is checked again after every new mark.
  // The two dones of a pair come in on different cycles, so at most one
  // program failure is marked at a time.
  assign mark_set = (prog_failed_q != '0) || drop_mark_q;
  assign mark_set_page = (prog_failed_q != '0) ? prog_page_q : drop_page_q;
  assign mark_set_cause = (prog_failed_q != '0) ? DROP_PROGRAM_FAIL
                        : (drop_copy_q ? DROP_COPY_SOURCE : DROP_TRANSFER);

  always_comb begin
    mark_set_chunk = drop_chunk_q;
    if (prog_failed_q[1]) begin
      mark_set_chunk = prog_chunk_q[1];
    end
    if (prog_failed_q[0]) begin
      mark_set_chunk = prog_chunk_q[0];
    end
  end

  always_comb begin
    mark_found = 1'b0;
    mark_index = mark_next_q;
    for (int m = MARKS - 1; m >= 0; m--) begin
      if (mark_q[m].valid && (mark_q[m].chunk == mark_set_chunk)) begin
        mark_found = 1'b1;
        mark_index = MARK_IDX_W'(m);
      end
    end
    mark_write_page  = mark_set_page;
    mark_write_cause = mark_set_cause;
    if (mark_found && (mark_q[mark_index].page < mark_set_page)) begin
      mark_write_page  = mark_q[mark_index].page;
      mark_write_cause = mark_q[mark_index].cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q         <= '0;
      mark_next_q    <= '0;
      program_ok_q   <= 1'b0;
      beyond_q       <= 1'b0;
      beyond_cause_q <= DROP_NONE;
      erase_ok_q     <= 1'b0;
      erase_drop_q   <= 1'b0;
    end else begin
      // cleared for a cycle when slot 1 moves up, as for a new head
      erase_ok_q     <= head_erase && !erase_block && !mark_set && !leave[QP];
      erase_drop_q   <= head_erase && erase_block && !mark_set && !leave[QP];
      program_ok_q   <= head_program && !beyond_fail && !mark_set && !leave[QP];
      beyond_q       <= head_program && beyond_fail && !mark_set && !leave[QP];
      beyond_cause_q <= beyond_cause;
      for (int m = 0; m < MARKS; m++) begin
        if (mark_clear[m]) begin
          mark_q[m].valid <= 1'b0;
        end
      end
      if (mark_set) begin
        mark_q[mark_index] <= '{
            valid: 1'b1,
            chunk: mark_set_chunk,
            page: mark_write_page,
            cause: mark_write_cause
        };
        if (!mark_found) begin
          mark_next_q <= (mark_next_q == MARK_IDX_W'(MARKS - 1)) ? '0 : mark_next_q + 1'b1;
        end
      end
    end
  end

  // READ GUARD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (take) begin
      if (choose_pe) begin
        guard_q <= '0;
      end else if (pe_due && (guard_q != 4'hF)) begin
        guard_q <= guard_q + 1'b1;
      end
    end
  end

endmodule
