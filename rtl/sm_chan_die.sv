// Op steps of one die: commands, status polls, busy limit and the done report.
module sm_chan_die
  import sm_pkg::*;
  import sm_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the read guard and the retry count belong to sched and recover
    /* verilator lint_off UNUSEDSIGNAL */
    input sm_vendor_cfg_t vendor,
    /* verilator lint_on UNUSEDSIGNAL */

    // OP FROM SCHED
    input  logic        op_valid,
    input  sm_op_t      op_in,
    input  sm_op_pair_t pair_in,
    output logic        op_ready,

    // SEQUENCER
    output sm_die_req_t        req,
    output sm_op_t             op,
    output sm_op_pair_t        pair,
    input  logic               seq_grant,
    input  logic               seq_done,
    input  logic        [15:0] seq_word,   // status byte in [7:0], or the scan word

    // PROGRAM DATA STREAM
    output logic stream_req,
    input  logic stream_grant,

    // DONE REPORT
    // For a read, done.programmed tells whether its data has been moved.
    output logic        done_valid,
    output sm_op_done_t done,
    input  logic        done_ready,

    output logic pair_started,  // a pair's final confirm went out
    output logic busy           // op in progress
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,     // op taken, first step chosen next cycle
    ST_SETF,     // read offset before a retry read
    ST_ARRAY,    // page read or erase command
    ST_PROG,     // one page of the word line
    ST_WAIT,     // die busy, status polls
    ST_XFER,     // data out
    ST_RESTORE,  // read offset back to nominal
    ST_FINISH,   // done report waits for its register
    ST_PARTNER   // done report of a pair's plane 1 op
  } state_e;

  typedef enum logic [2:0] {
    WAIT_INIT,    // first op after reset
    WAIT_SETF,
    WAIT_ARRAY,
    WAIT_PROG,
    WAIT_RESTORE
  } wait_e;

  localparam int POLL_W = 16;
  localparam int BUSY_W = 24;

  state_e                     state_q;
  wait_e                      wait_q;
  sm_op_t                     op_q;
  sm_op_pair_t                pair_q;
  logic                       plane_q;  // pair: plane 1 part of the step
  logic                       granted_q;  // sequence running on the bus
  logic          [       1:0] page_q;
  logic                       second_q;
  logic                       stream_q;  // program stream granted for this op
  logic                       need_ready_q;  // die state unknown, poll before the op
  logic                       init_offset_q;  // read offset set back to 0 after the first poll
  logic                       offline_q;  // missed its busy limit
  logic          [POLL_W-1:0] poll_timer_q;
  logic          [BUSY_W-1:0] busy_timer_q;
  logic                       marker_set_q;
  logic                       programmed_q;
  logic                       done_valid_q;
  sm_op_done_t                done_q;
  sm_op_status_e              pending_status_q;
  logic          [PLANES-1:0] pending_planes_q;
  sm_op_status_e              partner_status_q;
  logic          [PLANES-1:0] partner_planes_q;

  logic                       accept;
  logic                       retry_read;
  logic                       status_ready;
  logic                       status_fail;
  logic          [PLANES-1:0] status_planes;
  logic          [BUSY_W-1:0] timeout_limit;
  logic          [BUSY_W-1:0] timeout_limit_q;  // taken at the op's start
  logic          [POLL_W-1:0] array_delay_q;  // taken at the op's start
  logic          [POLL_W-1:0] prog_delay_q;  // taken at the op's start
  logic          [POLL_W-1:0] interval_q;  // taken at the op's start
  logic          [       7:0] retry_offset_q;  // taken at the op's start
  logic                       limit_hit_q;  // busy timer past the limit, a cycle late
  logic                       poll_due_q;  // poll timer at zero, a cycle late
  logic                       done_seen_q;  // a sequence ended last cycle
  logic          [POLL_W-1:0] array_delay;
  logic          [       4:0] mark_zeros;
  logic                       finish;
  sm_op_status_e              finish_status;
  logic          [PLANES-1:0] finish_planes;
  sm_op_status_e              split_status;
  sm_op_status_e              split_partner_status;
  logic                       report_load;
  logic                       finish_programmed;
  state_e                     first_state;

  assign accept        = op_valid && op_ready;
  assign op_ready      = (state_q == ST_IDLE);
  assign op            = op_q;
  assign pair          = pair_q;
  assign busy          = (state_q != ST_IDLE);
  assign retry_read    = (op_q.kind == OPK_READ) && (op_q.retry != '0);
  assign stream_req    = (state_q == ST_PROG) && !stream_q;
  assign done_valid    = done_valid_q;
  assign done          = done_q;

  // STATUS BYTE AND LIMITS
  assign status_ready  = seq_word[STATUS_RDY];
  assign status_fail   = seq_word[STATUS_FAIL];
  assign status_planes = {seq_word[STATUS_P1_FAIL], seq_word[STATUS_P0_FAIL]};

  always_comb begin
    case (op_q.kind)
      OPK_PROGRAM: timeout_limit = vendor.timeout_prog;
      OPK_ERASE:   timeout_limit = vendor.timeout_erase;
      default:     timeout_limit = vendor.timeout_read;
    endcase
  end

  assign array_delay = (op_q.kind == OPK_ERASE) ? vendor.poll_delay_erase : vendor.poll_delay_read;

  always_comb begin
    mark_zeros = '0;
    for (int i = 0; i < 16; i++) begin
      mark_zeros = mark_zeros + 5'(!seq_word[i]);
    end
  end

  always_comb begin
    if (op_q.kind == OPK_PROGRAM) begin
      first_state = ST_PROG;
    end else if (retry_read) begin
      first_state = ST_SETF;
    end else begin
      first_state = ST_ARRAY;
    end
  end

  // REQUEST TO THE SEQUENCER
  always_comb begin
    req         = '0;
    req.page    = page_q;
    req.plane   = plane_q;
    req.multi   = pair_q.valid && !plane_q;
    req.second  = second_q;
    req.feature = (state_q == ST_SETF) ? retry_offset_q : 8'h00;
    case (state_q)
      ST_SETF, ST_RESTORE: begin
        req.valid = !granted_q;
        req.kind  = SEQ_SETF;
      end
      ST_ARRAY: begin
        req.valid = !granted_q;
        req.kind  = (op_q.kind == OPK_ERASE) ? SEQ_ERASE : SEQ_PAGE_READ;
      end
      ST_PROG: begin
        req.valid = !granted_q && stream_q;
        req.kind  = SEQ_PROG;
      end
      ST_WAIT: begin
        req.valid = !granted_q && poll_due_q && !done_seen_q;
        req.kind  = SEQ_POLL;
      end
      ST_XFER: begin
        req.valid = !granted_q;
        req.kind  = SEQ_XFER;
      end
      default: begin
        req.valid = 1'b0;
        req.kind  = SEQ_POLL;
      end
    endcase
  end

  // END OF THE OP
  // Poll results and the last transfer finish the op. A poll that finds the
  // die still busy past its limit finishes it with a timeout.
  always_comb begin
    finish            = 1'b0;
    finish_status     = OPST_PASS;
    finish_planes     = '0;
    finish_programmed = programmed_q;
    if (seq_done) begin
      case (state_q)
        ST_WAIT: begin
          if (status_ready) begin
            if ((wait_q == WAIT_RESTORE && !init_offset_q)
                || (wait_q == WAIT_ARRAY && op_q.kind == OPK_ERASE)
                || wait_q == WAIT_PROG) begin
              finish        = 1'b1;
              finish_status = (wait_q != WAIT_RESTORE && status_fail) ? OPST_FAIL : OPST_PASS;
              finish_planes = (wait_q != WAIT_RESTORE) ? status_planes : '0;
            end
          end else if (limit_hit_q) begin
            finish        = 1'b1;
            finish_status = OPST_TIMEOUT;
          end
        end
        ST_XFER: begin
          if ((op_q.kind inside {OPK_SCAN_PAGE, OPK_SCAN_PAD}) || (op_q.kind == OPK_SCAN_MARKER && second_q)) begin
            finish            = 1'b1;
            finish_programmed = (mark_zeros >= 5'd8);
          end else if ((op_q.kind == OPK_READ || op_q.kind == OPK_SCAN_DECODE) && !retry_read) begin
            finish            = 1'b1;
            finish_programmed = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // PAIR STATUS SPLIT
  // Each op of a pair takes the fail flag of its own plane. A fail with no
  // plane flag fails both.
  always_comb begin
    split_status         = finish_status;
    split_partner_status = finish_status;
    if (pair_q.valid && (finish_status == OPST_FAIL) && (finish_planes != '0)) begin
      split_status         = finish_planes[0] ? OPST_FAIL : OPST_PASS;
      split_partner_status = finish_planes[1] ? OPST_FAIL : OPST_PASS;
    end
  end

  // STEP STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      wait_q        <= WAIT_INIT;
      granted_q     <= 1'b0;
      page_q        <= '0;
      plane_q       <= 1'b0;
      second_q      <= 1'b0;
      stream_q      <= 1'b0;
      need_ready_q  <= 1'b1;
      init_offset_q <= 1'b0;
      offline_q     <= 1'b0;
      poll_timer_q  <= '0;
      busy_timer_q  <= '0;
      marker_set_q  <= 1'b0;
      programmed_q  <= 1'b0;
    end else begin
      if (seq_grant) begin
        granted_q <= 1'b1;
      end
      if (seq_done) begin
        granted_q <= 1'b0;
      end
      if (stream_grant) begin
        stream_q <= 1'b1;
      end

      // timers run while the die is busy
      if (state_q == ST_WAIT) begin
        if (poll_timer_q != '0) begin
          poll_timer_q <= poll_timer_q - 1'b1;
        end
        if (busy_timer_q != '1) begin
          busy_timer_q <= busy_timer_q + 1'b1;
        end
      end

      if (accept) begin
        state_q      <= ST_START;
        plane_q      <= 1'b0;
        page_q       <= '0;
        second_q     <= 1'b0;
        stream_q     <= 1'b0;
        marker_set_q <= 1'b0;
        programmed_q <= 1'b0;
      end else if (state_q == ST_START) begin
        // A die that stayed busy past its limit stays out of service until
        // rst_n. Every later op ends at once as timed out, without a bus
        // cycle, so the die's queue drains and a scan still gets an answer.
        // Record and padding ops are no exception.
        if (offline_q) begin
          state_q <= ST_FINISH;
        end else if (need_ready_q) begin
          state_q      <= ST_WAIT;
          wait_q       <= WAIT_INIT;
          poll_timer_q <= '0;
          busy_timer_q <= '0;
        end else begin
          state_q <= first_state;
        end
      end else if (finish) begin
        if (done_valid_q) begin
          state_q <= ST_FINISH;
        end else begin
          state_q <= pair_q.valid ? ST_PARTNER : ST_IDLE;
        end
        programmed_q <= finish_programmed;
        // An op let through to the offline die later polls it ready first.
        if (finish_status == OPST_TIMEOUT) begin
          offline_q    <= 1'b1;
          need_ready_q <= 1'b1;
        end
      end else if (seq_done) begin
        case (state_q)
          ST_SETF: begin
            state_q      <= ST_WAIT;
            wait_q       <= WAIT_SETF;
            poll_timer_q <= interval_q;
            busy_timer_q <= '0;
          end
          ST_RESTORE: begin
            state_q      <= ST_WAIT;
            wait_q       <= WAIT_RESTORE;
            poll_timer_q <= interval_q;
            busy_timer_q <= '0;
          end
          ST_ARRAY: begin
            if (pair_q.valid && !plane_q) begin
              plane_q <= 1'b1;
            end else begin
              plane_q      <= 1'b0;
              state_q      <= ST_WAIT;
              wait_q       <= WAIT_ARRAY;
              poll_timer_q <= array_delay_q;
              busy_timer_q <= '0;
            end
          end
          ST_PROG: begin
            if (pair_q.valid && !plane_q) begin
              plane_q <= 1'b1;
            end else if (page_q == 2'd2) begin
              plane_q      <= 1'b0;
              state_q      <= ST_WAIT;
              state_q      <= ST_WAIT;
              wait_q       <= WAIT_PROG;
              poll_timer_q <= prog_delay_q;
              busy_timer_q <= '0;
            end else begin
              plane_q <= 1'b0;
              page_q  <= page_q + 1'b1;
            end
          end
          ST_WAIT: begin
            if (status_ready) begin
              // rst_n does not reach the die, which may still hold a retry's
              // read offset, so the first op after it sets the offset to 0.
              case (wait_q)
                WAIT_INIT: begin
                  need_ready_q  <= 1'b0;
                  init_offset_q <= 1'b1;
                  state_q       <= ST_RESTORE;
                end
                WAIT_RESTORE: begin
                  init_offset_q <= 1'b0;
                  state_q       <= first_state;
                end
                WAIT_SETF: state_q <= ST_ARRAY;
                default:   state_q <= ST_XFER;
              endcase
            end else begin
              poll_timer_q <= interval_q;
            end
          end
          ST_XFER: begin
            if (op_q.kind == OPK_SCAN_MARKER && !second_q) begin
              second_q     <= 1'b1;
              marker_set_q <= (seq_word != 16'hFFFF);
            end else begin
              state_q      <= ST_RESTORE;
              programmed_q <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end else if (state_q == ST_FINISH && !done_valid_q) begin
        state_q <= pair_q.valid ? ST_PARTNER : ST_IDLE;
      end else if (state_q == ST_PARTNER && !done_valid_q) begin
        state_q <= ST_IDLE;
      end
    end
  end

  // PAIR START
  // A pair reaches the die with the confirm of its last plane 1 part, the
  // 10h of the upper page or the D0h. A pair that ends without it (offline
  // die, timeout of the first poll) never reached the die.
  logic pair_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_started_q <= 1'b0;
    end else begin
      pair_started_q <= seq_done && pair_q.valid && plane_q
                     && (((state_q == ST_PROG) && (page_q == 2'd2))
                         || ((state_q == ST_ARRAY) && (op_q.kind == OPK_ERASE)));
    end
  end

  assign pair_started = pair_started_q;

  // SETTINGS OF THE OP
  // The busy limit, poll delays, poll interval and retry offset are held
  // from the op's start, so a register write during an op applies from the
  // next op. The limit compare is registered to keep it off the poll result
  // path. It lags the timer by a cycle, which only moves a timeout to the
  // next poll.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_limit_q <= '1;
      array_delay_q   <= '0;
      prog_delay_q    <= '0;
      interval_q      <= '0;
      retry_offset_q  <= '0;
    end else if (state_q == ST_START) begin
      timeout_limit_q <= timeout_limit;
      array_delay_q   <= array_delay;
      prog_delay_q    <= vendor.poll_delay_prog;
      interval_q      <= vendor.poll_interval;
      retry_offset_q  <= vendor.retry_offset[3'(op_q.retry-1'b1)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_hit_q <= 1'b0;
    end else begin
      limit_hit_q <= (state_q == ST_WAIT) && (busy_timer_q >= timeout_limit_q);
    end
  end

  // POLL DUE
  // The zero test is registered to keep it off the sequencer's grant path.
  // A poll result reloads the timer in the same edge, so the registered
  // test is ignored for the cycle after any sequence ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_due_q  <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      poll_due_q  <= (poll_timer_q == '0);
      done_seen_q <= seq_done;
    end
  end

  // DONE REGISTER
  // A finishing op goes straight to idle when its report register is free,
  // so the next op can start while the report waits for sched. Otherwise the
  // result waits in ST_FINISH.
  assign report_load = (finish || state_q == ST_FINISH || state_q == ST_PARTNER) && !done_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (report_load) begin
      done_valid_q <= 1'b1;
    end else if (done_ready) begin
      done_valid_q <= 1'b0;
    end
  end

  // A pair reports its plane 0 op first, then the plane 1 op from
  // ST_PARTNER, each with only its own plane flag.
  always_ff @(posedge clk) begin
    if (finish) begin
      pending_status_q <= split_status;
      pending_planes_q <= pair_q.valid ? (finish_planes & 2'b01) : finish_planes;
      partner_status_q <= split_partner_status;
      partner_planes_q <= finish_planes & 2'b10;
    end else if (accept) begin
      pending_status_q <= OPST_TIMEOUT;
      pending_planes_q <= '0;
      partner_status_q <= OPST_TIMEOUT;
      partner_planes_q <= '0;
    end
    if (report_load) begin
      done_q.id         <= (state_q == ST_PARTNER) ? pair_q.id : op_q.id;
      done_q.marker_set <= marker_set_q;
      done_q.programmed <= finish ? finish_programmed : programmed_q;
      if (state_q == ST_PARTNER) begin
        done_q.status     <= partner_status_q;
        done_q.plane_fail <= partner_planes_q;
      end else if (finish) begin
        done_q.status     <= split_status;
        done_q.plane_fail <= pair_q.valid ? (finish_planes & 2'b01) : finish_planes;
      end else begin
        done_q.status     <= pending_status_q;
        done_q.plane_fail <= pending_planes_q;
      end
    end
  end

  // OP REGISTER
  always_ff @(posedge clk) begin
    if (accept) begin
      op_q <= op_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else if (accept) begin
      pair_q <= pair_in;
    end
  end

endmodule
