// Row update of the chunk table pipeline, one request a cycle.
module sm_chunk_update
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input chunk_req_t             e_req,
    input chunk_pre_t             e_pre,
    input chunk_row_t             e_row,       // newest copy of the row
    input logic                   e_die_off,   // the unit's die is offline
    input logic                   can_alloc,
    input logic       [WIN_W-1:0] free_window,

    output chunk_row_t e_new,
    output logic e_dirty,
    output sm_check_rsp_t e_rsp,
    output logic e_attach,
    output logic e_request,  // ask sm_wbuf to release the row's window
    output logic e_pool,  // window back to the pool
    output logic [WIN_W-1:0] e_pool_window,
    output logic e_final,
    output logic e_probe,
    output sm_op_kind_e e_probe_kind,
    output logic [PAGE_W-1:0] e_probe_page,
    output logic e_pending_fault,  // a program ended with no word line pending
    output logic e_mark_free,
    output logic e_found,  // a record chunk's probes ended
    output logic [WL_W:0] e_found_wl,
    output logic e_found_bad,
    output logic e_found_decoded,
    output logic e_offline,  // the row went offline at run time
    output logic e_pad,  // the row was closed for padding
    output logic e_note,  // the row went offline without a host request
    output sm_note_cause_e e_note_cause
);

  logic            e_record_chunk;
  sm_chunk_state_e e_seen_state;  // state the host sees
  logic            e_rebuilt_offline;

  assign e_record_chunk = (e_req.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));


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
    programmed          = (e_req.cev.scan != SCAN_ERASED);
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

    case (e_req.kind)
      REQ_CHECK: begin
        case (e_req.check.kind)
          CHK_READ: begin
            if (e_row.reset_pending || ((SECTOR_W + 1)'(e_req.check.sector) >= e_row.wp)) begin
              e_rsp.status = ST_UNWRITTEN;
            end
          end
          CHK_WRITE, CHK_COPY_DST: begin
            if ((e_row.state == CHUNK_OFFLINE) || e_die_off) begin
              e_rsp.status = ST_OFFLINE_CHUNK;
            end else if (e_row.reset_pending || (e_row.state == CHUNK_CLOSED) || e_row.draining) begin
              e_rsp.status = ST_WRITE_NEXT_UNIT;
            end else if ((e_req.check.sector != rp_now) || !e_pre.run_ok) begin
              e_rsp.status = ST_WRITE_NEXT_UNIT;
            end else if (!e_row.win_valid && !can_alloc) begin
              e_rsp.status = ST_TOO_MANY_OPEN;
            end else begin
              e_new.rp      = e_pre.run_end;
              e_new.pending = e_row.pending + (WL_W + 1)'(e_pre.run_wls);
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
            if (e_row.reset_pending || (e_row.state == CHUNK_OFFLINE) || e_die_off) begin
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
        case (e_req.cev.kind)
          CEV_PROGRAM_PASS: begin
            if (e_pre.wl_end > e_row.wp) begin
              e_new.wp = e_pre.wl_end;
            end
            if ((e_row.state == CHUNK_FREE) || (e_row.state == CHUNK_OPEN)) begin
              e_new.state = (e_pre.wl_end == WP_FULL) ? CHUNK_CLOSED : CHUNK_OPEN;
            end
            e_new.pending   = pending_left;
            e_pending_fault = (e_row.pending == '0);
            e_mark_free     = e_row.draining && (pending_left == '0);
          end
          CEV_PROGRAM_FAIL: begin
            e_new.state     = CHUNK_OFFLINE;
            e_new.pending   = pending_left;
            e_pending_fault = (e_row.pending == '0);
            e_mark_free     = (pending_left == '0);
          end
          CEV_ERASE_START: begin
            // sm_wbuf releases the window now; drop it from the row at once
            // so a late release can never meet a window attached after the erase
            e_new.win_valid = 1'b0;
          end
          // A drain whose mark free is still out stays until its end comes
          // back, so the erase keeps it.
          CEV_ERASE_PASS: begin
            e_new.state         = CHUNK_FREE;
            e_new.wp            = '0;
            e_new.rp            = '0;
            e_new.pending       = '0;
            e_new.draining      = e_row.draining && (e_row.pending == '0);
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
            e_new.draining  = 1'b1;
            e_mark_free     = (pending_left == '0);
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
                if (e_req.cev.scan == SCAN_MARKER_SET) begin
                  e_new.state = CHUNK_OFFLINE;
                  e_final     = 1'b1;
                  e_found_bad = 1'b1;
                end else if (e_req.cev.scan == SCAN_ERASED) begin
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
                if (e_req.cev.scan == SCAN_PROGRAMMED) begin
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
                e_new.state = ((e_req.cev.scan == SCAN_GOOD) || (e_req.cev.scan == SCAN_PROGRAMMED))
                            ? CHUNK_OPEN : CHUNK_CLOSED;
                // A record program cut short leaves the copy below it.
                if (e_record_chunk && (e_req.cev.scan != SCAN_GOOD) && (scratch.found != '0)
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
                e_found_decoded = (e_req.cev.scan == SCAN_GOOD);
              end
            endcase
            e_new.wear = 16'(scratch_new);
            // Chunks of a die that timed out during the rebuild are
            // unknown. They are reported offline and full, so every read of
            // them reports the media error rather than Unwritten. The record
            // chunks stay at WP 0 even then, because the host never reads them.
            if (e_final && e_record_chunk) begin
              e_new.state = CHUNK_OFFLINE;
              e_new.wp    = '0;
            end else if (e_final && e_die_off) begin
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

        // The drain ends only when sm_sched has dropped the chunk's mark
        // (REQ_DRAIN_END), so a word line reserved after the drain can never
        // set a mark that a late free then clears.
        if (e_mark_free) begin
          e_new.draining = 1'b1;
        end

        // A window kept for an erase goes back once the reset is over. When
        // the erase passed or failed before its start's release came back,
        // that release returns the window instead.
        if ((e_req.cev.kind == CEV_ERASE_PASS) || (e_req.cev.kind == CEV_ERASE_FAIL)
            || (e_req.cev.kind == CEV_RESET_CANCEL)) begin
          if (e_row.win_valid && e_row.win_kept) begin
            e_new.win_valid = 1'b0;
            e_new.win_kept  = 1'b0;
            e_pool          = 1'b1;
          end else if (e_req.cev.kind != CEV_RESET_CANCEL) begin
            e_new.win_valid = 1'b0;
          end
        end

        // The walk of an offline unit may have passed the row already, for
        // example while its reset was pending, so no event leaves it open.
        if (e_die_off && (e_req.cev.kind != CEV_SCAN_RESULT) && (e_new.state == CHUNK_OPEN)
            && !e_new.reset_pending) begin
          e_new.state = CHUNK_OFFLINE;
        end
      end

      // An erase names the window its chunk held at the reset check, so while
      // the reset is pending the window stays out of the pool, even once
      // sm_wbuf has released it, and the erase can never meet the window
      // attached to another chunk. A release for a row that no longer holds
      // the window answers a release request, and the pool takes it back
      // only when the window is on its books for that unit.
      REQ_RELEASE: begin
        e_pool_window = e_req.window;
        if (e_row.win_valid && (e_row.window == e_req.window)) begin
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

      REQ_DRAIN_END: begin
        if (e_row.draining && (e_row.pending == '0)) begin
          e_new.rp       = e_row.wp[SECTOR_W-1:0];
          e_new.draining = 1'b0;
          e_dirty        = 1'b1;
        end
      end

      // Every fetched command has ended, so an open chunk holds no reserved
      // word line and its window only keeps sectors the padding makes safe.
      // Chunks of an offline die take no programs.
      REQ_PAD_WALK: begin
        if ((e_row.state == CHUNK_OPEN) && !e_row.reset_pending && !e_die_off) begin
          e_pad       = 1'b1;
          e_dirty     = 1'b1;
          e_new.state = CHUNK_CLOSED;
          e_new.rp    = e_row.wp[SECTOR_W-1:0];
        end
      end

      REQ_PAD_END: begin
        e_dirty = 1'b1;
        if (e_req.pad_failed) begin
          e_new.state = CHUNK_OFFLINE;
        end else if ((e_row.state == CHUNK_CLOSED) && e_row.win_valid && !e_row.reset_pending) begin
          e_new.win_valid = 1'b0;
          e_request       = 1'b1;
        end
      end

      // Every row of a die gone offline passes here once. Open chunks and
      // free ones with word lines reserved go offline. A chunk with a reset
      // pending is left to its erase, which fails at the die.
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
        // A chunk of a retired unit is unknown, so it is reported full and
        // every read of it goes to the die.
        if (e_req.scan_offline) begin
          e_new.state = CHUNK_OFFLINE;
          e_final     = 1'b1;
          if (e_req.scan_unknown) begin
            e_new.wp = WP_FULL;
            e_new.rp = WP_FULL[SECTOR_W-1:0];
          end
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

    e_found = e_final && e_record_chunk && (e_req.kind == REQ_EVENT);
    e_offline = (((e_req.kind == REQ_EVENT) && (e_req.cev.kind != CEV_SCAN_RESULT))
                 || ((e_req.kind == REQ_PAD_END) && e_req.pad_failed) || (e_req.kind == REQ_OFFLINE))
             && (e_new.state == CHUNK_OFFLINE) && (e_row.state != CHUNK_OFFLINE);

    // NOTIFICATION
    // Factory bad blocks and the record chunks are left out. Once the die has
    // timed out, every chunk it takes offline is put down to the timeout.
    e_rebuilt_offline = e_final && (e_new.state == CHUNK_OFFLINE) && !e_found_bad && !e_record_chunk;
    e_note = e_offline || e_rebuilt_offline;
    if (e_rebuilt_offline) begin
      e_note_cause = NOTE_REBUILD;
    end else if (e_die_off || (e_req.kind == REQ_OFFLINE)) begin
      e_note_cause = NOTE_DIE_TIMEOUT;
    end else if ((e_req.kind == REQ_EVENT) && (e_req.cev.kind == CEV_ERASE_FAIL)) begin
      e_note_cause = NOTE_ERASE_FAIL;
    end else begin
      e_note_cause = NOTE_PROGRAM_FAIL;
    end

    // An open row of an offline unit that the walk has not reached yet is
    // already shown offline.
    e_seen_state = e_new.state;
    if (e_die_off && (e_new.state == CHUNK_OPEN)) begin
      e_seen_state = CHUNK_OFFLINE;
    end

    e_rsp.state     = e_seen_state;
    e_rsp.wp        = e_new.wp;
    e_rsp.win_valid = e_new.win_valid;
    e_rsp.window    = e_new.window;
    e_rsp.win_new   = e_attach;
  end

endmodule
