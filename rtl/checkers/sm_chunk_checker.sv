// Assertions on the chunk table's handshakes and its update rules.
module sm_chunk_checker
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scan_start,
    input logic chunk_regs_scan_done,

    input logic                              vector_chunk_chk_valid,
    input sm_check_req_t                     vector_chunk_chk,
    input logic                              chunk_vector_chk_ready,
    input logic                              chunk_vector_rsp_valid,
    input logic            [   STATUS_W-1:0] rsp_status,
    input logic            [     SECTOR_W:0] rsp_wp,
    input logic                              rsp_win_valid,
    input logic                              rsp_win_new,
    input logic                              recover_chunk_ev_valid,
    input sm_chunk_event_t                   recover_chunk_ev,
    input logic                              chunk_recover_ev_ready,
    input logic                              chunk_wbuf_attach_valid,
    input sm_window_t                        chunk_wbuf_attach,
    input logic                              wbuf_chunk_attach_ready,
    input logic                              wbuf_chunk_release_valid,
    input sm_window_t                        wbuf_chunk_release,
    input logic                              chunk_wbuf_release_ready,
    input logic                              chunk_sched_scan_valid,
    input sm_op_t                            chunk_sched_scan,
    input logic                              sched_chunk_scan_ready,
    input logic                              admin_chunk_rd_valid,
    input logic            [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    input logic                              chunk_admin_rd_ready,
    input logic                              chunk_admin_rd_valid,
    input logic                              recover_chunk_offline_valid,
    input logic            [      DIE_W-1:0] recover_chunk_offline_die,
    input logic                              chunk_recover_offline_ready,
    input logic                              media_end_valid,              // slice output
    input sm_op_end_t                        media_end,
    input logic                              media_end_ready,

    // pipeline
    input logic                   s0_issue,
    input logic [       PU_W-1:0] s0_pu,
    input logic [    CHUNK_W-1:0] s0_row,
    input logic                   s0_walk,
    input logic                   s1_valid,
    input logic [     NUM_PU-1:0] die_offline,
    input logic                   e_open_left,        // the row leaves E open with no reset pending
    input logic                   e_valid,
    input logic                   e_is_program_pass,
    input logic                   e_is_erase_pass,
    input logic                   e_row_offline,
    input logic                   e_is_scan,
    input logic                   e_is_scan_result,
    input logic                   e_final,            // the row got its rebuilt value
    input logic [     SECTOR_W:0] e_wp_old,
    input logic [       WL_W-1:0] e_wl,               // word line of an event
    input logic [   SECTOR_W-1:0] e_sector,           // sector of a check
    input logic [         WL_W:0] e_pending_old,
    input logic                   e_is_erase_event,   // erase start, pass or fail
    input logic [     SECTOR_W:0] e_wp_new,
    input logic [   SECTOR_W-1:0] e_rp_old,
    input logic [   SECTOR_W-1:0] e_rp_new,
    input logic [         WL_W:0] e_pending_new,
    input logic                   e_pending_fault,
    input logic                   e_write_ok,
    input logic                   e_draining,
    input logic                   e_pending_zero,     // the row as E read it has nothing pending
    input logic                   e_is_drain_end,
    input logic                   e_die_off,
    input logic                   e_alloc,
    input logic                   e_can_alloc,
    input logic                   e_release,
    input logic [      WIN_W-1:0] e_release_window,
    input logic                   e_reset_armed,
    input logic [      WIN_W-1:0] e_armed_window,
    input logic                   e_reset_end,
    input logic [CHUNK_IDX_W-1:0] e_chunk,
    input logic [      WIN_W-1:0] e_alloc_window,
    input logic                   attach_push,
    input logic                   attach_room,
    input logic                   probe_push,
    input logic                   probe_room,
    input logic                   e_note,
    input logic                   e_new_offline,
    input logic                   e_went_offline      // a written row changed to offline
);

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_check_req_t)),
      .NAME ("vector_chunk_chk")
  ) u_chk_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_chunk_chk_valid),
      .ready  (chunk_vector_chk_ready),
      .payload(vector_chunk_chk)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_chunk_event_t)),
      .NAME ("recover_chunk_ev")
  ) u_ev_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_chunk_ev_valid),
      .ready  (chunk_recover_ev_ready),
      .payload(recover_chunk_ev)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_window_t)),
      .NAME ("chunk_wbuf_attach")
  ) u_attach_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chunk_wbuf_attach_valid),
      .ready  (wbuf_chunk_attach_ready),
      .payload(chunk_wbuf_attach)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("chunk_media_end_slice")
  ) u_media_end_slice_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (media_end_valid),
      .ready  (media_end_ready),
      .payload(media_end)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_window_t)),
      .NAME ("wbuf_chunk_release")
  ) u_release_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wbuf_chunk_release_valid),
      .ready  (chunk_wbuf_release_ready),
      .payload(wbuf_chunk_release)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("chunk_sched_scan")
  ) u_scan_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chunk_sched_scan_valid),
      .ready  (sched_chunk_scan_ready),
      .payload(chunk_sched_scan)
  );

  sm_hs_checker #(
      .WIDTH(CHUNK_IDX_W),
      .NAME ("admin_chunk_rd")
  ) u_admin_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_chunk_rd_valid),
      .ready  (chunk_admin_rd_ready),
      .payload(admin_chunk_rd_idx)
  );

  sm_hs_checker #(
      .WIDTH(DIE_W),
      .NAME ("recover_chunk_offline")
  ) u_offline_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_chunk_offline_valid),
      .ready  (chunk_recover_offline_ready),
      .payload(recover_chunk_offline_die)
  );

  // ONE ANSWER PER REQUEST
  logic [3:0] checks_open_q;
  logic [3:0] reads_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_open_q <= '0;
      reads_open_q  <= '0;
    end else begin
      checks_open_q <= checks_open_q + 4'(vector_chunk_chk_valid && chunk_vector_chk_ready)
                     - 4'(chunk_vector_rsp_valid);
      reads_open_q  <= reads_open_q + 4'(admin_chunk_rd_valid && chunk_admin_rd_ready)
                     - 4'(chunk_admin_rd_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) chunk_vector_rsp_valid |-> (checks_open_q != '0))
  else $error("check answered that was never asked");

  assert property (@(posedge clk) disable iff (!rst_n) checks_open_q <= 4'd8)
  else $error("check answers fall behind the pipeline depth");

  assert property (@(posedge clk) disable iff (!rst_n) chunk_admin_rd_valid |-> (reads_open_q != '0))
  else $error("admin read answered that was never asked");

  // ANSWER CONTENTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_vector_rsp_valid && rsp_win_new |-> rsp_win_valid && (rsp_status == ST_SUCCESS))
  else $error("window attached to a failed write check");

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_vector_rsp_valid |-> (rsp_wp <= (SECTOR_W + 1)'(SECTORS_PER_CHUNK)))
  else $error("write pointer past the chunk end");

  // WRITE POINTER
  // It moves by one word line on a passed program, back to 0 on a passed
  // erase, and anywhere only while the scan rebuilds the row. A program
  // passes only at WP, and a write is reserved only right above the word
  // lines already pending, so WP moves only by accepted writes at it.
  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && (e_wp_new != e_wp_old)
                   |-> (e_is_program_pass && (e_wp_new == e_wp_old + (SECTOR_W + 1)'(SECTORS_PER_WL)))
                    || (e_is_erase_pass && (e_wp_new == '0)) || e_is_scan)
  else $error("write pointer moved from %0d to %0d outside a program pass", e_wp_old, e_wp_new);

  assert property (@(posedge clk) disable iff (!rst_n) e_valid |-> (e_wp_new <= (SECTOR_W + 1)'(SECTORS_PER_CHUNK)))
  else $error("write pointer of chunk 0x%0h set past the chunk end", e_chunk);

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_is_program_pass |-> (e_wp_old == (SECTOR_W + 1)'(SECTORS_PER_WL) * (SECTOR_W + 1)'(e_wl)))
  else $error("word line %0d of chunk 0x%0h passed with WP at %0d", e_wl, e_chunk, e_wp_old);

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_write_ok
                   |-> ((SECTOR_W + 2)'(e_sector)
                        == (SECTOR_W + 2)'(e_wp_old) + (SECTOR_W + 2)'(SECTORS_PER_WL) * (SECTOR_W + 2)'(e_pending_old)))
  else
    $error(
        "write at sector %0d of chunk 0x%0h reserved with WP %0d and %0d word lines pending",
        e_sector,
        e_chunk,
        e_wp_old,
        e_pending_old
    );

  // An erase is queued behind every program of its chunk checked before it.
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_is_erase_event |-> (e_pending_old == '0))
  else $error("erase event on chunk 0x%0h with word lines pending", e_chunk);

  // A chunk that went offline is never erased, so it cannot come back free.
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_is_erase_pass |-> !e_row_offline)
  else $error("erase passed on offline chunk 0x%0h", e_chunk);

  // RESERVATION POINTER AFTER A DROP
  // RP goes back only once nothing reserved is pending, and then to WP, so
  // it never moves back over a reservation.
  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && (e_rp_new < e_rp_old) && !e_is_erase_pass && !e_is_scan
                   |-> (e_pending_new == '0) && ((SECTOR_W + 1)'(e_rp_new) == e_wp_new))
  else $error("RP moved back from %0d to %0d with word lines pending", e_rp_old, e_rp_new);

  assert property (@(posedge clk) disable iff (!rst_n) e_valid |-> !e_pending_fault)
  else $error("program end on a chunk with no word line pending");

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_write_ok |-> !e_draining && !e_die_off)
  else $error("write reserved on a draining chunk or an offline die");

  // A drain end answers a mark free, which only a draining row with nothing
  // pending sends, and the row stays so until the drain end.
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_is_drain_end |-> e_draining && e_pending_zero)
  else
    $error(
        "drain end for chunk %0h, which is not draining or still has word lines pending", e_chunk
    );

  // WINDOWS
  logic [NUM_WINDOWS-1:0] window_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_used_q <= '0;
    end else begin
      if (e_valid && e_alloc) begin
        window_used_q[e_alloc_window] <= 1'b1;
      end
      if (e_valid && e_release) begin
        window_used_q[e_release_window] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_alloc |-> !e_die_off)
  else $error("window attached on an offline die");

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_alloc |-> e_can_alloc)
  else $error("window taken with none to give");

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_alloc |-> !window_used_q[e_alloc_window])
  else $error("window %0d given out twice", e_alloc_window);

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_release |-> window_used_q[e_release_window])
  else $error("window %0d released while free", e_release_window);

  // An erase op carries the window its chunk held at the reset check and
  // releases it when the erase starts. Until the reset is over that window
  // must not be given to another chunk.
  logic [NUM_WINDOWS-1:0]                  armed_q;
  logic [NUM_WINDOWS-1:0][CHUNK_IDX_W-1:0] armed_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (e_valid && e_reset_end && armed_q[w] && (armed_chunk_q[w] == e_chunk)) begin
          armed_q[w] <= 1'b0;
        end
      end
      if (e_valid && e_reset_armed) begin
        armed_q[e_armed_window] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid && e_reset_armed) begin
      armed_chunk_q[e_armed_window] <= e_chunk;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_release && armed_q[e_release_window]
                   |-> e_reset_end && (armed_chunk_q[e_release_window] == e_chunk))
  else $error("window %0d back in the pool while an erase still names it", e_release_window);

  // QUEUES
  assert property (@(posedge clk) disable iff (!rst_n) attach_push |-> attach_room)
  else $error("attach queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) probe_push |-> probe_room)
  else $error("scan probe queue overflow");

  // NOTIFICATIONS
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_note |-> e_new_offline)
  else $error("notification for chunk %0h, which is not offline", e_chunk);

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_went_offline && !e_is_scan |-> e_note)
  else $error("chunk %0h taken offline without a notification", e_chunk);

  // DIE OFFLINE WALK
  // Once its die is offline, every row of the unit passes the pipeline in
  // order, once. From its walk request on, the row is never open without a
  // reset pending, so every open chunk of the die goes offline.
  logic [NUM_PU-1:0] walked_q;  // whole unit walked
  logic              walk_on_q;
  logic [  PU_W-1:0] walk_pu_q;
  logic [ CHUNK_W:0] walk_next_q;
  logic              s0_walked;
  logic              s1_walked_q;
  logic              e_walked_q;

  assign s0_walked = walked_q[s0_pu] || s0_walk
                  || (walk_on_q && (walk_pu_q == s0_pu) && ((CHUNK_W + 1)'(s0_row) < walk_next_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q    <= '0;
      walk_on_q   <= 1'b0;
      walk_pu_q   <= '0;
      walk_next_q <= '0;
      s1_walked_q <= 1'b0;
      e_walked_q  <= 1'b0;
    end else begin
      if (s0_issue && s0_walk) begin
        walk_pu_q   <= s0_pu;
        walk_next_q <= (CHUNK_W + 1)'(s0_row) + 1'b1;
        walk_on_q   <= (s0_row != CHUNK_W'(CHUNKS_PER_PU - 1));
        if (s0_row == CHUNK_W'(CHUNKS_PER_PU - 1)) begin
          walked_q[s0_pu] <= 1'b1;
        end
      end
      if (s0_issue) begin
        s1_walked_q <= s0_walked;
      end
      if (s1_valid) begin
        e_walked_q <= s1_walked_q;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) s0_issue && s0_walk |-> die_offline[s0_pu])
  else $error("walk of unit %0d, whose die is not offline", s0_pu);

  assert property (@(posedge clk) disable iff (!rst_n) s0_issue && s0_walk |-> !walked_q[s0_pu])
  else $error("unit %0d walked twice", s0_pu);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s0_issue && s0_walk |-> (walk_on_q ? ((s0_pu == walk_pu_q) && ((CHUNK_W + 1)'(s0_row) == walk_next_q))
                                                      : (s0_row == '0)))
  else $error("walk skipped to row %0d of unit %0d", s0_row, s0_pu);

  assert property (@(posedge clk) disable iff (!rst_n) s0_issue && s0_walk |-> chunk_regs_scan_done)
  else $error("walk before the rebuild has written the rows");

  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_walked_q |-> !e_open_left)
  else $error("chunk 0x%0h left open after its die's walk", e_chunk);

  // SCAN
  assert property (@(posedge clk) disable iff (!rst_n) chunk_regs_scan_done |=> chunk_regs_scan_done)
  else $error("scan done dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_sched_scan_valid |-> ((chunk_sched_scan.dest == DEST_SCAN) && !chunk_regs_scan_done)
                                           || (chunk_sched_scan.dest == DEST_MEDIA))
  else $error("scan probe outside the scan");

  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !chunk_regs_scan_done)
  else $error("second scan start");

  // REBUILT ROWS
  // The record chunks end offline at WP 0 even when their die timed out.
  // Every other chunk whose probes end on a timed-out die is offline and full.
  logic e_record_chunk;

  assign e_record_chunk = (e_chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_is_scan_result && e_final && e_record_chunk |-> e_new_offline && (e_wp_new == '0))
  else $error("record chunk 0x%0h rebuilt with WP %0d", $sampled(e_chunk), $sampled(e_wp_new));

  assert property (@(posedge clk) disable iff (!rst_n)
                   e_valid && e_is_scan_result && e_final && e_die_off && !e_record_chunk
                   |-> e_new_offline && (e_wp_new == (SECTOR_W + 1)'(SECTORS_PER_CHUNK)))
  else
    $error(
        "chunk 0x%0h of a timed-out die rebuilt with WP %0d", $sampled(e_chunk), $sampled(e_wp_new)
    );

endmodule

bind sm_chunk sm_chunk_checker u_chunk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .scan_start(regs_all_ctrl.scan_start),
    .chunk_regs_scan_done(chunk_regs_scan_done),
    .vector_chunk_chk_valid(vector_chunk_chk_valid),
    .vector_chunk_chk(vector_chunk_chk),
    .chunk_vector_chk_ready(chunk_vector_chk_ready),
    .chunk_vector_rsp_valid(chunk_vector_rsp_valid),
    .rsp_status(chunk_vector_rsp.status),
    .rsp_wp(chunk_vector_rsp.wp),
    .rsp_win_valid(chunk_vector_rsp.win_valid),
    .rsp_win_new(chunk_vector_rsp.win_new),
    .recover_chunk_ev_valid(recover_chunk_ev_valid),
    .recover_chunk_ev(recover_chunk_ev),
    .chunk_recover_ev_ready(chunk_recover_ev_ready),
    .chunk_wbuf_attach_valid(chunk_wbuf_attach_valid),
    .chunk_wbuf_attach(chunk_wbuf_attach),
    .wbuf_chunk_attach_ready(wbuf_chunk_attach_ready),
    .wbuf_chunk_release_valid(wbuf_chunk_release_valid),
    .wbuf_chunk_release(wbuf_chunk_release),
    .chunk_wbuf_release_ready(chunk_wbuf_release_ready),
    .chunk_sched_scan_valid(chunk_sched_scan_valid),
    .chunk_sched_scan(chunk_sched_scan),
    .sched_chunk_scan_ready(sched_chunk_scan_ready),
    .admin_chunk_rd_valid(admin_chunk_rd_valid),
    .admin_chunk_rd_idx(admin_chunk_rd_idx),
    .chunk_admin_rd_ready(chunk_admin_rd_ready),
    .chunk_admin_rd_valid(chunk_admin_rd_valid),
    .recover_chunk_offline_valid(recover_chunk_offline_valid),
    .recover_chunk_offline_die(recover_chunk_offline_die),
    .chunk_recover_offline_ready(chunk_recover_offline_ready),
    .media_end_valid(media_end_valid),
    .media_end(media_end),
    .media_end_ready(media_end_ready),
    .s0_issue(s0_issue),
    .s0_pu(s0_pu),
    .s0_row(s0_req.chunk[sm_pkg::CHUNK_W-1:0]),
    .s0_walk(s0_req.kind == sm_chunk_pkg::REQ_OFFLINE),
    .s1_valid(s1_valid_q),
    .die_offline(die_offline_q),
    .e_open_left((e_new.state == sm_pkg::CHUNK_OPEN) && !e_new.reset_pending),
    .e_valid(e_valid_q),
    .e_is_program_pass((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && (e_req_q.cev.kind == sm_pkg::CEV_PROGRAM_PASS)),
    .e_is_erase_pass((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && (e_req_q.cev.kind == sm_pkg::CEV_ERASE_PASS)),
    .e_row_offline(e_row.state == sm_pkg::CHUNK_OFFLINE),
    .e_is_scan               ((e_req_q.kind == sm_chunk_pkg::REQ_SCAN_START)
                            || ((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && (e_req_q.cev.kind == sm_pkg::CEV_SCAN_RESULT))),
    .e_is_scan_result((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && (e_req_q.cev.kind == sm_pkg::CEV_SCAN_RESULT)),
    .e_final(e_final),
    .e_wp_old(e_row.wp),
    .e_wl(e_req_q.cev.wl),
    .e_sector(e_req_q.check.sector),
    .e_pending_old(e_row.pending),
    .e_is_erase_event        ((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && ((e_req_q.cev.kind == sm_pkg::CEV_ERASE_START)
                            || (e_req_q.cev.kind == sm_pkg::CEV_ERASE_PASS) || (e_req_q.cev.kind == sm_pkg::CEV_ERASE_FAIL))),
    .e_wp_new(e_new.wp),
    .e_rp_old(e_row.rp),
    .e_rp_new(e_new.rp),
    .e_pending_new(e_new.pending),
    .e_pending_fault(e_pending_fault),
    .e_write_ok              ((e_req_q.kind == sm_chunk_pkg::REQ_CHECK) && ((e_req_q.check.kind == sm_pkg::CHK_WRITE)
                            || (e_req_q.check.kind == sm_pkg::CHK_COPY_DST)) && (e_rsp.status == sm_pkg::ST_SUCCESS)),
    .e_draining(e_row.draining),
    .e_pending_zero(e_row.pending == '0),
    .e_is_drain_end(e_req_q.kind == sm_chunk_pkg::REQ_DRAIN_END),
    .e_die_off(e_die_off_q),
    .e_alloc(e_attach),
    .e_can_alloc(can_alloc),
    .e_release(e_pool),
    .e_release_window(e_pool_window),
    .e_reset_armed           ((e_req_q.kind == sm_chunk_pkg::REQ_CHECK) && (e_req_q.check.kind == sm_pkg::CHK_RESET)
                            && (e_rsp.status == sm_pkg::ST_SUCCESS) && e_new.win_valid),
    .e_armed_window(e_new.window),
    .e_reset_end             ((e_req_q.kind == sm_chunk_pkg::REQ_EVENT) && ((e_req_q.cev.kind == sm_pkg::CEV_ERASE_PASS)
                            || (e_req_q.cev.kind == sm_pkg::CEV_ERASE_FAIL) || (e_req_q.cev.kind == sm_pkg::CEV_RESET_CANCEL))),
    .e_chunk(e_req_q.chunk),
    .e_alloc_window(free_window),
    .attach_push(w_valid_q && w_to_wbuf_q),
    .attach_room(u_attach.in_ready),
    .probe_push(w_valid_q && w_probe_q),
    .probe_room(u_scan.u_probe.in_ready),
    .e_note(e_note),
    .e_new_offline(e_new.state == sm_pkg::CHUNK_OFFLINE),
    .e_went_offline(e_dirty && (e_new.state == sm_pkg::CHUNK_OFFLINE) && (e_row.state != sm_pkg::CHUNK_OFFLINE))
);
