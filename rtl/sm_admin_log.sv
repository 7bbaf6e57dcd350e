// Error information and SMART / Health logs, chunk notification page and event sources.
module sm_admin_log
  import sm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input sm_ctrl_t regs_all_ctrl,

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
    input  logic                  [          63:0] chunk_log_note_seq,
    output logic                                   log_chunk_note_rd_valid,
    output logic                  [NOTE_IDX_W-1:0] log_chunk_note_rd_idx,
    input  logic                                   chunk_log_note_rd_ready,
    input  logic                                   chunk_log_note_rd_valid,
    input  sm_chunk_note_t                         chunk_log_note_rd,
    input  logic                                   chunk_log_die_offline,

    // PAGES
    input  logic                                    admin_log_page_valid,
    input  sm_log_page_req_t                        admin_log_page,
    output logic                                    log_admin_page_ready,
    output logic                                    log_admin_beat_valid,
    output logic                  [HOST_DATA_W-1:0] log_admin_beat,
    input  logic                                    admin_log_beat_ready,
    input  logic                                    admin_log_read_done_valid,
    input  logic                  [            7:0] admin_log_read_done_lid,

    // EVENTS
    output logic       log_admin_error_event_valid,
    output logic [7:0] log_admin_error_event_info,
    output logic       log_admin_smart_event_valid,
    output logic [7:0] log_admin_smart_event_info,
    output logic       log_admin_note_event_valid
);

  // STUB: not written yet
  assign log_chunk_note_rd_valid     = 1'b0;
  assign log_chunk_note_rd_idx       = '0;
  assign log_admin_page_ready        = 1'b1;
  assign log_admin_beat_valid        = 1'b0;
  assign log_admin_beat              = '0;
  assign log_admin_error_event_valid = 1'b0;
  assign log_admin_error_event_info  = '0;
  assign log_admin_smart_event_valid = 1'b0;
  assign log_admin_smart_event_info  = '0;
  assign log_admin_note_event_valid  = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic stub_unused;
  assign stub_unused = ^{clk, rst_n, regs_all_ctrl, queue_log_cqe_error_valid, queue_log_cqe_error,
                         queue_log_db_error_valid, queue_log_db_error, recover_log_stat_valid,
                         recover_log_stat, vector_log_busy, chunk_log_note_seq, chunk_log_note_rd_ready,
                         chunk_log_note_rd_valid, chunk_log_note_rd, chunk_log_die_offline,
                         admin_log_page_valid, admin_log_page, admin_log_beat_ready,
                         admin_log_read_done_valid, admin_log_read_done_lid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
