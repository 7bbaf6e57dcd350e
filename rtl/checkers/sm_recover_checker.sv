// Assertions on the completion hub's handshakes and completion counts.
module sm_recover_checker
  import sm_pkg::*;
(
    // Every port of the unit comes in, not all of them are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk,
    input logic                        rst_n,
    input sm_ctrl_t                    regs_all_ctrl,
    input sm_vendor_cfg_t              regs_all_vendor,
    input logic                        recover_regs_idle,
    input logic                        vector_recover_cmd_valid,
    input sm_cmd_hdr_t                 vector_recover_cmd,
    input logic                        recover_vector_cmd_ready,
    input logic                        vector_recover_err_valid,
    input sm_entry_err_t               vector_recover_err,
    input logic                        recover_vector_err_ready,
    input logic                        dma_recover_done_valid,
    input sm_xfer_done_t               dma_recover_done,
    input logic                        recover_dma_done_ready,
    input logic                        bch_recover_valid,
    input sm_cw_status_t               bch_recover_status,
    input logic                        recover_bch_ready,
    input logic                        sched_recover_start_valid,
    input sm_op_t                      sched_recover_start,
    input logic                        recover_sched_start_ready,
    input logic                        sched_recover_end_valid,
    input sm_op_end_t                  sched_recover_end,
    input logic                        recover_sched_end_ready,
    input logic                        recover_sched_free_valid,
    input logic            [ OP_W-1:0] recover_sched_free,
    input logic                        sched_recover_free_ready,
    input logic                        recover_sched_retry_valid,
    input sm_op_t                      recover_sched_retry,
    input logic                        sched_recover_retry_ready,
    input logic                        recover_chunk_ev_valid,
    input sm_chunk_event_t             recover_chunk_ev,
    input logic                        chunk_recover_ev_ready,
    input logic                        recover_chunk_offline_valid,
    input logic            [DIE_W-1:0] recover_chunk_offline_die,
    input logic                        chunk_recover_offline_ready,
    input logic                        recover_wbuf_ev_valid,
    input sm_wbuf_event_t              recover_wbuf_ev,
    input logic                        wbuf_recover_ev_ready,
    input logic                        wbuf_recover_op_done_valid,
    input logic            [ OP_W-1:0] wbuf_recover_op_done,
    input logic                        recover_queue_cqe_valid,
    input sm_cqe_req_t                 recover_queue_cqe,
    input logic                        queue_recover_cqe_ready,
    input logic                        recover_log_stat_valid,
    input sm_io_stat_t                 recover_log_stat,
    input logic                        tag_unit_fault,
    input logic                        op_done_stray,
    input logic                        op_cw_orphan,
    input logic                        start_valid,
    input sm_op_t                      start,
    input logic                        start_ready,
    input logic                        end_valid,
    input sm_op_end_t                  op_end,
    input logic                        end_ready,
    input logic                        cw_valid,
    input sm_cw_status_t               cw,
    input logic                        cw_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_cmd_hdr_t)),
      .NAME ("vector_recover_cmd")
  ) u_cmd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_recover_cmd_valid),
      .ready(recover_vector_cmd_ready),
      .payload(vector_recover_cmd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_entry_err_t)),
      .NAME ("vector_recover_err")
  ) u_err_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_recover_err_valid),
      .ready(recover_vector_err_ready),
      .payload(vector_recover_err)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_xfer_done_t)),
      .NAME ("dma_recover_done")
  ) u_done_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_recover_done_valid),
      .ready(recover_dma_done_ready),
      .payload(dma_recover_done)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cw_status_t)),
      .NAME ("bch_recover")
  ) u_cw_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bch_recover_valid),
      .ready(recover_bch_ready),
      .payload(bch_recover_status)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("sched_recover_start")
  ) u_start_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sched_recover_start_valid),
      .ready(recover_sched_start_ready),
      .payload(sched_recover_start)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("sched_recover_end")
  ) u_end_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sched_recover_end_valid),
      .ready(recover_sched_end_ready),
      .payload(sched_recover_end)
  );

  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("recover_sched_free")
  ) u_free_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_sched_free_valid),
      .ready(sched_recover_free_ready),
      .payload(recover_sched_free)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("recover_sched_retry")
  ) u_retry_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_sched_retry_valid),
      .ready(sched_recover_retry_ready),
      .payload(recover_sched_retry)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_chunk_event_t)),
      .NAME ("recover_chunk_ev")
  ) u_chunk_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_chunk_ev_valid),
      .ready(chunk_recover_ev_ready),
      .payload(recover_chunk_ev)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_wbuf_event_t)),
      .NAME ("recover_wbuf_ev")
  ) u_wbuf_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_wbuf_ev_valid),
      .ready(wbuf_recover_ev_ready),
      .payload(recover_wbuf_ev)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cqe_req_t)),
      .NAME ("recover_queue_cqe")
  ) u_cqe_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_queue_cqe_valid),
      .ready(queue_recover_cqe_ready),
      .payload(recover_queue_cqe)
  );

  // COMPLETIONS
  assert property (@(posedge clk) disable iff (!rst_n) !tag_unit_fault)
  else $error("recover: completion units of a tag went below zero");

  // A completion's status is success exactly when no entry failed.
  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_queue_cqe_valid |-> ((recover_queue_cqe.status == ST_SUCCESS)
                                               == ({recover_queue_cqe.dw1, recover_queue_cqe.dw0} == '0)))
  else $error("recover: completion status and bitmap disagree");

  // COMPLETION STATISTICS
  // One statistics pulse follows every completion that sm_queue takes, and
  // no other. Kind and entries must be those of the header that opened the
  // tag, and a completion whose status is a media error must say so.
  logic                      cqe_take;
  logic                      cqe_taken_q;
  sm_io_kind_e               header_kind;
  sm_io_kind_e               tag_kind_q       [NUM_TAGS];
  logic        [ENTRY_W-1:0] tag_last_q       [NUM_TAGS];
  sm_io_kind_e               expect_kind_q;
  logic        [  ENTRY_W:0] expect_entries_q;
  logic                      expect_media_q;
  logic                      expect_failed_q;

  assign cqe_take = recover_queue_cqe_valid && queue_recover_cqe_ready;

  always_comb begin
    case (vector_recover_cmd.opcode)
      OPC_IO_VEC_READ:  header_kind = IO_READ;
      OPC_IO_VEC_WRITE: header_kind = IO_WRITE;
      OPC_IO_VEC_COPY:  header_kind = IO_COPY;
      default:          header_kind = IO_OTHER;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_taken_q <= 1'b0;
    end else begin
      cqe_taken_q <= cqe_take;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_recover_cmd_valid && recover_vector_cmd_ready) begin
      tag_kind_q[vector_recover_cmd.tag] <= header_kind;
      tag_last_q[vector_recover_cmd.tag] <= vector_recover_cmd.last_entry;
    end
    if (cqe_take) begin
      expect_kind_q <= tag_kind_q[recover_queue_cqe.tag];
      expect_entries_q <= {1'b0, tag_last_q[recover_queue_cqe.tag]} + 1'b1;
      expect_media_q   <= (recover_queue_cqe.status == ST_WRITE_FAULT)
                       || (recover_queue_cqe.status == ST_UNRECOVERED_READ);
      expect_failed_q <= (recover_queue_cqe.status != ST_SUCCESS);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) recover_log_stat_valid == cqe_taken_q)
  else $error("recover: statistics pulse without its completion, or a completion without one");

  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_log_stat_valid |-> (recover_log_stat.kind == expect_kind_q)
                                           && (recover_log_stat.entries == expect_entries_q))
  else $error("recover: statistics kind or entry count differ from the command header");

  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_log_stat_valid |-> (!expect_media_q || recover_log_stat.media_error)
                                           && (!recover_log_stat.media_error || expect_failed_q))
  else $error("recover: media error flag disagrees with the completion status");

  // INPUT SLICES
  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("recover_start_slice")
  ) u_start_slice_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (start_valid),
      .ready  (start_ready),
      .payload(start)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("recover_end_slice")
  ) u_end_slice_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (end_valid),
      .ready  (end_ready),
      .payload(op_end)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cw_status_t)),
      .NAME ("recover_cw_slice")
  ) u_cw_slice_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cw_valid),
      .ready  (cw_ready),
      .payload(cw)
  );

  // A waiting start keeps the other two streams out of the record stage, so
  // no end or codeword passes the start of its op.
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !end_ready && !cw_ready)
  else $error("recover: end or codeword taken ahead of a waiting start");

  // OP FREES
  // A program op is freed only after sm_wbuf has read its records, and a
  // scan probe only once it has reached the die.
  logic [NUM_OPS-1:0] wbuf_owed_q;
  logic [NUM_OPS-1:0] started_q;
  logic [NUM_OPS-1:0] probe_dropped_q;
  logic               start_take;
  logic               end_take;
  logic               free_take;
  logic               owed_take;

  assign start_take = sched_recover_start_valid && recover_sched_start_ready;
  assign end_take = sched_recover_end_valid && recover_sched_end_ready;
  assign free_take = recover_sched_free_valid && sched_recover_free_ready;
  assign owed_take  = recover_wbuf_ev_valid && wbuf_recover_ev_ready
                   && (recover_wbuf_ev.kind != WEV_ERASE_START);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_owed_q     <= '0;
      started_q       <= '0;
      probe_dropped_q <= '0;
    end else begin
      if (wbuf_recover_op_done_valid) begin
        wbuf_owed_q[wbuf_recover_op_done] <= 1'b0;
      end
      if (owed_take) begin
        wbuf_owed_q[recover_wbuf_ev.op] <= 1'b1;
      end
      if (free_take) begin
        started_q[recover_sched_free] <= 1'b0;
      end
      if (end_take && !started_q[sched_recover_end.op.id]
          && (sched_recover_end.op.kind inside {OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD})) begin
        probe_dropped_q[sched_recover_end.op.id] <= 1'b1;
      end
      if (start_take) begin
        started_q[sched_recover_start.id]       <= 1'b1;
        probe_dropped_q[sched_recover_start.id] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_take |-> !wbuf_owed_q[recover_sched_free])
  else
    $error("recover: op %0d freed before the buffer finished with its records", recover_sched_free);

  assert property (@(posedge clk) disable iff (!rst_n) free_take |-> !probe_dropped_q[recover_sched_free])
  else $error("recover: scan probe %0d freed without reaching the die", recover_sched_free);

  assert property (@(posedge clk) disable iff (!rst_n) !op_done_stray)
  else $error("recover: buffer done notice with no program op waiting for it");

  // A read cut short by a timeout is freed only when none of its codewords
  // can still come.
  assert property (@(posedge clk) disable iff (!rst_n) !op_cw_orphan)
  else $error("recover: codeword status for an op that is not open");

  // DIE OFFLINE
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

  // Each die is sent once, after an op of it ended with timeout status.
  logic [NUM_DIE_IDS-1:0] timeout_seen_q;
  logic [NUM_DIE_IDS-1:0] offline_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_seen_q <= '0;
      offline_sent_q <= '0;
    end else begin
      if (sched_recover_end_valid && recover_sched_end_ready && (sched_recover_end.status == OPST_TIMEOUT)) begin
        timeout_seen_q[sched_recover_end.op.die] <= 1'b1;
      end
      if (recover_chunk_offline_valid && chunk_recover_offline_ready) begin
        offline_sent_q[recover_chunk_offline_die] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_chunk_offline_valid && chunk_recover_offline_ready
                   |-> timeout_seen_q[recover_chunk_offline_die] && !offline_sent_q[recover_chunk_offline_die])
  else
    $error("recover: die %0d sent offline twice or without a timeout", recover_chunk_offline_die);

  // Only a program or erase dropped at its queue head carries a drop cause.
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_recover_end_valid && (sched_recover_end.cause != DROP_NONE)
                   |-> (sched_recover_end.op.kind inside {OPK_PROGRAM, OPK_ERASE})
                    && (sched_recover_end.status == OPST_FAIL))
  else $error("recover: drop cause on an op that was not a dropped program");

  // Retries stay within the configured ladder.
  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_sched_retry_valid |-> (recover_sched_retry.retry <= regs_all_vendor.retry_levels))
  else $error("recover: retry beyond the configured levels");

