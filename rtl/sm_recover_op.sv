// Die operation outcomes: codeword accounting, read retries and the events they cause.
module sm_recover_op
  import sm_pkg::*;
#(
    localparam int DELTA_W = 7,
    localparam int MASK_W  = SECTORS_PER_WL
) (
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
    output logic op_done_stray,  // for the checker
    output logic cw_orphan       // for the checker
);

  localparam int CW_SLOTS = SECTORS_PER_PAGE * CW_PER_SECTOR;  // codewords of one read op
  localparam int CW_IDX_W = $clog2(CW_SLOTS);
  localparam int CW_CNT_W = $clog2(CW_SLOTS + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int HELD_DEPTH = 8;  // program ops whose free waits on sm_wbuf
  localparam int HELD_CNT_W = $clog2(HELD_DEPTH + 1);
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

  typedef enum logic [2:0] {
    TAG_NONE,
    TAG_FIXED,     // units, mask and status as given
    TAG_ADD_BACK,  // delivered codewords come again on a retry
    TAG_OWED,      // a started read ended before its data came
    TAG_UNSETTLED  // a cut pass has delivered what it could
  } tag_action_e;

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
  tag_action_e                                 tag_action;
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
      DROP_COPY_SOURCE:  drop_status = ST_COPY_SOURCE_FAILED;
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

  // A copy source read alone, freed without every codeword good, cancels its
  // destination's fill once the codewords that did decode have landed.
  logic [CW_PER_SECTOR-1:0] copy_good;
  logic                     copy_failed;

  assign copy_good   = pass_rec.settled[CW_PER_SECTOR*pass_op.entry[1:0]+:CW_PER_SECTOR]
                     & ~pass_rec.bad[CW_PER_SECTOR*pass_op.entry[1:0]+:CW_PER_SECTOR];
  assign copy_failed = do_free && (pass_op.kind == OPK_READ) && (pass_op.dest == DEST_COPY) && (copy_good != '1);

  // STAGE 2: OUTPUTS
  logic                                   out_valid_q;
  logic            [            OP_W-1:0] out_id_q;
  sm_op_t                                 out_op_q;
  tag_action_e                            out_tag_action_q;
  logic            [           TAG_W-1:0] out_tag_q;
  logic            [         ENTRY_W-1:0] out_entry_q;
  logic signed     [         DELTA_W-1:0] out_units_q;
  logic            [          MASK_W-1:0] out_mask_q;
  logic            [        STATUS_W-1:0] out_status_q;
  logic            [        CW_SLOTS-1:0] out_settled_q;
  logic            [        CW_SLOTS-1:0] out_open_q;  // present codewords not settled
  logic            [SECTORS_PER_PAGE-1:0] out_open_entry_q;
  logic                                   out_chunk_q;
  sm_chunk_event_t                        out_chunk_ev_q;
  logic                                   out_wbuf_q;
  sm_wbuf_event_t                         out_wbuf_ev_q;
  logic                                   out_free_q;
  logic                                   out_free_later_q;
  logic                                   out_retry_q;
  logic                                   out_requeue_q;
  logic                                   out_offline_q;
  logic                                   out_copy_failed_q;
  logic            [   CW_PER_SECTOR-1:0] out_copy_good_q;

  logic            [SECTORS_PER_PAGE-1:0] open_entry;

  always_comb begin
    for (int e = 0; e < SECTORS_PER_PAGE; e++) begin
      open_entry[e] = entry_present[e] && !(&pass_rec.settled[CW_PER_SECTOR*e+:CW_PER_SECTOR]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= modify_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid_q) begin
      out_id_q <= modify_id_q;
      out_op_q <= pass_op;
      out_tag_action_q <= tag_action;
      out_tag_q <= fixed_tag;
      out_entry_q <= fixed_entry;
      out_units_q <= fixed_units;
      out_mask_q <= fixed_mask;
      out_status_q <= fixed_status;
      out_settled_q <= pass_rec.settled & cw_present;
      out_open_q <= cw_present & ~pass_rec.settled;
      out_open_entry_q <= open_entry;
      out_chunk_q <= chunk_valid;
      out_chunk_ev_q <= '{
          kind: chunk_kind,
          chunk: {pass_op.die, pass_op.chunk},
          wl: op_wl,
          scan: chunk_scan
      };
      out_wbuf_q <= wbuf_valid;
      out_wbuf_ev_q <= '{kind: wbuf_kind, op: modify_id_q, window: pass_op.window};
      out_free_q <= do_free;
      out_free_later_q <= free_later;
      out_retry_q <= do_retry;
      out_requeue_q <= do_requeue;
      out_offline_q <= die_timeout;
      out_copy_failed_q <= copy_failed;
      out_copy_good_q <= copy_good;
    end
  end

  // unit counts and entry masks that need the codeword masks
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
      settled_count += CW_CNT_W'(out_settled_q[i]);
      open_count += CW_CNT_W'(out_open_q[i]);
    end
    open_mask = '0;
    for (int j = 0; j < SECTORS_PER_PAGE; j++) begin
      open_mask[j] = out_open_entry_q[out_op_q.entry[1:0]+2'(j)] && (3'(j) < out_op_q.nsectors);
    end
  end

  always_comb begin
    out_units  = out_units_q;
    out_mask   = out_mask_q;
    out_status = out_status_q;
    case (out_tag_action_q)
      TAG_ADD_BACK: out_units = out_units_q - DELTA_W'(settled_count);
      // Codewords settled on earlier passes were counted back in at the
      // retry and will not come again.
      TAG_OWED: begin
        out_units  = DELTA_W'(open_count) + DELTA_W'(settled_count);
        out_mask   = open_mask;
        out_status = ST_UNRECOVERED_READ;
      end
      TAG_UNSETTLED: begin
        out_units  = out_units_q + DELTA_W'(open_count);
        out_mask   = out_mask_q | open_mask;
        out_status = ST_UNRECOVERED_READ;
      end
      default: ;
    endcase
  end

  assign out_tag_valid = out_valid_q && (out_tag_action_q != TAG_NONE) && ((out_units != '0) || (out_mask != '0));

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
          tag: out_tag_q,
          entry: out_entry_q,
          completed: out_units,
          mask: out_mask,
          status: out_status
      };
  assign retry_in = '{
          id: out_op_q.id,
          kind: out_op_q.kind,
          die: out_op_q.die,
          chunk: out_op_q.chunk,
          page: out_op_q.page,
          sector: out_op_q.sector,
          nsectors: out_op_q.nsectors,
          tag: out_op_q.tag,
          entry: out_op_q.entry,
          dest: out_op_q.dest,
          retry: out_requeue_q ? out_op_q.retry : out_op_q.retry + 1'b1,
          win_valid: out_op_q.win_valid,
          window: out_op_q.window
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
      .in_valid (out_valid_q && out_chunk_q),
      .in_ready (out_in_ready[1]),
      .in_data  (out_chunk_ev_q),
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
      .in_valid (out_valid_q && out_wbuf_q),
      .in_ready (out_in_ready[2]),
      .in_data  (out_wbuf_ev_q),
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
      .in_valid (out_valid_q && out_free_q && !out_free_later_q),
      .in_ready (out_in_ready[3]),
      .in_data  (out_id_q),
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
      held_owed_q <= held_owed_q + HELD_CNT_W'(out_valid_q && out_free_later_q) - HELD_CNT_W'(held_free_pop);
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

  assign cw_orphan = modify_valid_q && (modify_kind_q == EV_CW) && !rec.started;

  sm_fifo #(
      .WIDTH($bits(sm_op_t)),
      .DEPTH(OUT_DEPTH)
  ) u_retry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid_q && (out_retry_q || out_requeue_q)),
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

  assign offline_push = out_valid_q && out_offline_q && !offline_sent_q[out_op_q.die];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_sent_q <= '0;
    end else if (offline_push) begin
      offline_sent_q[out_op_q.die] <= 1'b1;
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
      .in_data  (out_op_q.die),
      .out_valid(offline_valid),
      .out_ready(offline_ready),
      .out_data (offline_die),
      .count    (offline_count)
  );

  sm_copy_fail_t copy_in;

  assign copy_in = '{tag: out_op_q.tag, entry: out_op_q.entry, good: out_copy_good_q};

  sm_fifo #(
      .WIDTH($bits(sm_copy_fail_t)),
      .DEPTH(OUT_DEPTH)
  ) u_copy_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid_q && out_copy_failed_q),
      .in_ready (out_in_ready[6]),
      .in_data  (copy_in),
      .out_valid(copy_valid),
      .out_ready(copy_ready),
      .out_data (copy_fail),
      .count    (copy_count)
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

  assign in_flight = OUT_CNT_W'(modify_valid_q) + OUT_CNT_W'(out_valid_q);
  assign room = !init_active_q && ((fullest + in_flight) < OUT_CNT_W'(OUT_DEPTH))
             && ((held_owed_q + HELD_CNT_W'(in_flight)) < HELD_CNT_W'(HELD_DEPTH));

  assign busy = init_active_q || modify_valid_q || out_valid_q || tag_valid || chunk_ev_valid || wbuf_ev_valid
             || free_valid || retry_valid || offline_valid || copy_valid || (held_owed_q != '0);

endmodule
