// Proof harness of the write pointer rule of the chunk table's row update.
module sm_chunk_wp_formal
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input chunk_row_t             start_row,
    input logic       [   WL_W:0] start_wl,       // first erased word line of the start row
    input logic                   start_die_off,
    input logic                   req_valid,
    input logic                   end_doomed,     // a failure or drop ends a doomed word line
    input chunk_req_t             req,
    input logic                   die_off,
    input logic                   can_alloc,
    input logic       [WIN_W-1:0] free_window
);

  localparam int SUM_W = WP_W + 1;

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // ROW UNDER TEST
  // Every request names the one chunk, and E always sees the newest row, as
  // the forwarding of the pipeline gives it.
  chunk_row_t    row_q;
  logic          die_off_q;
  chunk_pre_t    pre;
  chunk_row_t    e_new;
  logic          e_dirty;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_check_rsp_t e_rsp;  // only the status is checked
  logic e_attach, e_request, e_pool, e_final, e_probe, e_pending_fault, e_mark_free, e_found;
  logic e_found_bad, e_found_decoded, e_offline, e_pad, e_note;
  logic           [ WIN_W-1:0] e_pool_window;
  sm_op_kind_e                 e_probe_kind;
  logic           [PAGE_W-1:0] e_probe_page;
  logic           [    WL_W:0] e_found_wl;
  sm_note_cause_e              e_note_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pre = chunk_lookahead(req.check.sector, req.check.run_len, req.cev.wl);

  sm_chunk_update u_dut (
      .e_req          (req),
      .e_pre          (pre),
      .e_row          (row_q),
      .e_die_off      (die_off_q),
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

  logic step;

  assign step = rst_n && req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q     <= start_row;
      die_off_q <= start_die_off;
    end else begin
      if (step && e_dirty) begin
        row_q <= e_new;
      end
      die_off_q <= die_off_q || die_off;
    end
  end

  // REQUEST DECODE
  logic            is_event;
  logic            is_pass;
  logic            is_cut;  // a failure or a drop
  logic            is_erase;
  logic            is_erase_pass;
  logic            is_write_ok;
  logic            is_reset_ok;
  logic [WL_W-1:0] wl;

  assign wl = req.cev.wl;
  assign is_event = (req.kind == REQ_EVENT);
  assign is_pass = is_event && (req.cev.kind == CEV_PROGRAM_PASS);
  assign is_cut = is_event && (req.cev.kind inside {CEV_PROGRAM_FAIL, CEV_RP_RETURN});
  assign is_erase = is_event && (req.cev.kind inside {CEV_ERASE_START, CEV_ERASE_PASS, CEV_ERASE_FAIL});
  assign is_erase_pass = is_event && (req.cev.kind == CEV_ERASE_PASS);
  assign is_write_ok = (req.kind == REQ_CHECK) && (req.check.kind inside {CHK_WRITE, CHK_COPY_DST})
                    && (e_rsp.status == ST_SUCCESS);
  assign is_reset_ok = (req.kind == REQ_CHECK) && (req.check.kind == CHK_RESET) && (e_rsp.status == ST_SUCCESS);

  // RESERVED WORD LINES
  // The shadow counts the passes itself. Word lines base_q up to
  // base_q + live_q - 1 were reserved by accepted writes and have not ended.
  // A doomed word line lies above one that failed or was dropped, so it can
  // only be dropped or fail itself, and its number does not matter to the
  // row. The environment picks which reserved word line a failure or drop
  // ends: a live one by its number, or one of the doomed ones.
  localparam int COUNT_W = WL_W + 1;

  logic [COUNT_W-1:0] base_q;  // next word line to pass
  logic [COUNT_W-1:0] live_q;
  logic [COUNT_W-1:0] doomed_q;
  logic               reset_q;  // a reset was accepted and has not ended
  logic [COUNT_W-1:0] live_top;  // first word line above the live ones
  logic [COUNT_W-1:0] wl_count;

  assign live_top = base_q + live_q;
  assign wl_count = COUNT_W'(wl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q   <= start_wl;
      live_q   <= '0;
      doomed_q <= '0;
      reset_q  <= 1'b0;
    end else if (step) begin
      if (is_write_ok) begin
        live_q <= live_q + COUNT_W'(pre.run_wls);
      end
      if (is_pass) begin
        base_q <= base_q + 1'b1;
        live_q <= live_q - 1'b1;
      end
      if (is_cut && end_doomed) begin
        doomed_q <= doomed_q - 1'b1;
      end
      if (is_cut && !end_doomed) begin
        live_q   <= wl_count - base_q;
        doomed_q <= doomed_q + (live_top - wl_count - 1'b1);
      end
      if (is_erase_pass) begin
        base_q <= '0;
      end
      if (is_reset_ok) begin
        reset_q <= 1'b1;
      end
      if (is_event && (req.cev.kind inside {CEV_ERASE_PASS, CEV_ERASE_FAIL, CEV_RESET_CANCEL})) begin
        reset_q <= 1'b0;
      end
    end
  end

  // START ROW
  // The rebuild leaves a row free, open, closed or offline with RP at WP,
  // on a word line boundary, with nothing reserved and no window.
  always_comb begin
    if (!rst_n) begin
      assume (start_wl <= COUNT_W'(WORDLINES_PER_BLK));
      assume (start_row.wp == WP_W'(SECTORS_PER_WL) * WP_W'(start_wl));
      assume (start_row.rp == start_row.wp[SECTOR_W-1:0]);
      assume ((start_row.state != CHUNK_FREE) || (start_row.wp == '0));
      assume ((start_row.state != CHUNK_OPEN) || (start_row.wp < WP_FULL));
      assume (!start_row.win_valid && !start_row.win_kept && !start_row.reset_pending && !start_row.draining);
      assume (start_row.pending == '0);
    end
  end

  // INPUT CONTRACT
  // What the rest of the controller promises for the requests of one chunk.
  always_comb begin
    if (step) begin
      // the rebuild is not part of the proof
      assume (req.kind != REQ_SCAN_START);
      assume (!(is_event && (req.cev.kind == CEV_SCAN_RESULT)));

      // Each reserved word line ends once. Programs of a chunk run in word
      // line order, and every word line above a failed or dropped one is
      // dropped too, or fails.
      if (is_pass) begin
        assume ((live_q != '0) && (wl_count == base_q));
      end
      if (is_cut && end_doomed) begin
        assume (doomed_q != '0);
      end
      if (is_cut && !end_doomed) begin
        assume ((wl_count >= base_q) && (wl_count < live_top));
      end

      // An erase waits behind every program of its chunk checked before it.
      if (is_erase) begin
        assume (reset_q && (live_q == '0) && (doomed_q == '0));
      end
      if (is_event && (req.cev.kind == CEV_RESET_CANCEL)) begin
        assume (reset_q);
      end

      // The pad walk runs once every fetched command has ended.
      if (req.kind == REQ_PAD_WALK) begin
        assume ((live_q == '0) && (doomed_q == '0));
      end

      // The buffer gives a window back on its own only for a closed chunk
      // whose word lines are all safe, or at the start of an erase.
      if ((req.kind == REQ_RELEASE) && row_q.win_valid && (row_q.window == req.window)) begin
        assume ((row_q.reset_pending || (row_q.state == CHUNK_CLOSED)) && (live_q == '0) && (doomed_q == '0));
      end
    end
  end

  // WRITE POINTER
  // WP never passes the chunk end. It moves only on a program pass, by
  // exactly the word line that passed, which must start at WP, or back to 0
  // when an erase passes. A write is accepted only right above the word
  // lines already reserved, so every pass is of a word line that an
  // accepted write reserved at WP.
  always_comb begin
    if (step) begin
      assert (e_new.wp <= WP_FULL);
      if (e_new.wp != row_q.wp) begin
        assert ((is_pass && (e_new.wp == row_q.wp + WP_W'(SECTORS_PER_WL)))
                || (is_erase_pass && (e_new.wp == '0)));
      end
      if (is_pass) begin
        assert (row_q.wp == WP_W'(SECTORS_PER_WL) * WP_W'(wl));
      end
      if (is_write_ok) begin
        assert (!row_q.draining && (doomed_q == '0)
                && (SUM_W'(req.check.sector) == SUM_W'(SECTORS_PER_WL) * SUM_W'(live_top)));
      end
    end
  end

  // HELPERS
  // Facts about the row and the shadow that make the induction close.
  always_comb begin
    if (rst_n) begin
      assert (row_q.wp == WP_W'(SECTORS_PER_WL) * WP_W'(base_q));
      assert (SUM_W'(base_q) + SUM_W'(live_q) + SUM_W'(doomed_q) <= SUM_W'(WORDLINES_PER_BLK));
      assert (row_q.pending == live_q + doomed_q);
      assert (reset_q == row_q.reset_pending);
      if (row_q.state == CHUNK_CLOSED) begin
        assert ((live_q == '0) && (doomed_q == '0));
      end
      if (row_q.state == CHUNK_FREE) begin
        assert (base_q == '0);
      end
      if (row_q.win_valid && row_q.win_kept) begin
        assert (row_q.reset_pending && (live_q == '0) && (doomed_q == '0));
      end
      if ((row_q.state != CHUNK_OFFLINE) && !die_off_q && !row_q.draining) begin
        assert (doomed_q == '0);
        if (row_q.win_valid) begin
          assert (SUM_W'(row_q.rp) == SUM_W'(SECTORS_PER_WL) * SUM_W'(live_top));
        end else begin
          assert (live_q == '0);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (step) begin
      cover (is_pass && (e_new.wp == WP_FULL));
      cover (is_pass && row_q.draining && (e_new.pending == '0));
      cover (is_write_ok && (live_q != '0));
      cover (is_erase_pass && (row_q.wp != '0));
      cover (is_write_ok && row_q.win_valid && (row_q.wp != '0) && (live_q == '0) && (base_q != '0));
    end
  end

endmodule
