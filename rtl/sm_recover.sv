// Completion hub: per-command unit counts, status merge and die operation events.
module sm_recover
  import sm_pkg::*;
  import sm_recover_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t       regs_all_ctrl,     // only cancel is used here
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_vendor_cfg_t regs_all_vendor,   // only the retry depth is used here
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           recover_regs_idle,

    // SM_VECTOR
    input  logic          vector_recover_cmd_valid,
    input  sm_cmd_hdr_t   vector_recover_cmd,
    output logic          recover_vector_cmd_ready,
    input  logic          vector_recover_err_valid,
    input  sm_entry_err_t vector_recover_err,
    output logic          recover_vector_err_ready,

    // SM_DMA AND SM_BCH
    input  logic          dma_recover_done_valid,
    input  sm_xfer_done_t dma_recover_done,
    output logic          recover_dma_done_ready,
    input  logic          bch_recover_valid,
    input  sm_cw_status_t bch_recover_status,
    output logic          recover_bch_ready,

    // SM_SCHED
    input  logic                  sched_recover_start_valid,
    input  sm_op_t                sched_recover_start,
    output logic                  recover_sched_start_ready,
    input  logic                  sched_recover_end_valid,
    input  sm_op_end_t            sched_recover_end,
    output logic                  recover_sched_end_ready,
    output logic                  recover_sched_free_valid,
    output logic       [OP_W-1:0] recover_sched_free,
    input  logic                  sched_recover_free_ready,
    output logic                  recover_sched_retry_valid,
    output sm_op_t                recover_sched_retry,
    input  logic                  sched_recover_retry_ready,

    // SM_DMA COPY WRITER
    output logic          recover_dma_copy_fail_valid,
    output sm_copy_fail_t recover_dma_copy_fail,
    input  logic          dma_recover_copy_fail_ready,

    // SM_CHUNK, SM_WBUF AND SM_QUEUE
    output logic                        recover_chunk_ev_valid,
    output sm_chunk_event_t             recover_chunk_ev,
    input  logic                        chunk_recover_ev_ready,
    output logic                        recover_chunk_offline_valid,
    output logic            [DIE_W-1:0] recover_chunk_offline_die,
    input  logic                        chunk_recover_offline_ready,
    output logic                        recover_wbuf_ev_valid,
    output sm_wbuf_event_t              recover_wbuf_ev,
    input  logic                        wbuf_recover_ev_ready,
    input  logic                        wbuf_recover_op_done_valid,
    input  logic            [ OP_W-1:0] wbuf_recover_op_done,
    output logic                        recover_queue_cqe_valid,
    output sm_cqe_req_t                 recover_queue_cqe,
    input  logic                        queue_recover_cqe_ready,

    // COMPLETION STATISTICS
    output logic        recover_log_stat_valid,
    output sm_io_stat_t recover_log_stat
);

  // INPUT SLICES
  // The record stage picks one of three event streams each cycle, so its
  // take of one depends on the valids of the others. Each stream enters
  // through a slice, so no ready seen by sm_sched or sm_bch follows a valid
  // in the same cycle. A start still reaches the record stage no later than
  // any end or codeword of its op, because a start held at its port means a
  // full slice, whose output blocks the other two streams.
  logic          start_valid;
  sm_op_t        start;
  logic          start_ready;
  logic          end_valid;
  sm_op_end_t    op_end;
  logic          end_ready;
  logic          cw_valid;
  sm_cw_status_t cw;
  logic          cw_ready;

  sm_skid #(
      .WIDTH($bits(sm_op_t))
  ) u_start_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_recover_start_valid),
      .in_ready (recover_sched_start_ready),
      .in_data  (sched_recover_start),
      .out_valid(start_valid),
      .out_ready(start_ready),
      .out_data (start)
  );

  sm_skid #(
      .WIDTH($bits(sm_op_end_t))
  ) u_end_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_recover_end_valid),
      .in_ready (recover_sched_end_ready),
      .in_data  (sched_recover_end),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (op_end)
  );

  sm_skid #(
      .WIDTH($bits(sm_cw_status_t))
  ) u_cw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bch_recover_valid),
      .in_ready (recover_bch_ready),
      .in_data  (bch_recover_status),
      .out_valid(cw_valid),
      .out_ready(cw_ready),
      .out_data (cw)
  );

  // OPERATIONS
  logic                          op_output_record_valid;
  logic                          op_output_valid;
  sm_op_outcome_t                op_output;
  logic                          output_op_room;
  logic                          output_tag_valid;
  logic           [   TAG_W-1:0] output_tag_tag;
  logic           [ ENTRY_W-1:0] output_tag_entry;
  logic signed    [ DELTA_W-1:0] output_tag_units;
  logic           [  MASK_W-1:0] output_tag_mask;
  logic           [STATUS_W-1:0] output_tag_status;
  logic                          output_tag_ready;
  logic                          op_busy;
  logic                          output_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          op_done_stray;  // watched by the bound checker
  logic                          op_cw_orphan;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  sm_recover_op u_op (
      .clk          (clk),
      .rst_n        (rst_n),
      .cancel       (regs_all_ctrl.cancel),
      .retry_levels (regs_all_vendor.retry_levels),
      .start_valid  (start_valid),
      .start        (start),
      .start_ready  (start_ready),
      .end_valid    (end_valid),
      .op_end       (op_end),
      .end_ready    (end_ready),
      .cw_valid     (cw_valid),
      .cw           (cw),
      .cw_ready     (cw_ready),
      .record_valid (op_output_record_valid),
      .outcome_valid(op_output_valid),
      .outcome      (op_output),
      .queue_room   (output_op_room),
      .busy         (op_busy),
      .cw_orphan    (op_cw_orphan)
  );

  sm_recover_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .record_valid  (op_output_record_valid),
      .outcome_valid (op_output_valid),
      .outcome       (op_output),
      .queue_room    (output_op_room),
      .tag_valid     (output_tag_valid),
      .tag_tag       (output_tag_tag),
      .tag_entry     (output_tag_entry),
      .tag_units     (output_tag_units),
      .tag_mask      (output_tag_mask),
      .tag_status    (output_tag_status),
      .tag_ready     (output_tag_ready),
      .chunk_ev_valid(recover_chunk_ev_valid),
      .chunk_ev      (recover_chunk_ev),
      .chunk_ev_ready(chunk_recover_ev_ready),
      .wbuf_ev_valid (recover_wbuf_ev_valid),
      .wbuf_ev       (recover_wbuf_ev),
      .wbuf_ev_ready (wbuf_recover_ev_ready),
      .op_done_valid (wbuf_recover_op_done_valid),
      .op_done       (wbuf_recover_op_done),
      .free_valid    (recover_sched_free_valid),
      .free_op       (recover_sched_free),
      .free_ready    (sched_recover_free_ready),
      .retry_valid   (recover_sched_retry_valid),
      .retry_op      (recover_sched_retry),
      .retry_ready   (sched_recover_retry_ready),
      .offline_valid (recover_chunk_offline_valid),
      .offline_die   (recover_chunk_offline_die),
      .offline_ready (chunk_recover_offline_ready),
      .copy_valid    (recover_dma_copy_fail_valid),
      .copy_fail     (recover_dma_copy_fail),
      .copy_ready    (dma_recover_copy_fail_ready),
      .busy          (output_busy),
      .op_done_stray (op_done_stray)
  );

  // COMMANDS
  logic tag_busy;
  logic tag_active;
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_unit_fault;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  sm_recover_tag u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (vector_recover_cmd_valid),
      .cmd       (vector_recover_cmd),
      .cmd_ready (recover_vector_cmd_ready),
      .err_valid (vector_recover_err_valid),
      .err       (vector_recover_err),
      .err_ready (recover_vector_err_ready),
      .done_valid(dma_recover_done_valid),
      .done      (dma_recover_done),
      .done_ready(recover_dma_done_ready),
      .op_valid  (output_tag_valid),
      .op_tag    (output_tag_tag),
      .op_entry  (output_tag_entry),
      .op_units  (output_tag_units),
      .op_mask   (output_tag_mask),
      .op_status (output_tag_status),
      .op_ready  (output_tag_ready),
      .cqe_valid (recover_queue_cqe_valid),
      .cqe       (recover_queue_cqe),
      .cqe_ready (queue_recover_cqe_ready),
      .stat_valid(recover_log_stat_valid),
      .stat      (recover_log_stat),
      .busy      (tag_busy),
      .active    (tag_active),
      .unit_fault(tag_unit_fault)
  );

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_regs_idle <= 1'b0;
    end else begin
      recover_regs_idle <= !op_busy && !output_busy && !tag_busy && !tag_active && !vector_recover_cmd_valid
                        && !vector_recover_err_valid && !dma_recover_done_valid && !bch_recover_valid
                        && !sched_recover_start_valid && !sched_recover_end_valid
                        && !start_valid && !end_valid && !cw_valid;
    end
  end

endmodule
