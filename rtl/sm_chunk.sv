// Chunk table: state, write pointer, wear and windows of every chunk.
module sm_chunk
  import sm_pkg::*;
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
    // word line mark in the die queue can go.
    output logic                   chunk_sched_mark_free_valid,
    output logic [CHUNK_IDX_W-1:0] chunk_sched_mark_free,

    input  logic                             admin_chunk_rd_valid,
    input  logic           [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    output logic                             chunk_admin_rd_ready,
    output logic                             chunk_admin_rd_valid,
    output sm_chunk_info_t                   chunk_admin_rd,

    // OFFLINE RECORD
    input  logic        [NUM_DECODERS-1:0]       bch_chunk_dec_valid,  // beat taken by sm_dma
    input  logic        [NUM_DECODERS-1:0][63:0] bch_chunk_dec_data,
    input  logic        [NUM_DECODERS-1:0]       bch_chunk_dec_last,
    input  sm_cw_meta_t [NUM_DECODERS-1:0]       bch_chunk_dec_meta,
    input  logic                                 sched_chunk_media_end_valid,
    input  sm_op_end_t                           sched_chunk_media_end,
    output logic                                 chunk_sched_media_end_ready,
    output logic        [   CHUNKS_PER_PU-1:0]   chunk_bch_record_image,
    output logic        [                 7:0]   chunk_bch_record_generation,
    output logic                                 chunk_regs_media_idle,

    // CHUNK NOTIFICATION LOG
    output logic           [     63:0] chunk_log_note_seq,       // newest entry, 0 for none
    input  logic                       log_chunk_note_rd_valid,
    input  logic           [NOTE_IDX_W-1:0] log_chunk_note_rd_idx,
    output logic                       chunk_log_note_rd_ready,
    output logic                       chunk_log_note_rd_valid,
    output sm_chunk_note_t             chunk_log_note_rd,
    output logic                       chunk_log_die_offline     // a die has gone offline since rst_n
);

  // GEOMETRY
  localparam int NUM_PU = NUM_CHANNELS * DIES_PER_CHANNEL;
  localparam int PU_W = (DIES_PER_CHANNEL == 1) ? CH_W : DIE_W;
  localparam int SCAN_SLOTS = 4;
  localparam int ATTACH_DEPTH = 8;
  localparam int WP_W = SECTOR_W + 1;
  localparam int RUN_W = 7;

  localparam logic [WP_W-1:0] WP_FULL = WP_W'(SECTORS_PER_CHUNK);

  // ROW FORMAT
  // While the scan works on a chunk, the wear field holds the scan's own
  // progress. The scan writes the final row with wear 0 before the chunk is
  // ever checked.
  typedef struct packed {
    sm_chunk_state_e     state;
    logic [WP_W-1:0]     wp;
    logic [SECTOR_W-1:0] rp;             // reservation pointer while a window is attached
    logic [15:0]         wear;
    logic                win_valid;
    logic                win_kept;       // released, held for the pending erase
    logic [WIN_W-1:0]    window;
    logic                reset_pending;
    logic [WL_W:0]       pending;        // word lines reserved and not yet ended
    logic                draining;       // a word line was dropped, writes wait for pending to end
  } chunk_row_t;

  localparam int TABLE_ROW_W = $bits(chunk_row_t);

  typedef enum logic [1:0] {
    SCAN_PHASE_MARKER,
    SCAN_PHASE_SEARCH,
    SCAN_PHASE_DECODE,
    SCAN_PHASE_PAD
  } scan_phase_e;

  typedef struct packed {
    scan_phase_e     phase;
    logic [1:0]      pads;    // padding word lines found below the first erased one
    logic [WL_W-1:0] found;   // word lines known programmed, minus one
    logic [WL_W-1:0] step;    // one-hot probe distance
  } scan_scratch_t;

  typedef enum logic [2:0] {
    REQ_EVENT,
    REQ_RELEASE,
    REQ_ADMIN,
    REQ_CHECK,
    REQ_SCAN_START,
    REQ_PAD_WALK,   // close an open chunk and pad it
    REQ_PAD_END,    // a chunk's padding passed or failed
    REQ_OFFLINE     // chunk of the open set of a die gone offline
  } req_kind_e;

  typedef struct packed {
    req_kind_e              kind;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic                   scan_offline;  // scan start of a chunk set in the record
    logic                   pad_failed;
    sm_check_req_t          check;
    sm_chunk_event_t        cev;
    logic [WIN_W-1:0]       window;  // release
  } req_t;

  // Values worked out one stage ahead of the row update.
  typedef struct packed {
    logic                run_ok;   // whole word lines that end inside the chunk
    logic [2:0]          run_wls;  // run_len / 12
    logic [SECTOR_W-1:0] run_end;  // sector + run_len
    logic [WP_W-1:0]     wl_end;   // 12 * (wl + 1)
  } pre_t;

  function automatic logic [PU_W-1:0] die_pu(input logic [DIE_W-1:0] die);
    if (DIES_PER_CHANNEL == 1) begin
      return PU_W'(die[DIE_W-1:LUN_W]);
    end else begin
      return PU_W'(die);
    end
  endfunction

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

  // DIE OFFLINE
  // The unit's flag is set at once. The walk over its open set starts two
  // cycles later, so a write check that passed S1 before the flag was set
  // has attached its window by then and is walked too.
  localparam int WALK_W = $clog2(WINDOWS_PER_PU);

  logic                                   off_valid;
  logic [         DIE_W-1:0]              off_head;
  logic                                   off_pop;
  logic [        NUM_PU-1:0]              die_offline_q;
  logic [               1:0]              walk_settle_q;
  logic                                   walk_active_q;
  logic [         DIE_W-1:0]              walk_die_q;
  logic [          PU_W-1:0]              walk_pu_q;
  logic [WINDOWS_PER_PU-1:0]              walk_mask_q;
  logic [WINDOWS_PER_PU-1:0][CHUNK_W-1:0] walk_chunk_q;
  logic [WINDOWS_PER_PU-1:0]              pool_walk_valid;
  logic [WINDOWS_PER_PU-1:0][CHUNK_W-1:0] pool_walk_chunk;
  logic                                   walk_valid;
  logic [        WALK_W-1:0]              walk_index;
  logic                                   walk_issue;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   off_in_ready;
  logic [               1:0]              off_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chunk_recover_offline_ready = live_q && off_in_ready;

  sm_fifo #(
      .WIDTH(DIE_W),
      .DEPTH(2)
  ) u_off_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recover_chunk_offline_valid && live_q),
      .in_ready (off_in_ready),
      .in_data  (recover_chunk_offline_die),
      .out_valid(off_valid),
      .out_ready(off_pop),
      .out_data (off_head),
      .count    (off_count)
  );

  assign off_pop = off_valid && !walk_active_q && (walk_settle_q == '0);

  always_comb begin
    walk_index = '0;
    for (int i = WINDOWS_PER_PU - 1; i >= 0; i--) begin
      if (walk_mask_q[i]) begin
        walk_index = WALK_W'(i);
      end
    end
  end

  assign walk_valid = walk_active_q && (walk_mask_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_offline_q <= '0;
      walk_settle_q <= '0;
      walk_active_q <= 1'b0;
      walk_mask_q   <= '0;
    end else begin
      if (off_pop) begin
        die_offline_q[die_pu(off_head)] <= 1'b1;
        walk_settle_q                   <= 2'd2;
      end else if (walk_settle_q != '0) begin
        walk_settle_q <= walk_settle_q - 1'b1;
        if (walk_settle_q == 2'd1) begin
          walk_active_q <= 1'b1;
          walk_mask_q   <= pool_walk_valid;
        end
      end else if (walk_issue) begin
        walk_mask_q[walk_index] <= 1'b0;
      end else if (walk_active_q && (walk_mask_q == '0)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (off_pop) begin
      walk_die_q <= off_head;
      walk_pu_q  <= die_pu(off_head);
    end
    if (walk_settle_q == 2'd1) begin
      walk_chunk_q <= pool_walk_chunk;
    end
  end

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
  logic                                       s1_valid_q;
  req_t                                       s1_req_q;
  logic          [                  PU_W-1:0] s1_pu_q;

  logic                                       e_valid_q;
  req_t                                       e_req_q;
  pre_t                                       e_pre_q;
  logic          [                  PU_W-1:0] e_pu_q;
  chunk_row_t                                 e_ram_row_q;
  logic                                       e_from_w_q;
  logic                                       e_from_wb_q;
  logic                                       e_die_off_q;  // the unit's die is offline

  logic                                       w_valid_q;
  req_kind_e                                  w_kind_q;
  logic          [           CHUNK_IDX_W-1:0] w_chunk_q;
  logic          [                  PU_W-1:0] w_pu_q;
  chunk_row_t                                 w_row_q;
  logic                                       w_dirty_q;
  sm_check_rsp_t                              w_rsp_q;
  logic                                       w_to_wbuf_q;  // attach or release request
  logic                                       w_final_q;
  logic                                       w_mark_free_q;
  logic                                       w_probe_q;
  sm_op_kind_e                                w_probe_kind_q;
  logic          [                PAGE_W-1:0] w_probe_page_q;
  logic                                       w_found_q;
  logic          [                    WL_W:0] w_found_wl_q;
  logic                                       w_found_bad_q;
  logic                                       w_found_decoded_q;
  logic                                       w_offline_q;
  logic                                       w_pad_q;

  chunk_row_t                                 wb_row_q;

  // ARBITRATION
  // Events, the offline walk and releases free resources and go first. Admin
  // reads are rare and go ahead of checks so a log read is never starved by a
  // long vector.
  logic                                       attach_room;
  logic                                       chk_eligible;
  logic                                       scan_start_valid;
  logic          [           CHUNK_IDX_W-1:0] scan_start_chunk;
  logic                                       scan_start_ready;
  logic                                       s0_valid;
  req_t                                       s0_req;
  logic          [                  PU_W-1:0] s0_pu;
  logic                                       s0_blocked;
  logic                                       s0_issue;
  logic          [$clog2(ATTACH_DEPTH+1)-1:0] attach_count;
  logic          [                       1:0] writes_in_flight;
  logic                                       ev_eligible;
  logic                                       record_room;
  logic                                       scan_start_offline;
  logic                                       pad_walk_valid;
  logic          [           CHUNK_IDX_W-1:0] pad_walk_chunk;
  logic                                       pad_walk_ready;
  logic                                       pad_done_valid;
  logic          [           CHUNK_IDX_W-1:0] pad_done_chunk;
  logic                                       pad_done_failed;
  logic                                       pad_done_ready;

  // Write checks, resets of offline chunks and failed first word lines of
  // free chunks can each push one message to sm_wbuf, so they issue only
  // with room for it behind everything already in the pipeline.
  assign writes_in_flight = 2'(s1_valid_q && (s1_req_q.kind inside {REQ_CHECK, REQ_EVENT, REQ_PAD_END}))
                          + 2'(e_valid_q && (e_req_q.kind inside {REQ_CHECK, REQ_EVENT, REQ_PAD_END}));
  assign attach_room = (32'(attach_count) + 32'(writes_in_flight) + 32'(w_to_wbuf_q && w_valid_q))
                     < ATTACH_DEPTH;
  assign chk_eligible = chk_valid && ((chk_head.kind == CHK_READ) || attach_room);
  assign ev_eligible = ev_valid && ((ev_head.kind != CEV_RP_RETURN) || attach_room) && record_room;

  always_comb begin
    s0_req   = '0;
    s0_valid = 1'b1;
    if (ev_eligible) begin
      s0_req.kind  = REQ_EVENT;
      s0_req.chunk = ev_head.chunk;
      s0_req.cev   = ev_head;
    end else if (pad_done_valid && record_room && attach_room) begin
      s0_req.kind       = REQ_PAD_END;
      s0_req.chunk      = pad_done_chunk;
      s0_req.pad_failed = pad_done_failed;
    end else if (walk_valid && record_room) begin
      s0_req.kind  = REQ_OFFLINE;
      s0_req.chunk = {walk_die_q, walk_chunk_q[walk_index]};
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

  assign ev_pop           = s0_issue && (s0_req.kind == REQ_EVENT);
  assign walk_issue       = s0_issue && (s0_req.kind == REQ_OFFLINE);
  assign rel_pop          = s0_issue && (s0_req.kind == REQ_RELEASE);
  assign adm_pop          = s0_issue && (s0_req.kind == REQ_ADMIN);
  assign chk_pop          = s0_issue && (s0_req.kind == REQ_CHECK);
  assign scan_start_ready = s0_issue && (s0_req.kind == REQ_SCAN_START);
  assign pad_walk_ready   = s0_issue && (s0_req.kind == REQ_PAD_WALK);
  assign pad_done_ready   = s0_issue && (s0_req.kind == REQ_PAD_END);

  // TABLE BANKS
  logic [NUM_PU-1:0][TABLE_ROW_W-1:0] bank_rdata;

  for (genvar pu = 0; pu < NUM_PU; pu++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = s0_issue && (s0_pu == PU_W'(pu));
    assign bank_write = w_valid_q && w_dirty_q && (w_pu_q == PU_W'(pu));

    sm_ram_sp #(
        .DEPTH(CHUNKS_PER_PU),
        .WIDTH(TABLE_ROW_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_write ? w_chunk_q[CHUNK_W-1:0] : s0_req.chunk[CHUNK_W-1:0]),
        .wdata(w_row_q),
        .rdata(bank_rdata[pu])
    );
  end

  // S1: BANK SELECT AND LOOKAHEAD
  pre_t s1_pre;

  always_comb begin
    logic [ RUN_W-1:0] run_len;
    logic [SECTOR_W:0] run_end;
    logic [  WP_W-1:0] wl_start;
    run_len = s1_req_q.check.run_len;
    run_end = (SECTOR_W + 1)'(s1_req_q.check.sector) + (SECTOR_W + 1)'(run_len);
    wl_start = (WP_W'(s1_req_q.cev.wl) << 3) + (WP_W'(s1_req_q.cev.wl) << 2);
    s1_pre.run_ok   = ((run_len == RUN_W'(12)) || (run_len == RUN_W'(24)) || (run_len == RUN_W'(36))
                    || (run_len == RUN_W'(48)) || (run_len == RUN_W'(60)))
                   && (run_end <= (SECTOR_W + 1)'(SECTORS_PER_CHUNK));
    s1_pre.run_end = run_end[SECTOR_W-1:0];
    case (run_len)
      RUN_W'(12): s1_pre.run_wls = 3'd1;
      RUN_W'(24): s1_pre.run_wls = 3'd2;
      RUN_W'(36): s1_pre.run_wls = 3'd3;
      RUN_W'(48): s1_pre.run_wls = 3'd4;
      default:    s1_pre.run_wls = 3'd5;
    endcase
    s1_pre.wl_end = wl_start + WP_W'(SECTORS_PER_WL);
  end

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
      e_ram_row_q <= bank_rdata[s1_pu_q];
      e_from_w_q  <= e_valid_q && (e_req_q.chunk == s1_req_q.chunk);
      e_from_wb_q <= w_valid_q && (w_chunk_q == s1_req_q.chunk);
      e_die_off_q <= die_offline_q[s1_pu_q];
    end
  end

  // E: ROW UPDATE
  chunk_row_t                   e_row;
  chunk_row_t                   e_new;
  logic                         e_dirty;
  sm_check_rsp_t                e_rsp;
  logic                         e_attach;
  logic                         e_request;  // ask sm_wbuf to release the row's window
  logic                         e_pool;  // window back to the pool
  logic            [ WIN_W-1:0] e_pool_window;
  logic                         e_final;
  logic                         e_probe;
  sm_op_kind_e                  e_probe_kind;
  logic            [PAGE_W-1:0] e_probe_page;
  logic                         can_alloc;
  logic            [ WIN_W-1:0] free_window;
  sm_chunk_state_e              e_seen_state;  // state the host sees
  logic                         e_pending_fault;  // a program ended with no word line pending
  logic                         e_mark_free;
  logic                         e_record_chunk;
  logic                         e_found;  // a record chunk's probes ended
  logic            [    WL_W:0] e_found_wl;
  logic                         e_found_bad;
  logic                         e_found_decoded;
  logic                         e_offline;  // the row went offline at run time
  logic                         e_pad;  // the row was closed for padding

  assign e_record_chunk = (e_req_q.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));

  // newest copy of the row: the write stage, then the row written last cycle
  assign e_row = e_from_w_q ? w_row_q : (e_from_wb_q ? wb_row_q : e_ram_row_q);

  always_comb begin
    scan_scratch_t                scratch;
    scan_scratch_t                scratch_new;
    logic          [SECTOR_W-1:0] rp_now;
    logic          [    WL_W-1:0] probe_wl;
    logic          [    WL_W-1:0] found_new;
    logic          [    WL_W-1:0] probe_next;
    scan_scratch_t                scratch_start;
    logic          [  PAGE_W-1:0] found_page;
    logic          [  PAGE_W-1:0] scratch_page;  // lower page of the word line last found
    logic                         programmed;
    logic          [      WL_W:0] pending_left;

    scratch             = scan_scratch_t'(e_row.wear);
    scratch_new         = scratch;
    e_new               = e_row;
    e_dirty             = 1'b0;
    e_attach            = 1'b0;
    e_request           = 1'b0;
    e_pool              = 1'b0;
    e_pool_window       = e_row.window;
    e_final             = 1'b0;
    e_probe             = 1'b0;
    e_probe_kind        = OPK_SCAN_PAGE;
    e_probe_page        = '0;
    rp_now              = e_row.win_valid ? e_row.rp : e_row.wp[SECTOR_W-1:0];
    probe_wl            = scratch.found | scratch.step;
    programmed          = (e_req_q.cev.scan != SCAN_ERASED);
    found_new           = programmed ? probe_wl : scratch.found;
    found_page          = (PAGE_W'(found_new) << 1) + PAGE_W'(found_new);
    scratch_page        = (PAGE_W'(scratch.found) << 1) + PAGE_W'(scratch.found);
    probe_next          = found_new | (scratch.step >> 1);
    scratch_start       = '0;
    scratch_start.phase = SCAN_PHASE_MARKER;

    e_rsp               = '0;
    e_rsp.status        = ST_SUCCESS;
    e_found_wl          = '0;
    e_pad               = 1'b0;
    e_found_bad         = 1'b0;
    e_found_decoded     = 1'b0;
    e_pending_fault     = 1'b0;
    e_mark_free         = 1'b0;
    pending_left        = e_row.pending - (WL_W + 1)'(e_row.pending != '0);

    case (e_req_q.kind)
      REQ_CHECK: begin
        case (e_req_q.check.kind)
          CHK_READ: begin
            if (e_row.reset_pending || ((SECTOR_W + 1)'(e_req_q.check.sector) >= e_row.wp)) begin
              e_rsp.status = ST_UNWRITTEN;
            end
          end
          CHK_WRITE, CHK_COPY_DST: begin
            if ((e_row.state == CHUNK_OFFLINE) || e_die_off_q) begin
              e_rsp.status = ST_OFFLINE_CHUNK;
            end else if (e_row.reset_pending || (e_row.state == CHUNK_CLOSED) || e_row.draining) begin
              e_rsp.status = ST_WRITE_NEXT_UNIT;
            end else if ((e_req_q.check.sector != rp_now) || !e_pre_q.run_ok) begin
              e_rsp.status = ST_WRITE_NEXT_UNIT;
            end else if (!e_row.win_valid && !can_alloc) begin
              e_rsp.status = ST_TOO_MANY_OPEN;
            end else begin
              e_new.rp      = e_pre_q.run_end;
              e_new.pending = e_row.pending + (WL_W + 1)'(e_pre_q.run_wls);
              e_dirty       = 1'b1;
              if (!e_row.win_valid) begin
                e_new.win_valid = 1'b1;
                e_new.win_kept  = 1'b0;
                e_new.window    = free_window;
                e_attach        = 1'b1;
              end
            end
          end
          CHK_RESET: begin
            if (e_row.reset_pending || (e_row.state == CHUNK_OFFLINE) || e_die_off_q) begin
              e_rsp.status = ST_INVALID_RESET;
              // The reset of an offline chunk fails but gives up its window.
              // Its unsafe sectors are read from NAND from now on.
              if (!e_row.reset_pending && e_row.win_valid) begin
                e_new.win_valid = 1'b0;
                e_request       = 1'b1;
                e_dirty         = 1'b1;
              end
            end else begin
              e_new.reset_pending = 1'b1;
              e_dirty             = 1'b1;
            end
          end
          default: begin
            e_rsp.status = ST_INTERNAL_ERROR;
          end
        endcase
      end

      REQ_EVENT: begin
        e_dirty = 1'b1;
        case (e_req_q.cev.kind)
          CEV_PROGRAM_PASS: begin
            if (e_pre_q.wl_end > e_row.wp) begin
              e_new.wp = e_pre_q.wl_end;
            end
            if ((e_row.state == CHUNK_FREE) || (e_row.state == CHUNK_OPEN)) begin
              e_new.state = (e_pre_q.wl_end == WP_FULL) ? CHUNK_CLOSED : CHUNK_OPEN;
            end
            e_new.pending   = pending_left;
            e_pending_fault = (e_row.pending == '0);
            if (e_row.draining && (pending_left == '0)) begin
              e_new.rp       = e_new.wp[SECTOR_W-1:0];
              e_new.draining = 1'b0;
              e_mark_free    = 1'b1;
            end
          end
          CEV_PROGRAM_FAIL: begin
            e_new.state     = CHUNK_OFFLINE;
            e_new.pending   = pending_left;
            e_pending_fault = (e_row.pending == '0);
            e_mark_free     = (pending_left == '0);
            if (e_row.draining && (pending_left == '0)) begin
              e_new.rp       = e_row.wp[SECTOR_W-1:0];
              e_new.draining = 1'b0;
            end
          end
          CEV_ERASE_START: begin
            // sm_wbuf releases the window now; drop it from the row at once
            // so a late release can never meet a window attached after the erase
            e_new.win_valid = 1'b0;
          end
          CEV_ERASE_PASS: begin
            e_new.state         = CHUNK_FREE;
            e_new.wp            = '0;
            e_new.rp            = '0;
            e_new.pending       = '0;
            e_new.draining      = 1'b0;
            e_new.wear          = e_row.wear + 1'b1;
            e_new.reset_pending = 1'b0;
          end
          CEV_ERASE_FAIL: begin
            e_new.state         = CHUNK_OFFLINE;
            e_new.reset_pending = 1'b0;
          end
          CEV_RESET_CANCEL: begin
            e_new.reset_pending = 1'b0;
          end
          // A dropped word line starts the drain. RP stays where it is
          // until every word line reserved before the drop has ended, and
          // then equals WP. Moving RP back at each drop would overwrite a
          // reservation accepted between two drops.
          CEV_RP_RETURN: begin
            e_new.pending   = pending_left;
            e_pending_fault = (e_row.pending == '0);
            if (pending_left == '0) begin
              e_new.rp       = e_row.wp[SECTOR_W-1:0];
              e_new.draining = 1'b0;
              e_mark_free    = 1'b1;
            end else begin
              e_new.draining = 1'b1;
            end
            // A free chunk whose word lines all failed holds nothing in its
            // window, so the window goes back.
            if ((e_row.state == CHUNK_FREE) && e_row.win_valid && !e_row.reset_pending && (pending_left == '0)
                && (e_row.wp == '0)) begin
              e_new.win_valid = 1'b0;
              e_request       = 1'b1;
            end
          end
          CEV_SCAN_RESULT: begin
            case (scratch.phase)
              SCAN_PHASE_MARKER: begin
                if (e_req_q.cev.scan == SCAN_MARKER_SET) begin
                  e_new.state = CHUNK_OFFLINE;
                  e_final     = 1'b1;
                  e_found_bad = 1'b1;
                end else if (e_req_q.cev.scan == SCAN_ERASED) begin
                  e_new.state = CHUNK_FREE;
                  e_final     = 1'b1;
                end else begin
                  scratch_new.phase = SCAN_PHASE_SEARCH;
                  scratch_new.found = '0;
                  scratch_new.step  = WL_W'(WORDLINES_PER_BLK / 2);
                  e_probe           = 1'b1;
                  e_probe_page      = PAGE_W'(PAGES_PER_BLK / 2);
                end
              end
              SCAN_PHASE_SEARCH: begin
                scratch_new.found = found_new;
                scratch_new.step  = scratch.step >> 1;
                if (scratch.step[0]) begin
                  // Every probe is done and found_new + 1 word lines are
                  // programmed. A full record block is still decoded.
                  scratch_new.phase = e_record_chunk ? SCAN_PHASE_DECODE : SCAN_PHASE_PAD;
                  scratch_new.pads  = '0;
                  e_new.wp          = (WP_W'(found_page) << 2) + WP_W'(SECTORS_PER_WL);
                  e_probe           = 1'b1;
                  e_probe_kind      = e_record_chunk ? OPK_SCAN_DECODE : OPK_SCAN_PAD;
                  e_probe_page      = found_page;
                end else begin
                  e_probe      = 1'b1;
                  e_probe_page = (PAGE_W'(probe_next) << 1) + PAGE_W'(probe_next);
                end
              end
              // Padding word lines sit only at the end, at most three. WP
              // stops below them and the chunk is closed.
              SCAN_PHASE_PAD: begin
                if (e_req_q.cev.scan == SCAN_PROGRAMMED) begin
                  scratch_new.pads = scratch.pads + 1'b1;
                  e_new.wp         = WP_W'(scratch_page) << 2;
                  if ((scratch.found == '0) || (scratch.pads == 2'd2)) begin
                    e_new.state = CHUNK_CLOSED;
                    e_final     = 1'b1;
                  end else begin
                    scratch_new.found = scratch.found - 1'b1;
                    e_probe           = 1'b1;
                    e_probe_kind      = OPK_SCAN_PAD;
                    e_probe_page      = scratch_page - PAGE_W'(PAGES_PER_WL);
                  end
                end else if ((scratch.pads != '0) || (&scratch.found)) begin
                  e_new.state = CHUNK_CLOSED;
                  e_final     = 1'b1;
                end else begin
                  scratch_new.phase = SCAN_PHASE_DECODE;
                  e_probe           = 1'b1;
                  e_probe_kind      = OPK_SCAN_DECODE;
                  e_probe_page      = scratch_page;
                end
              end
              default: begin
                // a word line that does not decode still counts as written
                e_new.state = ((e_req_q.cev.scan == SCAN_GOOD) || (e_req_q.cev.scan == SCAN_PROGRAMMED))
                            ? CHUNK_OPEN : CHUNK_CLOSED;
                // A record program cut short leaves the copy below it.
                if (e_record_chunk && (e_req_q.cev.scan != SCAN_GOOD) && (scratch.found != '0)
                    && !scratch.pads[0]) begin
                  scratch_new.found   = scratch.found - 1'b1;
                  scratch_new.pads[0] = 1'b1;
                  e_probe             = 1'b1;
                  e_probe_kind        = OPK_SCAN_DECODE;
                  e_probe_page        = scratch_page - PAGE_W'(PAGES_PER_WL);
                end else begin
                  e_final = 1'b1;
                end
                e_found_wl = (WL_W + 1)'(scratch.found) + (WL_W + 1)'(scratch.pads[0]) + 1'b1;
                e_found_decoded = (e_req_q.cev.scan == SCAN_GOOD);
              end
            endcase
            e_new.wear = 16'(scratch_new);
            if (e_final && e_record_chunk) begin
              e_new.state = CHUNK_OFFLINE;
              e_new.wp    = '0;
            end
            // Chunks of a die that timed out during the rebuild are
            // unknown. They are reported offline and full, so every read of
            // them reports the media error rather than Unwritten.
            if (e_final && e_die_off_q) begin
              e_new.state = CHUNK_OFFLINE;
              e_new.wp    = WP_FULL;
            end
            if (e_final) begin
              e_new.pending       = '0;
              e_new.draining      = 1'b0;
              e_new.rp            = e_new.wp[SECTOR_W-1:0];
              e_new.wear          = '0;
              e_new.win_valid     = 1'b0;
              e_new.win_kept      = 1'b0;
              e_new.window        = '0;
              e_new.reset_pending = 1'b0;
            end
          end
          default: begin
            e_dirty = 1'b0;
          end
        endcase

        // A window kept for an erase goes back once the reset is over. When
        // the erase passed or failed before its start's release came back,
        // that release returns the window instead.
        if ((e_req_q.cev.kind == CEV_ERASE_PASS) || (e_req_q.cev.kind == CEV_ERASE_FAIL)
            || (e_req_q.cev.kind == CEV_RESET_CANCEL)) begin
          if (e_row.win_valid && e_row.win_kept) begin
            e_new.win_valid = 1'b0;
            e_new.win_kept  = 1'b0;
            e_pool          = 1'b1;
          end else if (e_req_q.cev.kind != CEV_RESET_CANCEL) begin
            e_new.win_valid = 1'b0;
          end
        end
      end

      // An erase names the window its chunk held at the reset check, so while
      // the reset is pending the window stays out of the pool, even once
      // sm_wbuf has released it, and the erase can never meet the window
      // attached to another chunk. A release for a row that no longer holds
      // the window answers a release request, and the pool takes it back
      // only when the window is on its books for that unit.
      REQ_RELEASE: begin
        e_pool_window = e_req_q.window;
        if (e_row.win_valid && (e_row.window == e_req_q.window)) begin
          e_dirty = 1'b1;
          if (e_row.reset_pending) begin
            e_new.win_kept = 1'b1;
          end else begin
            e_new.win_valid = 1'b0;
            e_pool          = 1'b1;
          end
        end else begin
          e_pool = 1'b1;
        end
      end

      // Every fetched command has ended, so an open chunk holds no reserved
      // word line and its window only keeps sectors the padding makes safe.
      // Chunks of an offline die take no programs.
      REQ_PAD_WALK: begin
        if ((e_row.state == CHUNK_OPEN) && !e_row.reset_pending && !e_die_off_q) begin
          e_pad       = 1'b1;
          e_dirty     = 1'b1;
          e_new.state = CHUNK_CLOSED;
          e_new.rp    = e_row.wp[SECTOR_W-1:0];
        end
      end

      REQ_PAD_END: begin
        e_dirty = 1'b1;
        if (e_req_q.pad_failed) begin
          e_new.state = CHUNK_OFFLINE;
        end else if ((e_row.state == CHUNK_CLOSED) && e_row.win_valid && !e_row.reset_pending) begin
          e_new.win_valid = 1'b0;
          e_request       = 1'b1;
        end
      end

      // Open chunks of a die gone offline, and free ones with word lines
      // reserved, go offline. A chunk with a reset pending is left to its
      // erase, which fails at the die.
      REQ_OFFLINE: begin
        if (!e_row.reset_pending
            && ((e_row.state == CHUNK_OPEN) || ((e_row.state == CHUNK_FREE) && e_row.win_valid))) begin
          e_new.state = CHUNK_OFFLINE;
          e_dirty     = 1'b1;
        end
      end

      REQ_SCAN_START: begin
        e_new   = '0;
        e_dirty = 1'b1;
        if (e_req_q.scan_offline) begin
          e_new.state = CHUNK_OFFLINE;
          e_final     = 1'b1;
        end else begin
          e_new.state  = CHUNK_FREE;
          e_new.wear   = 16'(scratch_start);
          e_probe      = 1'b1;
          e_probe_kind = OPK_SCAN_MARKER;
          e_probe_page = '0;
        end
      end

      default: begin
      end
    endcase

    e_found = e_final && e_record_chunk && (e_req_q.kind == REQ_EVENT);
    e_offline = (((e_req_q.kind == REQ_EVENT) && (e_req_q.cev.kind != CEV_SCAN_RESULT))
                 || ((e_req_q.kind == REQ_PAD_END) && e_req_q.pad_failed) || (e_req_q.kind == REQ_OFFLINE))
             && (e_new.state == CHUNK_OFFLINE) && (e_row.state != CHUNK_OFFLINE);

    // An open chunk rebuilt without a window is not in its unit's open set,
    // so on an offline die it is shown offline without a row write.
    e_seen_state = e_new.state;
    if (e_die_off_q && (e_new.state == CHUNK_OPEN)) begin
      e_seen_state = CHUNK_OFFLINE;
    end

    e_rsp.state     = e_seen_state;
    e_rsp.wp        = e_new.wp;
    e_rsp.win_valid = e_new.win_valid;
    e_rsp.window    = e_new.window;
    e_rsp.win_new   = e_attach;
  end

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
      .alloc_chunk    (e_req_q.chunk[CHUNK_W-1:0]),
      .walk_pu        (walk_pu_q),
      .walk_valid     (pool_walk_valid),
      .walk_chunk     (pool_walk_chunk),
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
    end else begin
      w_pad_q <= e_valid_q && e_pad;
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
      w_kind_q       <= e_req_q.kind;
      w_chunk_q      <= e_req_q.chunk;
      w_pu_q         <= e_pu_q;
      w_row_q        <= e_new;
      w_rsp_q        <= e_rsp;
      w_probe_kind_q <= e_probe_kind;
      w_probe_page_q <= e_probe_page;
      w_found_wl_q      <= e_found_wl;
      w_found_bad_q     <= e_found_bad;
      w_found_decoded_q <= e_found_decoded;
    end
    if (w_valid_q) begin
      wb_row_q <= w_row_q;
    end
  end

  // The free reaches the die queue within three cycles. A new mark of the
  // chunk needs a new reservation, its host data and a program first, so the
  // free never meets a mark set after the drain.
  assign chunk_sched_mark_free_valid  = w_valid_q && w_mark_free_q;
  assign chunk_sched_mark_free        = w_chunk_q;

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
  logic                      lookup_valid;
  logic [          PU_W-1:0] lookup_pu;
  logic [       CHUNK_W-1:0] lookup_chunk;
  logic                      lookup_ready;
  logic                      answer_valid;
  logic                      answer_offline;
  logic [        NUM_PU-1:0] record_ready;
  logic                      probe_op_valid;
  sm_op_t                    probe_op;
  logic                      probe_op_ready;
  logic                      record_op_valid;
  sm_op_t                    record_op;
  logic                      record_op_ready;
  logic                      record_end_ready;
  logic                      record_idle;
  logic                      end_record;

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
      .end_valid       (sched_chunk_media_end_valid && end_record),
      .op_end          (sched_chunk_media_end),
      .end_ready       (record_end_ready),
      .image           (chunk_bch_record_image),
      .image_generation(chunk_bch_record_generation),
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
      .clk       (clk),
      .rst_n     (rst_n),
      .pad_start (regs_all_ctrl.pad_start),
      .walk_valid(pad_walk_valid),
      .walk_chunk(pad_walk_chunk),
      .walk_ready(pad_walk_ready),
      .pad_valid (w_valid_q && w_pad_q),
      .pad_chunk (w_chunk_q),
      .pad_wp    (w_row_q.wp),
      .done_valid (pad_done_valid),
      .done_chunk (pad_done_chunk),
      .done_failed(pad_done_failed),
      .done_ready (pad_done_ready),
      .op_valid  (pad_op_valid),
      .op        (pad_op),
      .op_ready  (pad_op_ready),
      .end_valid (sched_chunk_media_end_valid && !end_record),
      .op_end    (sched_chunk_media_end),
      .end_ready (pad_end_ready),
      .idle      (pad_idle)
  );

  // OPS TO THE SCHEDULER
  // Probes go ahead of media ops, which only run once the rebuild is over.
  assign chunk_sched_scan_valid = probe_op_valid || record_op_valid || pad_op_valid;
  assign chunk_sched_scan       = probe_op_valid ? probe_op : (record_op_valid ? record_op : pad_op);
  assign probe_op_ready         = sched_chunk_scan_ready && probe_op_valid;
  assign record_op_ready        = sched_chunk_scan_ready && !probe_op_valid;
  assign pad_op_ready           = sched_chunk_scan_ready && !probe_op_valid && !record_op_valid;

  // MEDIA OP ENDS
  assign end_record = (sched_chunk_media_end.op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));
  assign chunk_sched_media_end_ready = end_record ? record_end_ready : pad_end_ready;
  assign chunk_regs_media_idle = record_idle && pad_idle;

  // STUB: the chunk notification ring is not written yet
  assign chunk_log_note_seq      = '0;
  assign chunk_log_note_rd_ready = 1'b1;
  assign chunk_log_note_rd_valid = 1'b0;
  assign chunk_log_note_rd       = '0;
  assign chunk_log_die_offline   = 1'b0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic stub_note_unused;
  assign stub_note_unused = ^{log_chunk_note_rd_valid, log_chunk_note_rd_idx};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
