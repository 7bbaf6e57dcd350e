// Error information and SMART / Health logs, chunk notification page and event sources.
module sm_admin_log
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the unsafe disable pulse is counted here. The logs survive CC.EN.
    input sm_ctrl_t regs_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // ERROR SOURCES
    input logic          queue_log_cqe_error_valid,
    input sm_cqe_error_t queue_log_cqe_error,
    input logic          queue_log_db_error_valid,
    input sm_db_error_t  queue_log_db_error,

    // STATISTICS
    input logic        recover_log_stat_valid,
    input sm_io_stat_t recover_log_stat,
    input logic        vector_log_busy,

    // CHUNK NOTIFICATION RING
    input  logic           [          63:0] chunk_log_note_seq,
    output logic                            log_chunk_note_rd_valid,
    output logic           [NOTE_IDX_W-1:0] log_chunk_note_rd_idx,
    input  logic                            chunk_log_note_rd_ready,
    input  logic                            chunk_log_note_rd_valid,
    input  sm_chunk_note_t                  chunk_log_note_rd,
    input  logic                            chunk_log_die_offline,

    // PAGES
    input  logic                               admin_log_page_valid,
    input  sm_log_page_req_t                   admin_log_page,
    output logic                               log_admin_page_ready,
    output logic                               log_admin_beat_valid,
    output logic             [HOST_DATA_W-1:0] log_admin_beat,
    input  logic                               admin_log_beat_ready,
    input  logic                               admin_log_read_done_valid,
    input  logic             [            7:0] admin_log_read_done_lid,

    // EVENTS
    output logic       log_admin_error_event_valid,
    output logic [7:0] log_admin_error_event_info,
    output logic       log_admin_smart_event_valid,
    output logic [7:0] log_admin_smart_event_info,
    output logic       log_admin_note_event_valid
);

  logic                   error_snap;
  logic                   local_beat_valid;
  logic [ LOG_BEAT_W-1:0] local_beat_idx;
  logic [HOST_DATA_W-1:0] error_beat_data;
  logic [HOST_DATA_W-1:0] smart_beat_data;
  logic [           63:0] error_count;

  // ERROR INFORMATION
  sm_admin_log_errors u_errors (
      .clk            (clk),
      .rst_n          (rst_n),
      .cqe_error_valid(queue_log_cqe_error_valid),
      .cqe_error      (queue_log_cqe_error),
      .db_error_valid (queue_log_db_error_valid),
      .db_error       (queue_log_db_error),
      .snap           (error_snap),
      .beat_valid     (local_beat_valid),
      .beat_idx       (local_beat_idx),
      .beat_data      (error_beat_data),
      .error_count    (error_count),
      .event_valid    (log_admin_error_event_valid),
      .event_info     (log_admin_error_event_info)
  );

  // SMART / HEALTH
  sm_admin_log_smart u_smart (
      .clk           (clk),
      .rst_n         (rst_n),
      .stat_valid    (recover_log_stat_valid),
      .stat          (recover_log_stat),
      .io_busy       (vector_log_busy),
      .unsafe_disable(regs_all_ctrl.unsafe_disable),
      .die_offline   (chunk_log_die_offline),
      .error_count   (error_count),
      .beat_valid    (local_beat_valid),
      .beat_idx      (local_beat_idx),
      .beat_data     (smart_beat_data),
      .event_valid   (log_admin_smart_event_valid),
      .event_info    (log_admin_smart_event_info)
  );

  // PAGE STREAM
  logic note_behind;

  sm_admin_log_beats u_beats (
      .clk              (clk),
      .rst_n            (rst_n),
      .page_valid       (admin_log_page_valid),
      .page             (admin_log_page),
      .page_ready       (log_admin_page_ready),
      .beat_valid       (log_admin_beat_valid),
      .beat             (log_admin_beat),
      .beat_ready       (admin_log_beat_ready),
      .read_done_valid  (admin_log_read_done_valid),
      .read_done_lid    (admin_log_read_done_lid),
      .error_snap       (error_snap),
      .local_beat_valid (local_beat_valid),
      .local_beat_idx   (local_beat_idx),
      .error_beat_data  (error_beat_data),
      .smart_beat_data  (smart_beat_data),
      .note_seq         (chunk_log_note_seq),
      .note_rd_valid    (log_chunk_note_rd_valid),
      .note_rd_idx      (log_chunk_note_rd_idx),
      .note_rd_ready    (chunk_log_note_rd_ready),
      .note_answer_valid(chunk_log_note_rd_valid),
      .note_answer      (chunk_log_note_rd),
      .note_behind      (note_behind)
  );

  // NOTIFICATION EVENT
  logic [63:0] note_seq_q;
  logic [63:0] note_seen_q;
  logic        note_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_seq_q   <= '0;
      note_seen_q  <= '0;
      note_event_q <= 1'b0;
    end else begin
      note_seq_q   <= chunk_log_note_seq;
      note_seen_q  <= note_seq_q;
      note_event_q <= (note_seq_q != note_seen_q) || note_behind;
    end
  end

  assign log_admin_note_event_valid = note_event_q;

endmodule