endmodule

bind sm_recover sm_recover_checker u_recover_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_all_ctrl              (regs_all_ctrl),
    .regs_all_vendor            (regs_all_vendor),
    .recover_regs_idle          (recover_regs_idle),
    .vector_recover_cmd_valid   (vector_recover_cmd_valid),
    .vector_recover_cmd         (vector_recover_cmd),
    .recover_vector_cmd_ready   (recover_vector_cmd_ready),
    .vector_recover_err_valid   (vector_recover_err_valid),
    .vector_recover_err         (vector_recover_err),
    .recover_vector_err_ready   (recover_vector_err_ready),
    .dma_recover_done_valid     (dma_recover_done_valid),
    .dma_recover_done           (dma_recover_done),
    .recover_dma_done_ready     (recover_dma_done_ready),
    .bch_recover_valid          (bch_recover_valid),
    .bch_recover_status         (bch_recover_status),
    .recover_bch_ready          (recover_bch_ready),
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
    .recover_chunk_ev_valid     (recover_chunk_ev_valid),
    .recover_chunk_ev           (recover_chunk_ev),
    .chunk_recover_ev_ready     (chunk_recover_ev_ready),
    .recover_chunk_offline_valid(recover_chunk_offline_valid),
    .recover_chunk_offline_die  (recover_chunk_offline_die),
    .chunk_recover_offline_ready(chunk_recover_offline_ready),
    .recover_wbuf_ev_valid      (recover_wbuf_ev_valid),
    .recover_wbuf_ev            (recover_wbuf_ev),
    .wbuf_recover_ev_ready      (wbuf_recover_ev_ready),
    .wbuf_recover_op_done_valid (wbuf_recover_op_done_valid),
    .wbuf_recover_op_done       (wbuf_recover_op_done),
    .recover_queue_cqe_valid    (recover_queue_cqe_valid),
    .recover_queue_cqe          (recover_queue_cqe),
    .queue_recover_cqe_ready    (queue_recover_cqe_ready),
    .recover_log_stat_valid     (recover_log_stat_valid),
    .recover_log_stat           (recover_log_stat),
    .tag_unit_fault             (tag_unit_fault),
    .op_done_stray              (op_done_stray),
    .op_cw_orphan               (op_cw_orphan),
    .start_valid                (start_valid),
    .start                      (start),
    .start_ready                (start_ready),
    .end_valid                  (end_valid),
    .op_end                     (op_end),
    .end_ready                  (end_ready),
    .cw_valid                   (cw_valid),
    .cw                         (cw),
    .cw_ready                   (cw_ready)
);
