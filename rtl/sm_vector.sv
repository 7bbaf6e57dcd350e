// Vector command front end: tags, LBA lists, admission, checks and dispatch.
module sm_vector
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t regs_all_ctrl,    // only cancel reaches the commands
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     vector_regs_idle,

    input  logic                      queue_vector_cmd_valid,
    input  sm_sqe_t                   queue_vector_cmd,
    output logic                      vector_queue_cmd_ready,
    input  logic                      queue_vector_tag_free_valid,
    input  logic          [TAG_W-1:0] queue_vector_tag_free,
    input  logic                      queue_vector_abort_sq_valid,
    input  logic          [QID_W-1:0] queue_vector_abort_sq,
    output logic                      vector_queue_abort_sq_done,
    input  logic                      admin_vector_abort_valid,
    input  sm_abort_req_t             admin_vector_abort,
    output logic                      vector_admin_abort_ready,
    output logic                      vector_admin_abort_done_valid,
    output logic                      vector_admin_abort_found,       // aborted before admission
    output logic                      vector_log_busy,                // an I/O command holds a tag

    output logic          vector_recover_cmd_valid,
    output sm_cmd_hdr_t   vector_recover_cmd,
    input  logic          recover_vector_cmd_ready,
    output logic          vector_recover_err_valid,
    output sm_entry_err_t vector_recover_err,
    input  logic          recover_vector_err_ready,

    output logic            vector_dma_rd_valid,
    output sm_host_rd_req_t vector_dma_rd,
    input  logic            dma_vector_rd_ready,
    input  logic            dma_vector_rsp_valid,
    input  sm_host_rd_rsp_t dma_vector_rsp,
    output logic            vector_dma_rsp_ready,
    output logic            vector_dma_prp_valid,
    output sm_prp_req_t     vector_dma_prp,
    input  logic            dma_vector_prp_ready,
    output logic            vector_dma_fill_valid,
    output sm_fill_req_t    vector_dma_fill,
    input  logic            dma_vector_fill_ready,
    output logic            vector_dma_bufrd_valid,
    output sm_bufrd_req_t   vector_dma_bufrd,
    input  logic            dma_vector_bufrd_ready,

    output logic          vector_chunk_chk_valid,
    output sm_check_req_t vector_chunk_chk,
    input  logic          chunk_vector_chk_ready,
    input  logic          chunk_vector_rsp_valid,
    input  sm_check_rsp_t chunk_vector_rsp,

    output logic vector_wbuf_lookup_valid,
    output sm_lookup_req_t vector_wbuf_lookup,
    input logic wbuf_vector_lookup_ready,
    input logic wbuf_vector_lookup_rsp_valid,
    input sm_lookup_rsp_t wbuf_vector_lookup_rsp,
    input logic wbuf_vector_slot_valid,
    input logic [SLOT_W-1:0] wbuf_vector_slot,
    output logic vector_wbuf_slot_ready,
    input logic [SLOT_W:0] wbuf_vector_free_count,
    output logic vector_wbuf_reserve_valid,
    output sm_reserve_t vector_wbuf_reserve,
    input logic wbuf_vector_reserve_ready,
    output logic vector_wbuf_copy_valid,
    output sm_slot_copy_t vector_wbuf_copy,
    input logic wbuf_vector_copy_ready,
    output logic vector_dma_copy_dest_valid,
    output sm_copy_dest_t vector_dma_copy_dest,
    input logic dma_vector_copy_dest_ready,

    input  logic              sched_vector_opid_valid,
    input  logic   [OP_W-1:0] sched_vector_opid,
    output logic              vector_sched_opid_ready,
    input  logic              sched_vector_credit,
    output logic              vector_sched_op_valid,
    output sm_op_t            vector_sched_op,
    input  logic              sched_vector_op_ready
);


  // CONTROL
  logic cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= regs_all_ctrl.cancel;
    end
  end

  // LIST STORE
  logic                                   list_wr_valid;
  logic [LIST_ADDR_W-1:0]                 list_wr_addr;
  logic [            1:0]                 list_wr_lanes;
  logic [            1:0][LBA_WORD_W-1:0] list_wr_words;
  logic                                   list_wr_end;
  logic                                   list_wr_room;
  logic                                   list_wr_take;
  logic                                   quad_rd_en;
  logic [QUAD_ADDR_W-1:0]                 quad_rd_addr;
  logic                                   lba_rd_en;
  logic [LIST_ADDR_W-1:0]                 lba_rd_addr;
  logic [ LBA_WORD_W-1:0]                 lba_rd_data;
  logic                                   run_wr_en;
  logic [ RUN_ADDR_W-1:0]                 run_wr_addr;
  logic [MAX_ENTRIES-1:0]                 run_wr_data;
  logic                                   run_rd_en;
  logic [ RUN_ADDR_W-1:0]                 run_rd_addr;
  logic [MAX_ENTRIES-1:0]                 run_rd_data;

  sm_vector_list u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (list_wr_valid),
      .wr_addr     (list_wr_addr),
      .wr_lanes    (list_wr_lanes),
      .wr_words    (list_wr_words),
      .wr_end      (list_wr_end),
      .wr_room     (list_wr_room),
      .wr_take     (list_wr_take),
      .quad_rd_en  (quad_rd_en),
      .quad_rd_addr(quad_rd_addr),
      .rd_en       (lba_rd_en),
      .rd_addr     (lba_rd_addr),
      .rd_data     (lba_rd_data)
  );

  sm_ram_1r1w #(
      .DEPTH(2 * NUM_TAGS),
      .WIDTH(MAX_ENTRIES)
  ) u_runs (
      .clk    (clk),
      .rd_en  (run_rd_en),
      .rd_addr(run_rd_addr),
      .rd_data(run_rd_data),
      .wr_en  (run_wr_en),
      .wr_addr(run_wr_addr),
      .wr_data(run_wr_data)
  );

  // INTAKE
  logic                        cmd_valid;
  logic                        cmd_ready;
  logic         [   TAG_W-1:0] cmd_tag;
  sm_cmd_kind_e                cmd_kind;
  logic         [ ENTRY_W-1:0] cmd_last;
  logic         [STATUS_W-1:0] cmd_status;
  logic         [NUM_TAGS-1:0] list_ready_next;
  logic         [NUM_TAGS-1:0] list_error_next;
  logic         [NUM_TAGS-1:0] aborted_next;
  logic         [NUM_TAGS-1:0] requested_next;
  logic                        taken_valid;
  logic         [   TAG_W-1:0] taken_tag;

  sm_vector_front u_front (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .idle                         (vector_regs_idle),
      .queue_vector_cmd_valid       (queue_vector_cmd_valid),
      .queue_vector_cmd             (queue_vector_cmd),
      .vector_queue_cmd_ready       (vector_queue_cmd_ready),
      .queue_vector_tag_free_valid  (queue_vector_tag_free_valid),
      .queue_vector_tag_free        (queue_vector_tag_free),
      .queue_vector_abort_sq_valid  (queue_vector_abort_sq_valid),
      .queue_vector_abort_sq        (queue_vector_abort_sq),
      .vector_queue_abort_sq_done   (vector_queue_abort_sq_done),
      .admin_vector_abort_valid     (admin_vector_abort_valid),
      .admin_vector_abort           (admin_vector_abort),
      .vector_admin_abort_ready     (vector_admin_abort_ready),
      .vector_admin_abort_done_valid(vector_admin_abort_done_valid),
      .vector_admin_abort_found     (vector_admin_abort_found),
      .vector_recover_cmd_valid     (vector_recover_cmd_valid),
      .vector_recover_cmd           (vector_recover_cmd),
      .recover_vector_cmd_ready     (recover_vector_cmd_ready),
      .vector_dma_prp_valid         (vector_dma_prp_valid),
      .vector_dma_prp               (vector_dma_prp),
      .dma_vector_prp_ready         (dma_vector_prp_ready),
      .vector_dma_rd_valid          (vector_dma_rd_valid),
      .vector_dma_rd                (vector_dma_rd),
      .dma_vector_rd_ready          (dma_vector_rd_ready),
      .dma_vector_rsp_valid         (dma_vector_rsp_valid),
      .dma_vector_rsp               (dma_vector_rsp),
      .vector_dma_rsp_ready         (vector_dma_rsp_ready),
      .cmd_valid                    (cmd_valid),
      .cmd_ready                    (cmd_ready),
      .cmd_tag                      (cmd_tag),
      .cmd_kind                     (cmd_kind),
      .cmd_last                     (cmd_last),
      .cmd_status                   (cmd_status),
      .list_ready_next              (list_ready_next),
      .list_error_next              (list_error_next),
      .aborted_next                 (aborted_next),
      .requested_next               (requested_next),
      .admitted_valid               (taken_valid),
      .admitted_tag                 (taken_tag),
      .list_wr_valid                (list_wr_valid),
      .list_wr_addr                 (list_wr_addr),
      .list_wr_lanes                (list_wr_lanes),
      .list_wr_words                (list_wr_words),
      .list_wr_end                  (list_wr_end),
      .list_wr_room                 (list_wr_room),
      .list_wr_take                 (list_wr_take),
      .run_wr_en                    (run_wr_en),
      .run_wr_addr                  (run_wr_addr),
      .run_wr_data                  (run_wr_data)
  );

  // ADMISSION
  logic                            adm_valid;
  logic                            adm_ready;
  logic         [       TAG_W-1:0] adm_tag;
  sm_cmd_kind_e                    adm_kind;
  logic         [     ENTRY_W-1:0] adm_last;
  logic         [    STATUS_W-1:0] adm_status;
  logic                            adm_reserved;
  logic         [CREDIT_RET_W-1:0] credit_return;
  logic                            write_entry_done;
  logic                            slot_taken;
  logic         [             1:0] slots_held;
  logic         [  FILL_CNT_W-1:0] fill_used;

  sm_vector_admit u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cancel                (cancel_q),
      .cmd_valid             (cmd_valid),
      .cmd_ready             (cmd_ready),
      .cmd_tag               (cmd_tag),
      .cmd_kind              (cmd_kind),
      .cmd_last              (cmd_last),
      .cmd_status            (cmd_status),
      .list_ready_next       (list_ready_next),
      .list_error_next       (list_error_next),
      .aborted_next          (aborted_next),
      .requested_next        (requested_next),
      .sched_vector_credit   (sched_vector_credit),
      .wbuf_vector_free_count(wbuf_vector_free_count),
      .credit_return         (credit_return),
      .write_entry_done      (write_entry_done),
      .slot_taken            (slot_taken),
      .slots_held            (slots_held),
      .fill_used             (fill_used),
      .adm_valid             (adm_valid),
      .adm_ready             (adm_ready),
      .adm_tag               (adm_tag),
      .adm_kind              (adm_kind),
      .adm_last              (adm_last),
      .adm_status            (adm_status),
      .adm_reserved          (adm_reserved),
      .taken_valid           (taken_valid),
      .taken_tag             (taken_tag)
  );

  // CHECK ISSUE
  logic                         entry_valid;
  sm_vec_entry_t                entry;
  logic          [SECTOR_W-1:0] entry_sector;
  logic                         entry_ready;

  sm_vector_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cancel                (cancel_q),
      .adm_valid             (adm_valid),
      .adm_ready             (adm_ready),
      .adm_tag               (adm_tag),
      .adm_kind              (adm_kind),
      .adm_last              (adm_last),
      .adm_status            (adm_status),
      .adm_reserved          (adm_reserved),
      .quad_rd_en            (quad_rd_en),
      .quad_rd_addr          (quad_rd_addr),
      .lba_rd_en             (lba_rd_en),
      .lba_rd_addr           (lba_rd_addr),
      .lba_rd_data           (lba_rd_data),
      .run_rd_en             (run_rd_en),
      .run_rd_addr           (run_rd_addr),
      .run_rd_data           (run_rd_data),
      .vector_chunk_chk_valid(vector_chunk_chk_valid),
      .vector_chunk_chk      (vector_chunk_chk),
      .chunk_vector_chk_ready(chunk_vector_chk_ready),
      .entry_valid           (entry_valid),
      .entry                 (entry),
      .entry_sector          (entry_sector),
      .entry_ready           (entry_ready)
  );

  // DISPATCH
  sm_vector_dispatch u_dispatch (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .entry_valid                 (entry_valid),
      .entry                       (entry),
      .entry_sector                (entry_sector),
      .entry_ready                 (entry_ready),
      .chunk_vector_rsp_valid      (chunk_vector_rsp_valid),
      .chunk_vector_rsp            (chunk_vector_rsp),
      .vector_wbuf_lookup_valid    (vector_wbuf_lookup_valid),
      .vector_wbuf_lookup          (vector_wbuf_lookup),
      .wbuf_vector_lookup_ready    (wbuf_vector_lookup_ready),
      .wbuf_vector_lookup_rsp_valid(wbuf_vector_lookup_rsp_valid),
      .wbuf_vector_lookup_rsp      (wbuf_vector_lookup_rsp),
      .wbuf_vector_slot_valid      (wbuf_vector_slot_valid),
      .wbuf_vector_slot            (wbuf_vector_slot),
      .vector_wbuf_slot_ready      (vector_wbuf_slot_ready),
      .vector_wbuf_reserve_valid   (vector_wbuf_reserve_valid),
      .vector_wbuf_reserve         (vector_wbuf_reserve),
      .wbuf_vector_reserve_ready   (wbuf_vector_reserve_ready),
      .sched_vector_opid_valid     (sched_vector_opid_valid),
      .sched_vector_opid           (sched_vector_opid),
      .vector_sched_opid_ready     (vector_sched_opid_ready),
      .vector_sched_op_valid       (vector_sched_op_valid),
      .vector_sched_op             (vector_sched_op),
      .sched_vector_op_ready       (sched_vector_op_ready),
      .vector_dma_fill_valid       (vector_dma_fill_valid),
      .vector_dma_fill             (vector_dma_fill),
      .dma_vector_fill_ready       (dma_vector_fill_ready),
      .vector_dma_bufrd_valid      (vector_dma_bufrd_valid),
      .vector_dma_bufrd            (vector_dma_bufrd),
      .dma_vector_bufrd_ready      (dma_vector_bufrd_ready),
      .vector_recover_err_valid    (vector_recover_err_valid),
      .vector_recover_err          (vector_recover_err),
      .recover_vector_err_ready    (recover_vector_err_ready),
      .vector_dma_copy_dest_valid  (vector_dma_copy_dest_valid),
      .vector_dma_copy_dest        (vector_dma_copy_dest),
      .dma_vector_copy_dest_ready  (dma_vector_copy_dest_ready),
      .vector_wbuf_copy_valid      (vector_wbuf_copy_valid),
      .vector_wbuf_copy            (vector_wbuf_copy),
      .wbuf_vector_copy_ready      (wbuf_vector_copy_ready),
      .credit_return               (credit_return),
      .write_entry_done            (write_entry_done),
      .slot_taken                  (slot_taken),
      .slots_held                  (slots_held),
      .fill_used                   (fill_used)
  );

  // BUSY TIME
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !vector_regs_idle;
    end
  end

  assign vector_log_busy = busy_q;

endmodule
