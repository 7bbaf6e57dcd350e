// Die operation records: codeword accounting, read retries and the outcome of each event.
module sm_recover_op
  import sm_pkg::*;
  import sm_recover_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               cancel,
    input logic [RETRY_W-1:0] retry_levels,

    // SM_SCHED AND SM_BCH
    input  logic          start_valid,
    input  sm_op_t        start,
    output logic          start_ready,
    input  logic          end_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_op_end_t    op_end,       // plane_fail matters once programs pair planes
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          end_ready,
    input  logic          cw_valid,
    input  sm_cw_status_t cw,
    output logic          cw_ready,

    // OUTPUT STAGE
    output logic           record_valid,   // an event in the record stage
    output logic           outcome_valid,
    output sm_op_outcome_t outcome,
    input  logic           queue_room,     // the output queues can take every event in flight

    output logic busy,
    output logic cw_orphan  // for the checker
);

  localparam int CW_IDX_W = $clog2(CW_SLOTS);
  localparam int WL_RECIP = 171;  // floor(p * 171 / 512) = p / 3 for p = 3w
  localparam int WL_RECIP_SHIFT = 9;
  localparam logic [RETRY_W-1:0] RETRY_TOP = '1;

  typedef enum logic [1:0] {
    EV_START,
    EV_END,
    EV_CW
  } event_kind_e;

  // Codeword k of the entry with entry % 4 == e sits at index 4e + k, which
  // is unique among the at most four consecutive entries of an op.
  typedef struct packed {
    logic                started;  // taken by a channel
    logic                ended;    // end of the current read pass seen
    logic                cut;      // the pass ended without pass status after its data began
    logic [CW_CNT_W-1:0] seen;     // codeword statuses of the current pass
    logic [CW_SLOTS-1:0] settled;  // delivered, or failed for good
    logic [CW_SLOTS-1:0] bad;      // failed for good
    sm_scan_result_e     scan;
    sm_op_t              op;
  } op_rec_t;

  // INPUT SELECT
  // A start goes first, so a codeword or end never passes the start of its op.
  logic            init_active_q;
  logic [OP_W-1:0] init_op_q;
  logic            room;
  logic            take_start;
  logic            take_end;
  logic            take_cw;
  logic            turn_cw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_op_q     <= '0;
      turn_cw_q     <= 1'b0;
    end else begin
      if (init_active_q) begin
        init_op_q <= init_op_q + 1'b1;
        if (init_op_q == OP_W'(NUM_OPS - 1)) begin
          init_active_q <= 1'b0;
        end
      end
      if (take_end || take_cw) begin
        turn_cw_q <= take_end;
      end
    end
  end

  assign take_start  = room && start_valid;
  assign take_end    = room && !start_valid && end_valid && (!cw_valid || !turn_cw_q);
  assign take_cw     = room && !start_valid && cw_valid && (!end_valid || turn_cw_q);
  assign start_ready = take_start;
  assign end_ready   = take_end;
  assign cw_ready    = take_cw;

  logic                   issue_valid;
  event_kind_e            issue_kind;
  logic        [OP_W-1:0] issue_id;

  assign issue_valid = take_start || take_end || take_cw;
  assign issue_kind  = take_start ? EV_START : (take_end ? EV_END : EV_CW);
  assign issue_id    = take_start ? start.id : (take_end ? op_end.op.id : cw.meta.op);

  // STAGE 1: RECORD READ-MODIFY-WRITE
  logic                      modify_valid_q;
  event_kind_e               modify_kind_q;
  logic           [OP_W-1:0] modify_id_q;
  sm_op_t                    modify_op_q;  // start or end
  sm_op_status_e             modify_status_q;
  logic                      modify_marker_q;
  logic                      modify_programmed_q;
  sm_drop_cause_e            modify_cause_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_cw_status_t             modify_cw_q;  // the corrected bit count is not kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      modify_forward_q;
  op_rec_t                   written_q;
  op_rec_t                   ram_rec;
  op_rec_t                   rec;
  op_rec_t                   new_rec;
  logic                      write_en;

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH($bits(op_rec_t))
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (issue_valid),
      .rd_addr(issue_id),
      .rd_data(ram_rec),
      .wr_en  (init_active_q || write_en),
      .wr_addr(init_active_q ? init_op_q : modify_id_q),
      .wr_data(init_active_q ? '0 : new_rec)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid_q   <= 1'b0;
      modify_forward_q <= 1'b0;
    end else begin
      modify_valid_q   <= issue_valid;
      modify_forward_q <= issue_valid && write_en && (issue_id == modify_id_q);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      modify_kind_q       <= issue_kind;
      modify_id_q         <= issue_id;
      modify_op_q         <= take_start ? start : op_end.op;
      modify_status_q     <= op_end.status;
      modify_marker_q     <= op_end.marker_set;
      modify_programmed_q <= op_end.programmed;
      modify_cause_q      <= op_end.cause;
      modify_cw_q         <= cw;
    end
    if (write_en) begin
      written_q <= new_rec;
    end
  end

  assign rec      = modify_forward_q ? written_q : ram_rec;
  assign write_en = modify_valid_q;

  // codeword outcome
  logic    [CW_IDX_W-1:0] cw_index;
  logic    [         1:0] cw_entry_offset;
  logic                   cw_was_settled;
  logic                   cw_bad;
  logic                   cw_final_fail;
  logic                   cw_retry_allowed;
  logic    [CW_CNT_W-1:0] seen_next;
  logic    [CW_CNT_W-1:0] expected;
  op_rec_t                pass_rec;  // record with this event applied, before the pass check
  sm_op_t                 pass_op;

  assign cw_index = {modify_cw_q.meta.entry[1:0], modify_cw_q.meta.cw};
  assign cw_entry_offset = modify_cw_q.meta.entry[1:0] - rec.op.entry[1:0];
  assign cw_was_settled = rec.settled[cw_index];
  assign cw_retry_allowed = (modify_cw_q.meta.retry < retry_levels) && (modify_cw_q.meta.retry != RETRY_TOP)
                         && !modify_cw_q.meta.erased;
  // sm_dma drops the data of an erased codeword, so it fails here like an
  // uncorrectable one, and never goes round the retry ladder.
  assign cw_bad = modify_cw_q.uncorrectable || modify_cw_q.meta.erased;
  assign cw_final_fail = cw_bad && !cw_retry_allowed;
  assign seen_next = rec.seen + 1'b1;
  assign pass_op = (modify_kind_q == EV_CW) ? rec.op : modify_op_q;
  assign expected         = (pass_op.kind == OPK_SCAN_DECODE) ? CW_CNT_W'(1)
                                                              : CW_CNT_W'({pass_op.nsectors, 2'b00});

  // entries and codewords the op covers
  logic [SECTORS_PER_PAGE-1:0] entry_present;
  logic [        CW_SLOTS-1:0] cw_present;

  always_comb begin
    for (int e = 0; e < SECTORS_PER_PAGE; e++) begin
      entry_present[e] = ({1'b0, 2'(e) - pass_op.entry[1:0]} < pass_op.nsectors);
      cw_present[CW_PER_SECTOR*e+:CW_PER_SECTOR] = {CW_PER_SECTOR{entry_present[e]}};
    end
  end

  // decisions
  logic                                        pass_done;
  logic                                        needs_retry;
  logic                                        do_free;
  logic                                        free_later;
  logic                                        do_retry;
  logic                                        do_requeue;
  sm_tag_action_e                              tag_action;
  logic            [                TAG_W-1:0] fixed_tag;
  logic            [              ENTRY_W-1:0] fixed_entry;
  logic signed     [              DELTA_W-1:0] fixed_units;
  logic            [               MASK_W-1:0] fixed_mask;
  logic            [             STATUS_W-1:0] fixed_status;
  logic                                        chunk_valid;
  sm_chunk_event_e                             chunk_kind;
  sm_scan_result_e                             chunk_scan;
  logic                                        wbuf_valid;
  sm_wbuf_event_e                              wbuf_kind;
  logic            [                 WL_W-1:0] op_wl;
  logic            [PAGE_W+WL_RECIP_SHIFT-1:0] page_product;
  logic            [               MASK_W-1:0] sectors_mask;
  logic            [             STATUS_W-1:0] dropped_status;
  logic            [             STATUS_W-1:0] drop_status;
  logic                                        die_timeout;

  assign page_product   = (PAGE_W + WL_RECIP_SHIFT)'(pass_op.page) * (PAGE_W + WL_RECIP_SHIFT)'(WL_RECIP);
  assign op_wl = WL_W'(page_product >> WL_RECIP_SHIFT);
  assign sectors_mask = MASK_W'((1 << pass_op.nsectors) - 1);
  assign needs_retry = ((cw_present & ~pass_rec.settled) != '0);
  assign dropped_status = cancel ? ST_ABORT_SQ_DELETED : ST_UNRECOVERED_READ;
  assign die_timeout = (modify_kind_q == EV_END) && rec.started && (modify_status_q == OPST_TIMEOUT);

  // A dropped word line reports the first failure of its chunk. One with no
  // cause failed its own fill, unless the controller is disabling.
  always_comb begin
    case (modify_cause_q)
      DROP_PROGRAM_FAIL: drop_status = ST_WRITE_FAULT;
      DROP_TRANSFER:     drop_status = ST_DATA_XFER_ERROR;
      DROP_COPY_SOURCE:  drop_status = cancel ? ST_ABORT_SQ_DELETED : ST_COPY_SOURCE_FAILED;
      default:           drop_status = cancel ? ST_ABORT_SQ_DELETED : ST_DATA_XFER_ERROR;
    endcase
  end

  always_comb begin
    pass_rec     = rec;
    pass_done    = 1'b0;
    do_free      = 1'b0;
    free_later   = 1'b0;
    do_retry     = 1'b0;
    do_requeue   = 1'b0;
    tag_action   = TAG_NONE;
    fixed_tag    = pass_op.tag;
    fixed_entry  = pass_op.entry;
    fixed_units  = '0;
    fixed_mask   = '0;
    fixed_status = ST_SUCCESS;
    chunk_valid  = 1'b0;
    chunk_kind   = CEV_SCAN_RESULT;
    chunk_scan   = rec.scan;
    wbuf_valid   = 1'b0;
    wbuf_kind    = WEV_PROGRAM_PASS;

    case (modify_kind_q)
      // A first start opens the record. The start of a retry pass keeps
      // what earlier passes delivered.
      EV_START: begin
        if (!rec.started) begin
          pass_rec = '0;
        end
        pass_rec.started = 1'b1;
        pass_rec.ended   = 1'b0;
        pass_rec.seen    = '0;
        pass_rec.op      = modify_op_q;
        if ((modify_op_q.kind == OPK_ERASE) && modify_op_q.win_valid) begin
          wbuf_valid = 1'b1;
          wbuf_kind  = WEV_ERASE_START;
        end
      end

      // A codeword of an op that is not open is dropped, so it cannot write
      // a record that was freed or given to another op. Its entry is flagged
      // relative to the op's first entry, so the update can be merged with
      // what the end of its pass adds.
      EV_CW: begin
        fixed_tag = modify_cw_q.meta.tag;
        if (rec.started) begin
          pass_rec.seen = seen_next;
          if (modify_cw_q.meta.dest == DEST_SCAN) begin
            pass_rec.scan = modify_cw_q.meta.erased ? SCAN_ERASED
                          : (modify_cw_q.uncorrectable ? SCAN_UNREADABLE : SCAN_GOOD);
          end else if (cw_was_settled) begin
            // Settled on an earlier pass and counted back in at the retry. A
            // repeat that decodes is reported by sm_dma, one that fails costs
            // its unit here and flags nothing new.
            if (cw_bad) begin
              tag_action  = TAG_FIXED;
              fixed_units = DELTA_W'(1);
            end
          end else if (!cw_bad) begin
            pass_rec.settled[cw_index] = 1'b1;
          end else if (cw_final_fail) begin
            pass_rec.settled[cw_index] = 1'b1;
            pass_rec.bad[cw_index] = 1'b1;
            tag_action = TAG_FIXED;
            fixed_units = DELTA_W'(1);
            fixed_mask = MASK_W'(1) << cw_entry_offset;
            fixed_status = ST_UNRECOVERED_READ;
          end
          pass_done = rec.ended && (seen_next == expected);
        end
      end

      default: begin
        pass_rec.ended = 1'b1;
        pass_rec.op    = modify_op_q;
        case (modify_op_q.kind)
          OPK_READ: begin
            if (!rec.started) begin
              do_free      = 1'b1;
              tag_action   = TAG_FIXED;
              fixed_units  = DELTA_W'({modify_op_q.nsectors, 2'b00});
              fixed_mask   = sectors_mask;
              fixed_status = dropped_status;
            end else if (modify_status_q == OPST_PASS) begin
              pass_done = (rec.seen == expected);
            end else if (modify_programmed_q) begin
              // The die timed out after the transfer, while a retry set its
              // read offset back, so this pass's codewords are still on
              // their way and are counted as they arrive.
              pass_rec.cut = 1'b1;
              pass_done    = (rec.seen == expected);
            end else begin
              do_free    = 1'b1;
              tag_action = TAG_OWED;
            end
          end

          OPK_PROGRAM: begin
            do_free     = 1'b1;
            free_later  = 1'b1;
            tag_action  = TAG_FIXED;
            fixed_units = DELTA_W'(SECTORS_PER_WL * CW_PER_SECTOR);
            chunk_valid = 1'b1;
            wbuf_valid  = 1'b1;
            if (modify_status_q == OPST_PASS) begin
              chunk_kind = CEV_PROGRAM_PASS;
              wbuf_kind  = WEV_PROGRAM_PASS;
            end else if (rec.started) begin
              fixed_mask   = '1;
              fixed_status = ST_WRITE_FAULT;
              chunk_kind   = CEV_PROGRAM_FAIL;
              wbuf_kind    = WEV_PROGRAM_FAIL;
            end else begin
              // dropped before the die
              fixed_mask   = '1;
              fixed_status = drop_status;
              chunk_kind   = CEV_RP_RETURN;
              wbuf_kind    = WEV_RESERVE_CANCEL;
            end
          end

          OPK_ERASE: begin
            do_free     = 1'b1;
            tag_action  = TAG_FIXED;
            fixed_units = DELTA_W'(CW_PER_SECTOR);
            if (modify_status_q == OPST_PASS) begin
              chunk_valid = 1'b1;
              chunk_kind  = CEV_ERASE_PASS;
            end else if (rec.started) begin
              chunk_valid  = 1'b1;
              chunk_kind   = CEV_ERASE_FAIL;
              fixed_mask   = MASK_W'(1);
              fixed_status = ST_WRITE_FAULT;
            end else begin
              // Dropped before it reached the die, the chunk is left as it
              // was. A chunk that failed a program is offline and refuses
              // the reset as a reset of an offline chunk.
              chunk_valid = 1'b1;
              chunk_kind = CEV_RESET_CANCEL;
              fixed_mask = MASK_W'(1);
              fixed_status = (modify_cause_q == DROP_PROGRAM_FAIL) ? ST_INVALID_RESET
                           : (cancel ? ST_ABORT_SQ_DELETED : ST_WRITE_FAULT);
            end
          end

          // A probe that never reached the die read nothing, so it goes back
          // to the head of its die's read queue unchanged and the chunk keeps
          // its scan state. A probe that reached the die but did not end with
          // pass status never reads as erased.
          OPK_SCAN_DECODE: begin
            if (!rec.started) begin
              do_requeue = 1'b1;
            end else if (modify_status_q == OPST_PASS) begin
              pass_done = (rec.seen == expected);
            end else begin
              do_free     = 1'b1;
              chunk_valid = 1'b1;
              chunk_scan  = SCAN_UNREADABLE;
            end
          end

          default: begin
            // marker and page probes answer from the end event alone
            if (!rec.started) begin
              do_requeue = 1'b1;
            end else begin
              do_free     = 1'b1;
              chunk_valid = 1'b1;
              if (modify_status_q != OPST_PASS) begin
                chunk_scan = SCAN_UNREADABLE;
              end else if ((modify_op_q.kind == OPK_SCAN_MARKER) && modify_marker_q) begin
                chunk_scan = SCAN_MARKER_SET;
              end else begin
                chunk_scan = modify_programmed_q ? SCAN_PROGRAMMED : SCAN_ERASED;
              end
            end
          end
        endcase
      end
    endcase

    // A finished pass either frees the op or reads it again one level up.
    if (pass_done) begin
      if (pass_op.kind == OPK_SCAN_DECODE) begin
        do_free     = 1'b1;
        chunk_valid = 1'b1;
        chunk_scan  = pass_rec.scan;
      end else if (pass_rec.cut) begin
        do_free    = 1'b1;
        tag_action = TAG_UNSETTLED;
      end else if (needs_retry) begin
        do_retry       = 1'b1;
        tag_action     = TAG_ADD_BACK;
        pass_rec.ended = 1'b0;
        pass_rec.seen  = '0;
      end else begin
        do_free = 1'b1;
      end
    end
  end

  assign new_rec = do_free ? '0 : pass_rec;

  // Copy sources freed without every codeword good cancel their
  // destinations' fills once the codewords that did decode have landed.
  logic [        CW_SLOTS-1:0]      copy_good;
  logic [SECTORS_PER_PAGE-1:0]      copy_failed;
  logic                             copy_read;
  logic [SECTORS_PER_PAGE-1:0][1:0] copy_position;

  assign copy_read = do_free && (pass_op.kind == OPK_READ) && (pass_op.dest == DEST_COPY);

  always_comb begin
    for (int s = 0; s < SECTORS_PER_PAGE; s++) begin
      copy_position[s] = pass_op.entry[1:0] + 2'(s);
      copy_good[CW_PER_SECTOR*s+:CW_PER_SECTOR] = pass_rec.settled[CW_PER_SECTOR*copy_position[s]+:CW_PER_SECTOR]
                                                & ~pass_rec.bad[CW_PER_SECTOR*copy_position[s]+:CW_PER_SECTOR];
      copy_failed[s] = copy_read && (3'(s) < pass_op.nsectors)
                    && (copy_good[CW_PER_SECTOR*s+:CW_PER_SECTOR] != '1);
    end
  end

  // entries with codewords still open after this event
  logic [SECTORS_PER_PAGE-1:0] open_entry;

  always_comb begin
    for (int e = 0; e < SECTORS_PER_PAGE; e++) begin
      open_entry[e] = entry_present[e] && !(&pass_rec.settled[CW_PER_SECTOR*e+:CW_PER_SECTOR]);
    end
  end

  // STAGE 2: OUTCOME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_valid <= 1'b0;
    end else begin
      outcome_valid <= modify_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid_q) begin
      outcome <= '{
          id: modify_id_q,
          op: pass_op,
          tag_action: tag_action,
          tag: fixed_tag,
          entry: fixed_entry,
          completed: fixed_units,
          mask: fixed_mask,
          status: fixed_status,
          settled: pass_rec.settled & cw_present,
          open: cw_present & ~pass_rec.settled,
          open_entry: open_entry,
          chunk_valid: chunk_valid,
          chunk_ev: '{
              kind: chunk_kind,
              chunk: {pass_op.die, pass_op.chunk},
              wl: op_wl,
              scan: chunk_scan
          },
          wbuf_valid: wbuf_valid,
          wbuf_ev: '{
              kind: wbuf_kind,
              op: modify_id_q,
              window: pass_op.window,
              chunk: {pass_op.die, pass_op.chunk}
          },
          free: do_free,
          free_later: free_later,
          retry: do_retry,
          requeue: do_requeue,
          die_timeout: die_timeout,
          copy_failed: copy_failed,
          copy_good: copy_good
      };
    end
  end

  assign record_valid = modify_valid_q;
  assign room = !init_active_q && queue_room;
  assign cw_orphan = modify_valid_q && (modify_kind_q == EV_CW) && !rec.started;
  assign busy = init_active_q || modify_valid_q || outcome_valid;

endmodule
