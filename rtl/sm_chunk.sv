// Chunk table: state, write pointer, wear and windows of every chunk.
module sm_chunk
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t regs_all_ctrl,        // the table only follows scan_start
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     chunk_regs_scan_done,

    input  logic          vector_chunk_chk_valid,
    input  sm_check_req_t vector_chunk_chk,
    output logic          chunk_vector_chk_ready,
    output logic          chunk_vector_rsp_valid,
    output sm_check_rsp_t chunk_vector_rsp,

    input  logic            recover_chunk_ev_valid,
    input  sm_chunk_event_t recover_chunk_ev,
    output logic            chunk_recover_ev_ready,

    input  logic             recover_chunk_offline_valid,
    input  logic [DIE_W-1:0] recover_chunk_offline_die,
    output logic             chunk_recover_offline_ready,

    output logic       chunk_wbuf_attach_valid,
    output sm_window_t chunk_wbuf_attach,
    input  logic       wbuf_chunk_attach_ready,
    input  logic       wbuf_chunk_release_valid,
    input  sm_window_t wbuf_chunk_release,
    output logic       chunk_wbuf_release_ready,

    output logic   chunk_sched_scan_valid,
    output sm_op_t chunk_sched_scan,
    input  logic   sched_chunk_scan_ready,

    // A chunk that failed or dropped a word line has drained. Its failed
    // word line mark in the die queue can go, and the drain ends when
    // sm_sched answers that the mark has gone.
    output logic                   chunk_sched_mark_free_valid,
    output logic [CHUNK_IDX_W-1:0] chunk_sched_mark_free,
    input  logic                   sched_chunk_mark_free_ready,
    input  logic                   sched_chunk_mark_done_valid,  // no ready, room is kept
    input  logic [CHUNK_IDX_W-1:0] sched_chunk_mark_done,

    input  logic                             admin_chunk_rd_valid,
    input  logic           [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    output logic                             chunk_admin_rd_ready,
    output logic                             chunk_admin_rd_valid,
    output sm_chunk_info_t                   chunk_admin_rd,

    // OFFLINE RECORD
    input logic [NUM_DECODERS-1:0] bch_chunk_dec_valid,  // beat taken by sm_dma
    input logic [NUM_DECODERS-1:0][63:0] bch_chunk_dec_data,
    input logic [NUM_DECODERS-1:0] bch_chunk_dec_last,
    input sm_cw_meta_t [NUM_DECODERS-1:0] bch_chunk_dec_meta,
    input logic sched_chunk_media_end_valid,
    input sm_op_end_t sched_chunk_media_end,
    output logic chunk_sched_media_end_ready,
    output logic [RECORD_BITS-1:0] chunk_bch_record_image,
    output logic [7:0] chunk_bch_record_generation,
    output logic [RECORD_UNITS-1:0] chunk_bch_record_retired,
    output logic chunk_regs_media_idle,

    // CHUNK NOTIFICATION LOG
    output logic [63:0] chunk_log_note_seq,  // newest entry, 0 for none
    input logic log_chunk_note_rd_valid,
    input logic [NOTE_IDX_W-1:0] log_chunk_note_rd_idx,
    output logic chunk_log_note_rd_ready,
    output logic chunk_log_note_rd_valid,
    output sm_chunk_note_t chunk_log_note_rd,
    output logic chunk_log_die_offline  // a die has gone offline since rst_n
);

  localparam int SCAN_SLOTS = 4;
  localparam int ATTACH_DEPTH = 8;
  localparam int FREE_DEPTH = 4;
  localparam int FREE_COUNT_W = $clog2(FREE_DEPTH + 1);

  // INPUT QUEUES
  // Inputs are refused until the first cycle after reset.
  logic                              live_q;
  logic                              chk_in_ready;
  logic                              ev_in_ready;
  logic                              rel_in_ready;
  logic                              adm_in_ready;
  logic                              chk_valid;
  sm_check_req_t                     chk_head;
  logic                              chk_pop;
  logic                              ev_valid;
  sm_chunk_event_t                   ev_head;
  logic                              ev_pop;
  logic                              rel_valid;
  sm_window_t                        rel_head;
  logic                              rel_pop;
  logic                              adm_valid;
  logic            [CHUNK_IDX_W-1:0] adm_head;
  logic                              adm_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [            1:0] chk_count;
  logic            [            1:0] ev_count;
  logic            [            1:0] rel_count;
  logic            [            1:0] adm_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign chunk_vector_chk_ready   = live_q && chk_in_ready;
  assign chunk_recover_ev_ready   = live_q && ev_in_ready;
  assign chunk_wbuf_release_ready = live_q && rel_in_ready;
  assign chunk_admin_rd_ready     = live_q && adm_in_ready;

  sm_fifo #(
      .WIDTH($bits(sm_check_req_t)),
      .DEPTH(2)
  ) u_chk_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_chunk_chk_valid && live_q),
      .in_ready (chk_in_ready),
      .in_data  (vector_chunk_chk),
      .out_valid(chk_valid),
      .out_ready(chk_pop),
      .out_data (chk_head),
      .count    (chk_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_chunk_event_t)),
      .DEPTH(2)
  ) u_ev_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recover_chunk_ev_valid && live_q),
      .in_ready (ev_in_ready),
      .in_data  (recover_chunk_ev),
      .out_valid(ev_valid),
      .out_ready(ev_pop),
      .out_data (ev_head),
      .count    (ev_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_window_t)),
      .DEPTH(2)
  ) u_rel_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_chunk_release_valid && live_q),
      .in_ready (rel_in_ready),
      .in_data  (wbuf_chunk_release),
      .out_valid(rel_valid),
      .out_ready(rel_pop),
      .out_data (rel_head),
      .count    (rel_count)
  );

  // MEDIA OP END SLICE
  // The end goes to the record writer or to padding by its chunk, and each
  // has its own ready, so the port ready is taken from a slice.
  logic       media_end_valid;
  sm_op_end_t media_end;
  logic       media_end_ready;

  sm_skid #(
      .WIDTH($bits(sm_op_end_t))
  ) u_media_end_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_chunk_media_end_valid),
      .in_ready (chunk_sched_media_end_ready),
      .in_data  (sched_chunk_media_end),
      .out_valid(media_end_valid),
      .out_ready(media_end_ready),
      .out_data (media_end)
  );

  // DIE OFFLINE
  logic [     NUM_PU-1:0] die_offline_q;
  logic                   walk_valid;
  logic [CHUNK_IDX_W-1:0] walk_chunk;
  logic                   walk_issue;
  logic                   media_timeout;

  assign media_timeout = media_end_valid && media_end_ready && (media_end.status == OPST_TIMEOUT);

  sm_chunk_offline u_offline (
      .clk                (clk),
      .rst_n              (rst_n),
      .live               (live_q),
      .rows_valid         (chunk_regs_scan_done),
      .offline_valid      (recover_chunk_offline_valid),
      .offline_die        (recover_chunk_offline_die),
      .offline_ready      (chunk_recover_offline_ready),
      .media_timeout_valid(media_timeout),
      .media_timeout_die  (media_end.op.die),
      .die_offline        (die_offline_q),
      .any_offline        (chunk_log_die_offline),
      .walk_valid         (walk_valid),
      .walk_chunk         (walk_chunk),
      .walk_issue         (walk_issue)
  );


  sm_fifo #(
      .WIDTH(CHUNK_IDX_W),
      .DEPTH(2)
  ) u_adm_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_chunk_rd_valid && live_q),
      .in_ready (adm_in_ready),
      .in_data  (admin_chunk_rd_idx),
      .out_valid(adm_valid),
      .out_ready(adm_pop),
      .out_data (adm_head),
      .count    (adm_count)
  );

  // PIPELINE REGISTERS
  // S0 reads the row, S1 selects the bank, E updates the row, W writes it
  // back and answers. WB keeps the row written in the previous cycle.
  logic                                        s1_valid_q;
  chunk_req_t                                  s1_req_q;
  logic           [                  PU_W-1:0] s1_pu_q;

  logic                                        e_valid_q;
  chunk_req_t                                  e_req_q;
  chunk_pre_t                                  e_pre_q;
  logic           [                  PU_W-1:0] e_pu_q;
  chunk_row_t                                  e_ram_row_q;
  logic                                        e_from_w_q;
  logic                                        e_from_wb_q;
  logic                                        e_die_off_q;  // the unit's die is offline

  logic                                        w_valid_q;
  req_kind_e                                   w_kind_q;
  logic           [           CHUNK_IDX_W-1:0] w_chunk_q;
  logic           [                  PU_W-1:0] w_pu_q;
  chunk_row_t                                  w_row_q;
  logic                                        w_dirty_q;
  sm_check_rsp_t                               w_rsp_q;
  logic                                        w_to_wbuf_q;  // attach or release request
  logic                                        w_final_q;
  logic                                        w_mark_free_q;
  logic                                        w_probe_q;
  sm_op_kind_e                                 w_probe_kind_q;
  logic           [                PAGE_W-1:0] w_probe_page_q;
  logic                                        w_found_q;
  logic           [                    WL_W:0] w_found_wl_q;
  logic                                        w_found_bad_q;
  logic                                        w_found_decoded_q;
  logic                                        w_offline_q;
  logic                                        w_pad_q;
  logic                                        w_note_q;
  sm_note_cause_e                              w_note_cause_q;

  chunk_row_t                                  wb_row_q;
  logic           [           TABLE_ROW_W-1:0] table_row;  // bank row read in S0

  // ARBITRATION
  // Events, the offline walk and releases free resources and go first. Admin
  // reads are rare and go ahead of checks so a log read is never starved by a
  // long vector.
  logic                                        attach_room;
  logic                                        chk_eligible;
  logic                                        scan_start_valid;
  logic           [           CHUNK_IDX_W-1:0] scan_start_chunk;
  logic                                        scan_start_ready;
  logic                                        s0_valid;
  chunk_req_t                                  s0_req;
  logic           [                  PU_W-1:0] s0_pu;
  logic                                        s0_blocked;
  logic                                        s0_issue;
  logic           [$clog2(ATTACH_DEPTH+1)-1:0] attach_count;
  logic           [                       1:0] writes_in_flight;
  logic                                        ev_eligible;
  logic                                        record_room;
  logic                                        scan_start_offline;
  logic                                        scan_start_unknown;
  logic                                        pad_walk_valid;
  logic           [           CHUNK_IDX_W-1:0] pad_walk_chunk;
  logic                                        pad_walk_ready;
  logic                                        pad_done_valid;
  logic           [           CHUNK_IDX_W-1:0] pad_done_chunk;
  logic                                        pad_done_failed;
  logic                                        pad_done_ready;
  logic                                        free_room;
  logic           [                       1:0] events_in_flight;
  logic           [          FREE_COUNT_W-1:0] frees_open_q;  // drain ends still owed
  logic                                        drain_valid;
  logic           [           CHUNK_IDX_W-1:0] drain_chunk;
  logic                                        drain_pop;

  // Write checks, resets of offline chunks and failed first word lines of
  // free chunks can each push one message to sm_wbuf, so they issue only
  // with room for it behind everything already in the pipeline.
  assign writes_in_flight = 2'(s1_valid_q && (s1_req_q.kind inside {REQ_CHECK, REQ_EVENT, REQ_PAD_END}))
                          + 2'(e_valid_q && (e_req_q.kind inside {REQ_CHECK, REQ_EVENT, REQ_PAD_END}));
  assign attach_room = (32'(attach_count) + 32'(writes_in_flight) + 32'(w_to_wbuf_q && w_valid_q))
                     < ATTACH_DEPTH;
  assign chk_eligible = chk_valid && ((chk_head.kind == CHK_READ) || attach_room);

  // Every event may send one mark free, whose drain end must find room in
  // the answer queue, so an event issues only with room behind every free
  // still open.
  assign events_in_flight = 2'(s1_valid_q && (s1_req_q.kind == REQ_EVENT))
                          + 2'(e_valid_q && (e_req_q.kind == REQ_EVENT));
  assign free_room = (32'(frees_open_q) + 32'(events_in_flight) + 32'(w_mark_free_q && w_valid_q)) < FREE_DEPTH;
  assign ev_eligible = ev_valid && ((ev_head.kind != CEV_RP_RETURN) || attach_room) && record_room && free_room;

  always_comb begin
    s0_req   = '0;
    s0_valid = 1'b1;
    if (drain_valid) begin
      s0_req.kind  = REQ_DRAIN_END;
      s0_req.chunk = drain_chunk;
    end else if (ev_eligible) begin
      s0_req.kind  = REQ_EVENT;
      s0_req.chunk = ev_head.chunk;
      s0_req.cev   = ev_head;
    end else if (pad_done_valid && record_room && attach_room) begin
      s0_req.kind       = REQ_PAD_END;
      s0_req.chunk      = pad_done_chunk;
      s0_req.pad_failed = pad_done_failed;
    end else if (walk_valid && record_room) begin
      s0_req.kind  = REQ_OFFLINE;
      s0_req.chunk = walk_chunk;
    end else if (rel_valid) begin
      s0_req.kind   = REQ_RELEASE;
      s0_req.chunk  = rel_head.chunk;
      s0_req.window = rel_head.window;
    end else if (adm_valid) begin
      s0_req.kind  = REQ_ADMIN;
      s0_req.chunk = adm_head;
    end else if (chk_eligible) begin
      s0_req.kind  = REQ_CHECK;
      s0_req.chunk = chk_head.chunk;
      s0_req.check = chk_head;
    end else if (scan_start_valid) begin
      s0_req.kind         = REQ_SCAN_START;
      s0_req.chunk        = scan_start_chunk;
      s0_req.scan_offline = scan_start_offline;
      s0_req.scan_unknown = scan_start_unknown;
    end else if (pad_walk_valid) begin
      s0_req.kind  = REQ_PAD_WALK;
      s0_req.chunk = pad_walk_chunk;
    end else begin
      s0_valid = 1'b0;
    end
  end

  // The table banks are single-port, so a read waits a cycle when the write
  // stage uses the same bank.
  assign s0_pu            = die_pu(s0_req.chunk[CHUNK_IDX_W-1:CHUNK_W]);
  assign s0_blocked       = w_valid_q && w_dirty_q && (w_pu_q == s0_pu);
  assign s0_issue         = s0_valid && !s0_blocked;

  assign drain_pop        = s0_issue && (s0_req.kind == REQ_DRAIN_END);
  assign ev_pop           = s0_issue && (s0_req.kind == REQ_EVENT);
  assign walk_issue       = s0_issue && (s0_req.kind == REQ_OFFLINE);
  assign rel_pop          = s0_issue && (s0_req.kind == REQ_RELEASE);
  assign adm_pop          = s0_issue && (s0_req.kind == REQ_ADMIN);
  assign chk_pop          = s0_issue && (s0_req.kind == REQ_CHECK);
  assign scan_start_ready = s0_issue && (s0_req.kind == REQ_SCAN_START);
  assign pad_walk_ready   = s0_issue && (s0_req.kind == REQ_PAD_WALK);
  assign pad_done_ready   = s0_issue && (s0_req.kind == REQ_PAD_END);

  // S1: BANK SELECT AND LOOKAHEAD
  chunk_pre_t s1_pre;

  assign s1_pre = chunk_lookahead(s1_req_q.check.sector, s1_req_q.check.run_len, s1_req_q.cev.wl);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      e_valid_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_issue;
      e_valid_q  <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_issue) begin
      s1_req_q <= s0_req;
      s1_pu_q  <= s0_pu;
    end
    if (s1_valid_q) begin
      e_req_q     <= s1_req_q;
      e_pu_q      <= s1_pu_q;
      e_pre_q     <= s1_pre;
      e_ram_row_q <= table_row;
      e_from_w_q  <= e_valid_q && (e_req_q.chunk == s1_req_q.chunk);
      e_from_wb_q <= w_valid_q && (w_chunk_q == s1_req_q.chunk);
      e_die_off_q <= die_offline_q[s1_pu_q];
    end
  end

  // E: ROW UPDATE
  chunk_row_t                  e_row;
  chunk_row_t                  e_new;
  logic                        e_dirty;
  sm_check_rsp_t               e_rsp;
  logic                        e_attach;
  logic                        e_request;  // ask sm_wbuf to release the row's window
  logic                        e_pool;  // window back to the pool
  logic           [ WIN_W-1:0] e_pool_window;
  logic                        e_final;
  logic                        e_probe;
  sm_op_kind_e                 e_probe_kind;
  logic           [PAGE_W-1:0] e_probe_page;
  logic                        can_alloc;
  logic           [ WIN_W-1:0] free_window;
  logic                        e_pending_fault;  // a program ended with no word line pending
  logic                        e_mark_free;
  logic                        e_found;  // a record chunk's probes ended
  logic           [    WL_W:0] e_found_wl;
  logic                        e_found_bad;
  logic                        e_found_decoded;
  logic                        e_offline;  // the row went offline at run time
  logic                        e_pad;  // the row was closed for padding
  logic                        e_note;
  sm_note_cause_e              e_note_cause;

  // newest copy of the row: the write stage, then the row written last cycle
  assign e_row = e_from_w_q ? w_row_q : (e_from_wb_q ? wb_row_q : e_ram_row_q);

  sm_chunk_update u_update (
      .e_req          (e_req_q),
      .e_pre          (e_pre_q),
      .e_row          (e_row),
      .e_die_off      (e_die_off_q),
      .can_alloc      (can_alloc),
      .free_window    (free_window),
      .e_new          (e_new),
      .e_dirty        (e_dirty),
      .e_rsp          (e_rsp),
      .e_attach       (e_attach),
      .e_request      (e_request),
      .e_pool         (e_pool),
      .e_pool_window  (e_pool_window),
      .e_final        (e_final),
      .e_probe        (e_probe),
      .e_probe_kind   (e_probe_kind),
      .e_probe_page   (e_probe_page),
      .e_pending_fault(e_pending_fault),
      .e_mark_free    (e_mark_free),
      .e_found        (e_found),
      .e_found_wl     (e_found_wl),
      .e_found_bad    (e_found_bad),
      .e_found_decoded(e_found_decoded),
      .e_offline      (e_offline),
      .e_pad          (e_pad),
      .e_note         (e_note),
      .e_note_cause   (e_note_cause)
  );

  // TABLE BANKS
  sm_chunk_table u_table (
      .clk        (clk),
      .read_valid (s0_issue),
      .read_pu    (s0_pu),
      .read_chunk (s0_req.chunk[CHUNK_W-1:0]),
      .select_pu  (s1_pu_q),
      .select_row (table_row),
      .load_valid (e_valid_q),
      .load_pu    (e_pu_q),
      .load_chunk (e_req_q.chunk[CHUNK_W-1:0]),
      .load_row   (e_new),
      .write_valid(w_valid_q && w_dirty_q),
      .write_pu   (w_pu_q)
  );

  // WINDOW POOL
  sm_chunk_pool #(
      .NUM_PU(NUM_PU),
      .PU_W  (PU_W)
  ) u_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .query_pu       (e_pu_q),
      .query_can_alloc(can_alloc),
      .free_window    (free_window),
      .alloc_valid    (e_valid_q && e_attach),
      .alloc_pu       (e_pu_q),
      .release_valid  (e_valid_q && e_pool),
      .release_pu     (e_pu_q),
      .release_window (e_pool_window)
  );

  // W: WRITE BACK AND ANSWERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_dirty_q <= 1'b0;
      w_to_wbuf_q <= 1'b0;
      w_final_q <= 1'b0;
      w_probe_q <= 1'b0;
      w_mark_free_q <= 1'b0;
      w_found_q <= 1'b0;
      w_offline_q <= 1'b0;
      w_pad_q <= 1'b0;
      w_note_q <= 1'b0;
    end else begin
      w_pad_q <= e_valid_q && e_pad;
      w_note_q <= e_valid_q && e_note;
      w_found_q <= e_valid_q && e_found;
      w_offline_q <= e_valid_q && e_offline;
      w_valid_q <= e_valid_q;
      w_dirty_q <= e_valid_q && e_dirty;
      w_to_wbuf_q <= e_valid_q && (e_attach || e_request);
      w_final_q <= e_valid_q && e_final;
      w_mark_free_q <= e_valid_q && e_mark_free;
      w_probe_q <= e_valid_q && e_probe;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      w_kind_q          <= e_req_q.kind;
      w_chunk_q         <= e_req_q.chunk;
      w_pu_q            <= e_pu_q;
      w_row_q           <= e_new;
      w_rsp_q           <= e_rsp;
      w_probe_kind_q    <= e_probe_kind;
      w_probe_page_q    <= e_probe_page;
      w_found_wl_q      <= e_found_wl;
      w_found_bad_q     <= e_found_bad;
      w_found_decoded_q <= e_found_decoded;
      w_note_cause_q    <= e_note_cause;
    end
    if (w_valid_q) begin
      wb_row_q <= w_row_q;
    end
  end

  // MARK FREE AND DRAIN END
  // The row stays draining until sm_sched answers, so no word line of the
  // chunk is reserved while its free is on the way.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    free_in_ready;  // room is kept by frees_open_q
  logic                    drain_in_ready;
  logic [FREE_COUNT_W-1:0] free_count;
  logic [FREE_COUNT_W-1:0] drain_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH(CHUNK_IDX_W),
      .DEPTH(FREE_DEPTH)
  ) u_free_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_valid_q && w_mark_free_q),
      .in_ready (free_in_ready),
      .in_data  (w_chunk_q),
      .out_valid(chunk_sched_mark_free_valid),
      .out_ready(sched_chunk_mark_free_ready),
      .out_data (chunk_sched_mark_free),
      .count    (free_count)
  );

  sm_fifo #(
      .WIDTH(CHUNK_IDX_W),
      .DEPTH(FREE_DEPTH)
  ) u_drain_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_chunk_mark_done_valid && live_q),
      .in_ready (drain_in_ready),
      .in_data  (sched_chunk_mark_done),
      .out_valid(drain_valid),
      .out_ready(drain_pop),
      .out_data (drain_chunk),
      .count    (drain_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frees_open_q <= '0;
    end else if ((w_valid_q && w_mark_free_q) != drain_pop) begin
      frees_open_q <= drain_pop ? frees_open_q - 1'b1 : frees_open_q + 1'b1;
    end
  end

  assign chunk_vector_rsp_valid       = w_valid_q && (w_kind_q == REQ_CHECK);
  assign chunk_vector_rsp             = w_rsp_q;

  assign chunk_admin_rd_valid         = w_valid_q && (w_kind_q == REQ_ADMIN);
  assign chunk_admin_rd.state         = w_rsp_q.state;
  assign chunk_admin_rd.wp            = w_row_q.wp;
  assign chunk_admin_rd.wear          = w_row_q.wear;
  assign chunk_admin_rd.reset_pending = w_row_q.reset_pending;

  // ATTACH QUEUE
  // An attach of a window to the chunk that already holds it asks sm_wbuf to
  // release the window.
  /* verilator lint_off UNUSEDSIGNAL */
  logic attach_in_ready;  // room is reserved before a request issues
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(sm_window_t)),
      .DEPTH(ATTACH_DEPTH)
  ) u_attach (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_valid_q && w_to_wbuf_q),
      .in_ready (attach_in_ready),
      .in_data  ({w_row_q.window, w_chunk_q}),
      .out_valid(chunk_wbuf_attach_valid),
      .out_ready(wbuf_chunk_attach_ready),
      .out_data (chunk_wbuf_attach),
      .count    (attach_count)
  );

  // SCAN
  logic                 lookup_valid;
  logic   [   PU_W-1:0] lookup_pu;
  logic   [CHUNK_W-1:0] lookup_chunk;
  logic                 lookup_ready;
  logic                 answer_valid;
  logic                 answer_offline;
  logic   [ NUM_PU-1:0] record_ready;
  logic   [ NUM_PU-1:0] record_retired;
  logic                 probe_op_valid;
  sm_op_t               probe_op;
  logic                 probe_op_ready;
  logic                 record_op_valid;
  sm_op_t               record_op;
  logic                 record_op_ready;
  logic                 record_end_ready;
  logic                 record_idle;
  logic                 end_record;

  sm_chunk_scan #(
      .NUM_PU    (NUM_PU),
      .PU_W      (PU_W),
      .SCAN_SLOTS(SCAN_SLOTS)
  ) u_scan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scan_start            (regs_all_ctrl.scan_start),
      .start_valid           (scan_start_valid),
      .start_chunk           (scan_start_chunk),
      .start_offline         (scan_start_offline),
      .start_unknown         (scan_start_unknown),
      .retired               (record_retired),
      .start_ready           (scan_start_ready),
      .record_ready          (record_ready),
      .lookup_valid          (lookup_valid),
      .lookup_pu             (lookup_pu),
      .lookup_chunk          (lookup_chunk),
      .lookup_ready          (lookup_ready),
      .answer_valid          (answer_valid),
      .answer_offline        (answer_offline),
      .final_valid           (w_valid_q && w_final_q),
      .final_pu              (w_pu_q),
      .probe_valid           (w_valid_q && w_probe_q),
      .probe_kind            (w_probe_kind_q),
      .probe_chunk           (w_chunk_q),
      .probe_page            (w_probe_page_q),
      .chunk_sched_scan_valid(probe_op_valid),
      .chunk_sched_scan      (probe_op),
      .sched_chunk_scan_ready(probe_op_ready),
      .scan_done             (chunk_regs_scan_done)
  );

  // OFFLINE RECORD
  sm_chunk_record #(
      .NUM_PU(NUM_PU),
      .PU_W  (PU_W)
  ) u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .scan_start      (regs_all_ctrl.scan_start),
      .found_valid     (w_valid_q && w_found_q),
      .found_pu        (w_pu_q),
      .found_plane     (w_chunk_q[0]),
      .found_wl        (w_found_wl_q),
      .found_bad       (w_found_bad_q),
      .found_decoded   (w_found_decoded_q),
      .dec_valid       (bch_chunk_dec_valid),
      .dec_data        (bch_chunk_dec_data),
      .dec_last        (bch_chunk_dec_last),
      .dec_meta        (bch_chunk_dec_meta),
      .record_ready    (record_ready),
      .lookup_valid    (lookup_valid),
      .lookup_pu       (lookup_pu),
      .lookup_chunk    (lookup_chunk),
      .lookup_ready    (lookup_ready),
      .answer_valid    (answer_valid),
      .answer_offline  (answer_offline),
      .offline_valid   (w_valid_q && w_offline_q),
      .offline_pu      (w_pu_q),
      .offline_chunk   (w_chunk_q[CHUNK_W-1:0]),
      .offline_room    (record_room),
      .op_valid        (record_op_valid),
      .op              (record_op),
      .op_ready        (record_op_ready),
      .end_valid       (media_end_valid && end_record),
      .op_end          (media_end),
      .end_ready       (record_end_ready),
      .image           (chunk_bch_record_image),
      .image_generation(chunk_bch_record_generation),
      .image_retired   (chunk_bch_record_retired),
      .die_offline     (die_offline_q),
      .retired         (record_retired),
      .idle            (record_idle)
  );

  // SHUTDOWN PADDING
  logic   pad_op_valid;
  sm_op_t pad_op;
  logic   pad_op_ready;
  logic   pad_end_ready;
  logic   pad_idle;

  sm_chunk_pad #(
      .NUM_PU(NUM_PU),
      .PU_W  (PU_W)
  ) u_pad (
      .clk        (clk),
      .rst_n      (rst_n),
      .pad_start  (regs_all_ctrl.pad_start),
      .walk_valid (pad_walk_valid),
      .walk_chunk (pad_walk_chunk),
      .walk_ready (pad_walk_ready),
      .pad_valid  (w_valid_q && w_pad_q),
      .pad_chunk  (w_chunk_q),
      .pad_wp     (w_row_q.wp),
      .done_valid (pad_done_valid),
      .done_chunk (pad_done_chunk),
      .done_failed(pad_done_failed),
      .done_ready (pad_done_ready),
      .op_valid   (pad_op_valid),
      .op         (pad_op),
      .op_ready   (pad_op_ready),
      .end_valid  (media_end_valid && !end_record),
      .op_end     (media_end),
      .end_ready  (pad_end_ready),
      .idle       (pad_idle)
  );

  // OPS TO THE SCHEDULER
  // Probes go ahead of media ops, which only run once the rebuild is over.
  assign chunk_sched_scan_valid = probe_op_valid || record_op_valid || pad_op_valid;
  assign chunk_sched_scan = probe_op_valid ? probe_op : (record_op_valid ? record_op : pad_op);
  assign probe_op_ready = sched_chunk_scan_ready && probe_op_valid;
  assign record_op_ready = sched_chunk_scan_ready && !probe_op_valid;
  assign pad_op_ready = sched_chunk_scan_ready && !probe_op_valid && !record_op_valid;

  // MEDIA OP ENDS
  assign end_record = (media_end.op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));
  assign media_end_ready = end_record ? record_end_ready : pad_end_ready;

  // The idle is registered because both writers count their start pulse
  // from sm_regs as busy. The settle count of sm_regs spans this delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_regs_media_idle <= 1'b0;
    end else begin
      chunk_regs_media_idle <= record_idle && pad_idle && !media_end_valid;
    end
  end

  // CHUNK NOTIFICATION RING
  sm_chunk_note u_note (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live_q),
      .note_valid  (w_valid_q && w_note_q),
      .note_chunk  (w_chunk_q),
      .note_cause  (w_note_cause_q),
      .note_seq    (chunk_log_note_seq),
      .read_valid  (log_chunk_note_rd_valid),
      .read_idx    (log_chunk_note_rd_idx),
      .read_ready  (chunk_log_note_rd_ready),
      .answer_valid(chunk_log_note_rd_valid),
      .answer      (chunk_log_note_rd)
  );

endmodule
