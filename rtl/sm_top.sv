// Saltmarsh-OCSSD controller top level: host ports, DRAM port and NAND channels.
module sm_top
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic msix_function_mask, // MSI-X Function Mask of the endpoint

    // HOST REGISTER PORT (AXI4-Lite slave)
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // HOST MEMORY PORT (AXI4 master)
    output logic [  HOST_ID_W-1:0] m_host_awid,
    output logic [HOST_ADDR_W-1:0] m_host_awaddr,
    output logic [            7:0] m_host_awlen,
    output logic [            2:0] m_host_awsize,
    output logic [            1:0] m_host_awburst,
    output logic                   m_host_awvalid,
    input  logic                   m_host_awready,
    output logic [HOST_DATA_W-1:0] m_host_wdata,
    output logic [           15:0] m_host_wstrb,
    output logic                   m_host_wlast,
    output logic                   m_host_wvalid,
    input  logic                   m_host_wready,
    input  logic [  HOST_ID_W-1:0] m_host_bid,
    input  logic [            1:0] m_host_bresp,
    input  logic                   m_host_bvalid,
    output logic                   m_host_bready,
    output logic [  HOST_ID_W-1:0] m_host_arid,
    output logic [HOST_ADDR_W-1:0] m_host_araddr,
    output logic [            7:0] m_host_arlen,
    output logic [            2:0] m_host_arsize,
    output logic [            1:0] m_host_arburst,
    output logic                   m_host_arvalid,
    input  logic                   m_host_arready,
    input  logic [  HOST_ID_W-1:0] m_host_rid,
    input  logic [HOST_DATA_W-1:0] m_host_rdata,
    input  logic [            1:0] m_host_rresp,
    input  logic                   m_host_rlast,
    input  logic                   m_host_rvalid,
    output logic                   m_host_rready,

    // DRAM PORT (AXI4 master)
    output logic [  DRAM_ID_W-1:0] m_dram_awid,
    output logic [DRAM_ADDR_W-1:0] m_dram_awaddr,
    output logic [            7:0] m_dram_awlen,
    output logic [            2:0] m_dram_awsize,
    output logic [            1:0] m_dram_awburst,
    output logic                   m_dram_awvalid,
    input  logic                   m_dram_awready,
    output logic [DRAM_DATA_W-1:0] m_dram_wdata,
    output logic [           15:0] m_dram_wstrb,
    output logic                   m_dram_wlast,
    output logic                   m_dram_wvalid,
    input  logic                   m_dram_wready,
    input  logic [  DRAM_ID_W-1:0] m_dram_bid,
    input  logic [            1:0] m_dram_bresp,
    input  logic                   m_dram_bvalid,
    output logic                   m_dram_bready,
    output logic [  DRAM_ID_W-1:0] m_dram_arid,
    output logic [DRAM_ADDR_W-1:0] m_dram_araddr,
    output logic [            7:0] m_dram_arlen,
    output logic [            2:0] m_dram_arsize,
    output logic [            1:0] m_dram_arburst,
    output logic                   m_dram_arvalid,
    input  logic                   m_dram_arready,
    input  logic [  DRAM_ID_W-1:0] m_dram_rid,
    input  logic [DRAM_DATA_W-1:0] m_dram_rdata,
    input  logic [            1:0] m_dram_rresp,
    input  logic                   m_dram_rlast,
    input  logic                   m_dram_rvalid,
    output logic                   m_dram_rready,

    // NAND CHANNELS
    output logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] nand_ce_n,
    output logic [NUM_CHANNELS-1:0]                       nand_cle,
    output logic [NUM_CHANNELS-1:0]                       nand_ale,
    output logic [NUM_CHANNELS-1:0]                       nand_we_n,
    output logic [NUM_CHANNELS-1:0]                       nand_re_n,
    output logic [NUM_CHANNELS-1:0][       NAND_DQ_W-1:0] nand_dq_o,
    output logic [NUM_CHANNELS-1:0]                       nand_dq_oe,
    input  logic [NUM_CHANNELS-1:0][       NAND_DQ_W-1:0] nand_dq_i,
    input  logic [NUM_CHANNELS-1:0]                       nand_dqs_i
);

  // RESET
  logic rst_n_sync;

  sm_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // CONTROL AND CONFIGURATION
  sm_ctrl_t                                                     regs_all_ctrl;
  sm_admin_queue_cfg_t                                          regs_all_admin_cfg;
  sm_vendor_cfg_t                                               regs_all_vendor;
  logic                                                         queue_regs_idle;
  logic                                                         queue_regs_fatal;
  logic                                                         admin_regs_idle;
  logic                                                         dma_regs_idle;
  logic                                                         vector_regs_idle;
  logic                                                         recover_regs_idle;
  logic                                                         sched_regs_idle;
  logic                                                         wbuf_regs_idle;
  logic                                                         chunk_regs_scan_done;
  logic                [NUM_CHANNELS-1:0]                       chan_regs_idle;
  logic                [NUM_CHANNELS-1:0][                31:0] chan_regs_busy_count;

  // DOORBELLS AND INTERRUPTS
  logic                                                         regs_queue_db_valid;
  sm_doorbell_t                                                 regs_queue_db;
  logic                                                         queue_regs_db_ready;
  logic                                                         queue_regs_irq_valid;
  logic                [       VEC_W-1:0]                       queue_regs_irq_vector;
  logic                                                         regs_queue_irq_ready;
  logic                [ NUM_VECTORS-1:0]                       regs_queue_vector_mask;
  logic                                                         regs_queue_function_mask;
  logic                [ NUM_VECTORS-1:0]                       queue_regs_pending;
  logic                                                         regs_queue_msi_valid;
  sm_msi_t                                                      regs_queue_msi;
  logic                                                         queue_regs_msi_ready;

  // QUEUE TO DMA
  logic                                                         queue_dma_rd_valid;
  sm_host_rd_req_t                                              queue_dma_rd;
  logic                                                         dma_queue_rd_ready;
  logic                                                         dma_queue_rsp_valid;
  sm_host_rd_rsp_t                                              dma_queue_rsp;
  logic                                                         queue_dma_rsp_ready;
  logic                                                         queue_dma_wr_valid;
  sm_host_wr_req_t                                              queue_dma_wr;
  logic                                                         dma_queue_wr_ready;
  logic                                                         dma_queue_wr_ack_valid;
  logic                                                         dma_queue_wr_ack_error;

  // QUEUE, ADMIN AND VECTOR
  logic                                                         queue_vector_cmd_valid;
  sm_sqe_t                                                      queue_vector_cmd;
  logic                                                         vector_queue_cmd_ready;
  logic                                                         queue_vector_tag_free_valid;
  logic                [       TAG_W-1:0]                       queue_vector_tag_free;
  logic                                                         queue_vector_abort_sq_valid;
  logic                [       QID_W-1:0]                       queue_vector_abort_sq;
  logic                                                         vector_queue_abort_sq_done;
  logic                                                         queue_admin_cmd_valid;
  sm_sqe_t                                                      queue_admin_cmd;
  logic                                                         admin_queue_cmd_ready;
  logic                                                         admin_queue_cqe_valid;
  sm_cqe_req_t                                                  admin_queue_cqe;
  logic                                                         queue_admin_cqe_ready;
  logic                                                         recover_queue_cqe_valid;
  sm_cqe_req_t                                                  recover_queue_cqe;
  logic                                                         queue_recover_cqe_ready;
  logic                                                         admin_queue_qop_valid;
  sm_qop_t                                                      admin_queue_qop;
  logic                                                         queue_admin_qop_ready;
  logic                                                         queue_admin_qop_done_valid;
  logic                [    STATUS_W-1:0]                       queue_admin_qop_status;
  sm_arb_cfg_t                                                  admin_queue_arb;
  sm_coal_cfg_t                                                 admin_queue_coal;
  logic                [ NUM_VECTORS-1:0]                       admin_queue_coal_off;

  // LOGS, EVENTS AND ABORT
  logic                                                         queue_log_db_error_valid;
  sm_db_error_t                                                 queue_log_db_error;
  logic                                                         queue_log_cqe_error_valid;
  sm_cqe_error_t                                                queue_log_cqe_error;
  logic                                                         recover_log_stat_valid;
  sm_io_stat_t                                                  recover_log_stat;
  logic                                                         vector_log_busy;
  logic                [            63:0]                       chunk_log_note_seq;
  logic                                                         log_chunk_note_rd_valid;
  logic                [  NOTE_IDX_W-1:0]                       log_chunk_note_rd_idx;
  logic                                                         chunk_log_note_rd_ready;
  logic                                                         chunk_log_note_rd_valid;
  sm_chunk_note_t                                               chunk_log_note_rd;
  logic                                                         chunk_log_die_offline;
  logic                                                         admin_log_page_valid;
  sm_log_page_req_t                                             admin_log_page;
  logic                                                         log_admin_page_ready;
  logic                                                         log_admin_beat_valid;
  logic                [ HOST_DATA_W-1:0]                       log_admin_beat;
  logic                                                         admin_log_beat_ready;
  logic                                                         admin_log_read_done_valid;
  logic                [             7:0]                       admin_log_read_done_lid;
  logic                                                         log_admin_error_event_valid;
  logic                [             7:0]                       log_admin_error_event_info;
  logic                                                         log_admin_smart_event_valid;
  logic                [             7:0]                       log_admin_smart_event_info;
  logic                                                         log_admin_note_event_valid;
  logic                                                         admin_vector_abort_valid;
  sm_abort_req_t                                                admin_vector_abort;
  logic                                                         vector_admin_abort_ready;
  logic                                                         vector_admin_abort_done_valid;
  logic                                                         vector_admin_abort_found;

  // ADMIN DATA AND CHUNK LOG READS
  logic                                                         admin_dma_req_valid;
  sm_admin_xfer_t                                               admin_dma_req;
  logic                                                         dma_admin_req_ready;
  logic                                                         admin_dma_data_valid;
  logic                [ HOST_DATA_W-1:0]                       admin_dma_data;
  logic                                                         admin_dma_data_last;
  logic                                                         dma_admin_data_ready;
  logic                                                         dma_admin_done_valid;
  logic                                                         dma_admin_done_error;
  logic                                                         admin_chunk_rd_valid;
  logic                [ CHUNK_IDX_W-1:0]                       admin_chunk_rd_idx;
  logic                                                         chunk_admin_rd_ready;
  logic                                                         chunk_admin_rd_valid;
  sm_chunk_info_t                                               chunk_admin_rd;

  // VECTOR TO DMA
  logic                                                         vector_dma_rd_valid;
  sm_host_rd_req_t                                              vector_dma_rd;
  logic                                                         dma_vector_rd_ready;
  logic                                                         dma_vector_rsp_valid;
  sm_host_rd_rsp_t                                              dma_vector_rsp;
  logic                                                         vector_dma_rsp_ready;
  logic                                                         vector_dma_prp_valid;
  sm_prp_req_t                                                  vector_dma_prp;
  logic                                                         dma_vector_prp_ready;
  logic                                                         vector_dma_fill_valid;
  sm_fill_req_t                                                 vector_dma_fill;
  logic                                                         dma_vector_fill_ready;
  logic                                                         vector_dma_bufrd_valid;
  sm_bufrd_req_t                                                vector_dma_bufrd;
  logic                                                         dma_vector_bufrd_ready;

  // VECTOR, CHUNK, WBUF AND SCHED
  logic                                                         vector_recover_cmd_valid;
  sm_cmd_hdr_t                                                  vector_recover_cmd;
  logic                                                         recover_vector_cmd_ready;
  logic                                                         vector_recover_err_valid;
  sm_entry_err_t                                                vector_recover_err;
  logic                                                         recover_vector_err_ready;
  logic                                                         vector_chunk_chk_valid;
  sm_check_req_t                                                vector_chunk_chk;
  logic                                                         chunk_vector_chk_ready;
  logic                                                         chunk_vector_rsp_valid;
  sm_check_rsp_t                                                chunk_vector_rsp;
  logic                                                         vector_wbuf_lookup_valid;
  sm_lookup_req_t                                               vector_wbuf_lookup;
  logic                                                         wbuf_vector_lookup_ready;
  logic                                                         wbuf_vector_lookup_rsp_valid;
  sm_lookup_rsp_t                                               wbuf_vector_lookup_rsp;
  logic                                                         wbuf_vector_slot_valid;
  logic                [      SLOT_W-1:0]                       wbuf_vector_slot;
  logic                                                         vector_wbuf_slot_ready;
  logic                [        SLOT_W:0]                       wbuf_vector_free_count;
  logic                                                         vector_wbuf_copy_valid;
  sm_slot_copy_t                                                vector_wbuf_copy;
  logic                                                         wbuf_vector_copy_ready;
  logic                                                         vector_dma_copy_dest_valid;
  sm_copy_dest_t                                                vector_dma_copy_dest;
  logic                                                         dma_vector_copy_dest_ready;
  logic                                                         recover_dma_copy_fail_valid;
  sm_copy_fail_t                                                recover_dma_copy_fail;
  logic                                                         dma_recover_copy_fail_ready;
  logic                                                         dma_wbuf_copy_wr_valid;
  sm_dram_wr_t                                                  dma_wbuf_copy_wr;
  logic                                                         wbuf_dma_copy_wr_ready;
  logic                                                         vector_wbuf_reserve_valid;
  sm_reserve_t                                                  vector_wbuf_reserve;
  logic                                                         wbuf_vector_reserve_ready;
  logic                                                         sched_vector_opid_valid;
  logic                [        OP_W-1:0]                       sched_vector_opid;
  logic                                                         vector_sched_opid_ready;
  logic                                                         sched_vector_credit;
  logic                                                         vector_sched_op_valid;
  sm_op_t                                                       vector_sched_op;
  logic                                                         sched_vector_op_ready;

  // CHUNK, WBUF, SCHED AND RECOVER
  logic                                                         chunk_wbuf_attach_valid;
  sm_window_t                                                   chunk_wbuf_attach;
  logic                                                         wbuf_chunk_attach_ready;
  logic                                                         wbuf_chunk_release_valid;
  sm_window_t                                                   wbuf_chunk_release;
  logic                                                         chunk_wbuf_release_ready;
  logic                                                         chunk_sched_scan_valid;
  sm_op_t                                                       chunk_sched_scan;
  logic                                                         sched_chunk_scan_ready;
  logic                                                         chunk_sched_mark_free_valid;
  logic                [ CHUNK_IDX_W-1:0]                       chunk_sched_mark_free;
  logic                                                         sched_chunk_mark_free_ready;
  logic                                                         sched_chunk_mark_done_valid;
  logic                [ CHUNK_IDX_W-1:0]                       sched_chunk_mark_done;
  logic                                                         recover_chunk_ev_valid;
  sm_chunk_event_t                                              recover_chunk_ev;
  logic                                                         chunk_recover_ev_ready;
  logic                                                         recover_chunk_offline_valid;
  logic                [       DIE_W-1:0]                       recover_chunk_offline_die;
  logic                                                         chunk_recover_offline_ready;
  logic                                                         recover_wbuf_ev_valid;
  sm_wbuf_event_t                                               recover_wbuf_ev;
  logic                                                         wbuf_recover_ev_ready;
  logic                                                         wbuf_recover_op_done_valid;
  logic                [        OP_W-1:0]                       wbuf_recover_op_done;
  logic                                                         wbuf_sched_fill_valid;
  sm_fill_done_t                                                wbuf_sched_fill;
  logic                                                         sched_wbuf_fill_ready;
  logic                                                         sched_recover_start_valid;
  sm_op_t                                                       sched_recover_start;
  logic                                                         recover_sched_start_ready;
  logic                                                         sched_recover_end_valid;
  sm_op_end_t                                                   sched_recover_end;
  logic                                                         recover_sched_end_ready;
  logic                                                         recover_sched_free_valid;
  logic                [        OP_W-1:0]                       recover_sched_free;
  logic                                                         sched_recover_free_ready;
  logic                                                         recover_sched_retry_valid;
  sm_op_t                                                       recover_sched_retry;
  logic                                                         sched_recover_retry_ready;

  // MEDIA OP ROUTING
  logic                                                         sched_route_start_valid;
  sm_op_t                                                       sched_route_start;
  logic                                                         route_sched_start_ready;
  logic                                                         sched_route_end_valid;
  sm_op_end_t                                                   sched_route_end;
  logic                                                         route_sched_end_ready;
  logic                                                         route_sched_free_valid;
  logic                [        OP_W-1:0]                       route_sched_free;
  logic                                                         sched_route_free_ready;
  logic                                                         sched_chunk_media_end_valid;
  sm_op_end_t                                                   sched_chunk_media_end;
  logic                                                         chunk_sched_media_end_ready;
  logic                                                         route_regs_idle;
  logic                                                         chunk_regs_media_idle;
  logic                [ RECORD_BITS-1:0]                       chunk_bch_record_image;
  logic                [             7:0]                       chunk_bch_record_generation;
  logic                [RECORD_UNITS-1:0]                       chunk_bch_record_retired;

  // DMA AND WBUF
  logic                                                         dma_wbuf_wr_valid;
  sm_dram_wr_t                                                  dma_wbuf_wr;
  logic                                                         wbuf_dma_wr_ready;
  logic                                                         dma_wbuf_rd_valid;
  sm_dram_rd_req_t                                              dma_wbuf_rd;
  logic                                                         wbuf_dma_rd_ready;
  logic                                                         wbuf_dma_data_valid;
  logic                [ DRAM_DATA_W-1:0]                       wbuf_dma_data;
  logic                                                         wbuf_dma_data_last;
  logic                                                         dma_wbuf_data_ready;
  logic                                                         dma_wbuf_drop_valid;
  logic                [      SLOT_W-1:0]                       dma_wbuf_drop_slot;
  logic                                                         wbuf_dma_drop_ready;
  logic                                                         dma_recover_done_valid;
  sm_xfer_done_t                                                dma_recover_done;
  logic                                                         recover_dma_done_ready;

  // SCHED AND CHANNELS
  logic                [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op_valid;
  sm_op_t              [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op;
  sm_op_pair_t         [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_pair;
  logic                [            31:0]                       sched_regs_pair_programs;
  logic                [            31:0]                       sched_regs_pair_erases;
  logic                [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] chan_sched_op_ready;
  logic                [NUM_CHANNELS-1:0]                       chan_sched_done_valid;
  sm_op_done_t         [NUM_CHANNELS-1:0]                       chan_sched_done;
  logic                [NUM_CHANNELS-1:0]                       sched_chan_done_ready;
  sm_pair_start_t      [NUM_CHANNELS-1:0]                       chan_sched_pair_start;

  // CHANNELS AND BCH
  logic                [NUM_CHANNELS-1:0]                       chan_bch_dec_valid;
  logic                [NUM_CHANNELS-1:0][                63:0] chan_bch_dec_data;
  logic                [NUM_CHANNELS-1:0]                       chan_bch_dec_last;
  sm_cw_meta_t         [NUM_CHANNELS-1:0]                       chan_bch_dec_meta;
  logic                [NUM_CHANNELS-1:0]                       bch_chan_dec_ready;
  logic                [NUM_CHANNELS-1:0]                       chan_bch_enc_valid;
  sm_enc_req_t         [NUM_CHANNELS-1:0]                       chan_bch_enc_req;
  logic                [NUM_CHANNELS-1:0]                       bch_chan_enc_ready;
  logic                [NUM_CHANNELS-1:0]                       bch_chan_enc_valid;
  logic                [NUM_CHANNELS-1:0][                63:0] bch_chan_enc_data;
  logic                [NUM_CHANNELS-1:0]                       bch_chan_enc_last;
  logic                [NUM_CHANNELS-1:0]                       chan_bch_enc_ready;

  // BCH, DMA, WBUF AND RECOVER
  logic                [NUM_DECODERS-1:0]                       bch_dma_valid;
  logic                [NUM_DECODERS-1:0][                63:0] bch_dma_data;
  logic                [NUM_DECODERS-1:0]                       bch_dma_last;
  sm_cw_meta_t         [NUM_DECODERS-1:0]                       bch_dma_meta;
  logic                [NUM_DECODERS-1:0]                       dma_bch_ready;
  logic                                                         bch_recover_valid;
  sm_cw_status_t                                                bch_recover_status;
  logic                                                         recover_bch_ready;
  logic                [NUM_ENCODERS-1:0]                       bch_wbuf_rd_valid;
  sm_enc_req_t         [NUM_ENCODERS-1:0]                       bch_wbuf_rd_req;
  logic                [NUM_ENCODERS-1:0]                       wbuf_bch_rd_ready;
  logic                [NUM_ENCODERS-1:0]                       wbuf_bch_data_valid;
  logic                [NUM_ENCODERS-1:0][               127:0] wbuf_bch_data;
  logic                [NUM_ENCODERS-1:0]                       wbuf_bch_data_last;
  logic                [NUM_ENCODERS-1:0]                       bch_wbuf_data_ready;
  logic                [NUM_ENCODERS-1:0]                       bch_src_rd_valid;
  sm_enc_req_t         [NUM_ENCODERS-1:0]                       bch_src_rd_req;
  logic                [NUM_ENCODERS-1:0]                       src_bch_rd_ready;
  logic                [NUM_ENCODERS-1:0]                       src_bch_data_valid;
  logic                [NUM_ENCODERS-1:0][               127:0] src_bch_data;
  logic                [NUM_ENCODERS-1:0]                       src_bch_data_last;
  logic                [NUM_ENCODERS-1:0]                       bch_src_data_ready;

  // REGISTERS
  sm_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .regs_all_ctrl           (regs_all_ctrl),
      .regs_all_admin_cfg      (regs_all_admin_cfg),
      .regs_all_vendor         (regs_all_vendor),
      .regs_queue_db_valid     (regs_queue_db_valid),
      .regs_queue_db           (regs_queue_db),
      .queue_regs_db_ready     (queue_regs_db_ready),
      .queue_regs_irq_valid    (queue_regs_irq_valid),
      .queue_regs_irq_vector   (queue_regs_irq_vector),
      .regs_queue_irq_ready    (regs_queue_irq_ready),
      .msix_function_mask      (msix_function_mask),
      .regs_queue_vector_mask  (regs_queue_vector_mask),
      .regs_queue_function_mask(regs_queue_function_mask),
      .queue_regs_pending      (queue_regs_pending),
      .regs_queue_msi_valid    (regs_queue_msi_valid),
      .regs_queue_msi          (regs_queue_msi),
      .queue_regs_msi_ready    (queue_regs_msi_ready),
      .queue_regs_idle         (queue_regs_idle),
      .queue_regs_fatal        (queue_regs_fatal),
      .admin_regs_idle         (admin_regs_idle),
      .dma_regs_idle           (dma_regs_idle),
      .vector_regs_idle        (vector_regs_idle),
      .recover_regs_idle       (recover_regs_idle),
      .sched_regs_idle         (sched_regs_idle),
      .wbuf_regs_idle          (wbuf_regs_idle),
      .chan_regs_idle          (chan_regs_idle),
      .chunk_regs_scan_done    (chunk_regs_scan_done),
      .chunk_regs_media_idle   (chunk_regs_media_idle && route_regs_idle),
      .chan_regs_busy_count    (chan_regs_busy_count),
      .sched_regs_pair_programs(sched_regs_pair_programs),
      .sched_regs_pair_erases  (sched_regs_pair_erases)
  );

  // QUEUES
  sm_queue u_queue (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_all_ctrl              (regs_all_ctrl),
      .regs_all_admin_cfg         (regs_all_admin_cfg),
      .regs_queue_db_valid        (regs_queue_db_valid),
      .regs_queue_db              (regs_queue_db),
      .queue_regs_db_ready        (queue_regs_db_ready),
      .queue_regs_irq_valid       (queue_regs_irq_valid),
      .queue_regs_irq_vector      (queue_regs_irq_vector),
      .regs_queue_irq_ready       (regs_queue_irq_ready),
      .regs_queue_vector_mask     (regs_queue_vector_mask),
      .regs_queue_function_mask   (regs_queue_function_mask),
      .queue_regs_pending         (queue_regs_pending),
      .regs_queue_msi_valid       (regs_queue_msi_valid),
      .regs_queue_msi             (regs_queue_msi),
      .queue_regs_msi_ready       (queue_regs_msi_ready),
      .queue_regs_idle            (queue_regs_idle),
      .queue_regs_fatal           (queue_regs_fatal),
      .queue_dma_rd_valid         (queue_dma_rd_valid),
      .queue_dma_rd               (queue_dma_rd),
      .dma_queue_rd_ready         (dma_queue_rd_ready),
      .dma_queue_rsp_valid        (dma_queue_rsp_valid),
      .dma_queue_rsp              (dma_queue_rsp),
      .queue_dma_rsp_ready        (queue_dma_rsp_ready),
      .queue_dma_wr_valid         (queue_dma_wr_valid),
      .queue_dma_wr               (queue_dma_wr),
      .dma_queue_wr_ready         (dma_queue_wr_ready),
      .dma_queue_wr_ack_valid     (dma_queue_wr_ack_valid),
      .dma_queue_wr_ack_error     (dma_queue_wr_ack_error),
      .queue_vector_cmd_valid     (queue_vector_cmd_valid),
      .queue_vector_cmd           (queue_vector_cmd),
      .vector_queue_cmd_ready     (vector_queue_cmd_ready),
      .queue_vector_tag_free_valid(queue_vector_tag_free_valid),
      .queue_vector_tag_free      (queue_vector_tag_free),
      .queue_vector_abort_sq_valid(queue_vector_abort_sq_valid),
      .queue_vector_abort_sq      (queue_vector_abort_sq),
      .vector_queue_abort_sq_done (vector_queue_abort_sq_done),
      .queue_admin_cmd_valid      (queue_admin_cmd_valid),
      .queue_admin_cmd            (queue_admin_cmd),
      .admin_queue_cmd_ready      (admin_queue_cmd_ready),
      .admin_queue_cqe_valid      (admin_queue_cqe_valid),
      .admin_queue_cqe            (admin_queue_cqe),
      .queue_admin_cqe_ready      (queue_admin_cqe_ready),
      .recover_queue_cqe_valid    (recover_queue_cqe_valid),
      .recover_queue_cqe          (recover_queue_cqe),
      .queue_recover_cqe_ready    (queue_recover_cqe_ready),
      .admin_queue_qop_valid      (admin_queue_qop_valid),
      .admin_queue_qop            (admin_queue_qop),
      .queue_admin_qop_ready      (queue_admin_qop_ready),
      .queue_admin_qop_done_valid (queue_admin_qop_done_valid),
      .queue_admin_qop_status     (queue_admin_qop_status),
      .admin_queue_arb            (admin_queue_arb),
      .admin_queue_coal           (admin_queue_coal),
      .admin_queue_coal_off       (admin_queue_coal_off),
      .queue_log_db_error_valid   (queue_log_db_error_valid),
      .queue_log_db_error         (queue_log_db_error),
      .queue_log_cqe_error_valid  (queue_log_cqe_error_valid),
      .queue_log_cqe_error        (queue_log_cqe_error)
  );

  // ADMIN
  sm_admin u_admin (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .regs_all_ctrl                (regs_all_ctrl),
      .admin_regs_idle              (admin_regs_idle),
      .queue_admin_cmd_valid        (queue_admin_cmd_valid),
      .queue_admin_cmd              (queue_admin_cmd),
      .admin_queue_cmd_ready        (admin_queue_cmd_ready),
      .admin_queue_cqe_valid        (admin_queue_cqe_valid),
      .admin_queue_cqe              (admin_queue_cqe),
      .queue_admin_cqe_ready        (queue_admin_cqe_ready),
      .admin_queue_qop_valid        (admin_queue_qop_valid),
      .admin_queue_qop              (admin_queue_qop),
      .queue_admin_qop_ready        (queue_admin_qop_ready),
      .queue_admin_qop_done_valid   (queue_admin_qop_done_valid),
      .queue_admin_qop_status       (queue_admin_qop_status),
      .admin_queue_arb              (admin_queue_arb),
      .admin_queue_coal             (admin_queue_coal),
      .admin_queue_coal_off         (admin_queue_coal_off),
      .admin_dma_req_valid          (admin_dma_req_valid),
      .admin_dma_req                (admin_dma_req),
      .dma_admin_req_ready          (dma_admin_req_ready),
      .admin_dma_data_valid         (admin_dma_data_valid),
      .admin_dma_data               (admin_dma_data),
      .admin_dma_data_last          (admin_dma_data_last),
      .dma_admin_data_ready         (dma_admin_data_ready),
      .dma_admin_done_valid         (dma_admin_done_valid),
      .dma_admin_done_error         (dma_admin_done_error),
      .admin_chunk_rd_valid         (admin_chunk_rd_valid),
      .admin_chunk_rd_idx           (admin_chunk_rd_idx),
      .chunk_admin_rd_ready         (chunk_admin_rd_ready),
      .chunk_admin_rd_valid         (chunk_admin_rd_valid),
      .chunk_admin_rd               (chunk_admin_rd),
      .admin_vector_abort_valid     (admin_vector_abort_valid),
      .admin_vector_abort           (admin_vector_abort),
      .vector_admin_abort_ready     (vector_admin_abort_ready),
      .vector_admin_abort_done_valid(vector_admin_abort_done_valid),
      .vector_admin_abort_found     (vector_admin_abort_found),
      .admin_log_page_valid         (admin_log_page_valid),
      .admin_log_page               (admin_log_page),
      .log_admin_page_ready         (log_admin_page_ready),
      .log_admin_beat_valid         (log_admin_beat_valid),
      .log_admin_beat               (log_admin_beat),
      .admin_log_beat_ready         (admin_log_beat_ready),
      .admin_log_read_done_valid    (admin_log_read_done_valid),
      .admin_log_read_done_lid      (admin_log_read_done_lid),
      .log_admin_error_event_valid  (log_admin_error_event_valid),
      .log_admin_error_event_info   (log_admin_error_event_info),
      .log_admin_smart_event_valid  (log_admin_smart_event_valid),
      .log_admin_smart_event_info   (log_admin_smart_event_info),
      .log_admin_note_event_valid   (log_admin_note_event_valid)
  );

  // ADMIN LOGS
  sm_admin_log u_admin_log (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_all_ctrl              (regs_all_ctrl),
      .queue_log_cqe_error_valid  (queue_log_cqe_error_valid),
      .queue_log_cqe_error        (queue_log_cqe_error),
      .queue_log_db_error_valid   (queue_log_db_error_valid),
      .queue_log_db_error         (queue_log_db_error),
      .recover_log_stat_valid     (recover_log_stat_valid),
      .recover_log_stat           (recover_log_stat),
      .vector_log_busy            (vector_log_busy),
      .chunk_log_note_seq         (chunk_log_note_seq),
      .log_chunk_note_rd_valid    (log_chunk_note_rd_valid),
      .log_chunk_note_rd_idx      (log_chunk_note_rd_idx),
      .chunk_log_note_rd_ready    (chunk_log_note_rd_ready),
      .chunk_log_note_rd_valid    (chunk_log_note_rd_valid),
      .chunk_log_note_rd          (chunk_log_note_rd),
      .chunk_log_die_offline      (chunk_log_die_offline),
      .admin_log_page_valid       (admin_log_page_valid),
      .admin_log_page             (admin_log_page),
      .log_admin_page_ready       (log_admin_page_ready),
      .log_admin_beat_valid       (log_admin_beat_valid),
      .log_admin_beat             (log_admin_beat),
      .admin_log_beat_ready       (admin_log_beat_ready),
      .admin_log_read_done_valid  (admin_log_read_done_valid),
      .admin_log_read_done_lid    (admin_log_read_done_lid),
      .log_admin_error_event_valid(log_admin_error_event_valid),
      .log_admin_error_event_info (log_admin_error_event_info),
      .log_admin_smart_event_valid(log_admin_smart_event_valid),
      .log_admin_smart_event_info (log_admin_smart_event_info),
      .log_admin_note_event_valid (log_admin_note_event_valid)
  );

  // HOST DMA
  sm_dma u_dma (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_all_ctrl              (regs_all_ctrl),
      .dma_regs_idle              (dma_regs_idle),
      .m_host_awid                (m_host_awid),
      .m_host_awaddr              (m_host_awaddr),
      .m_host_awlen               (m_host_awlen),
      .m_host_awsize              (m_host_awsize),
      .m_host_awburst             (m_host_awburst),
      .m_host_awvalid             (m_host_awvalid),
      .m_host_awready             (m_host_awready),
      .m_host_wdata               (m_host_wdata),
      .m_host_wstrb               (m_host_wstrb),
      .m_host_wlast               (m_host_wlast),
      .m_host_wvalid              (m_host_wvalid),
      .m_host_wready              (m_host_wready),
      .m_host_bid                 (m_host_bid),
      .m_host_bresp               (m_host_bresp),
      .m_host_bvalid              (m_host_bvalid),
      .m_host_bready              (m_host_bready),
      .m_host_arid                (m_host_arid),
      .m_host_araddr              (m_host_araddr),
      .m_host_arlen               (m_host_arlen),
      .m_host_arsize              (m_host_arsize),
      .m_host_arburst             (m_host_arburst),
      .m_host_arvalid             (m_host_arvalid),
      .m_host_arready             (m_host_arready),
      .m_host_rid                 (m_host_rid),
      .m_host_rdata               (m_host_rdata),
      .m_host_rresp               (m_host_rresp),
      .m_host_rlast               (m_host_rlast),
      .m_host_rvalid              (m_host_rvalid),
      .m_host_rready              (m_host_rready),
      .queue_dma_rd_valid         (queue_dma_rd_valid),
      .queue_dma_rd               (queue_dma_rd),
      .dma_queue_rd_ready         (dma_queue_rd_ready),
      .dma_queue_rsp_valid        (dma_queue_rsp_valid),
      .dma_queue_rsp              (dma_queue_rsp),
      .queue_dma_rsp_ready        (queue_dma_rsp_ready),
      .queue_dma_wr_valid         (queue_dma_wr_valid),
      .queue_dma_wr               (queue_dma_wr),
      .dma_queue_wr_ready         (dma_queue_wr_ready),
      .dma_queue_wr_ack_valid     (dma_queue_wr_ack_valid),
      .dma_queue_wr_ack_error     (dma_queue_wr_ack_error),
      .admin_dma_req_valid        (admin_dma_req_valid),
      .admin_dma_req              (admin_dma_req),
      .dma_admin_req_ready        (dma_admin_req_ready),
      .admin_dma_data_valid       (admin_dma_data_valid),
      .admin_dma_data             (admin_dma_data),
      .admin_dma_data_last        (admin_dma_data_last),
      .dma_admin_data_ready       (dma_admin_data_ready),
      .dma_admin_done_valid       (dma_admin_done_valid),
      .dma_admin_done_error       (dma_admin_done_error),
      .vector_dma_rd_valid        (vector_dma_rd_valid),
      .vector_dma_rd              (vector_dma_rd),
      .dma_vector_rd_ready        (dma_vector_rd_ready),
      .dma_vector_rsp_valid       (dma_vector_rsp_valid),
      .dma_vector_rsp             (dma_vector_rsp),
      .vector_dma_rsp_ready       (vector_dma_rsp_ready),
      .vector_dma_prp_valid       (vector_dma_prp_valid),
      .vector_dma_prp             (vector_dma_prp),
      .dma_vector_prp_ready       (dma_vector_prp_ready),
      .vector_dma_fill_valid      (vector_dma_fill_valid),
      .vector_dma_fill            (vector_dma_fill),
      .dma_vector_fill_ready      (dma_vector_fill_ready),
      .vector_dma_bufrd_valid     (vector_dma_bufrd_valid),
      .vector_dma_bufrd           (vector_dma_bufrd),
      .dma_vector_bufrd_ready     (dma_vector_bufrd_ready),
      .vector_dma_copy_dest_valid (vector_dma_copy_dest_valid),
      .vector_dma_copy_dest       (vector_dma_copy_dest),
      .dma_vector_copy_dest_ready (dma_vector_copy_dest_ready),
      .recover_dma_copy_fail_valid(recover_dma_copy_fail_valid),
      .recover_dma_copy_fail      (recover_dma_copy_fail),
      .dma_recover_copy_fail_ready(dma_recover_copy_fail_ready),
      .dma_wbuf_wr_valid          (dma_wbuf_wr_valid),
      .dma_wbuf_wr                (dma_wbuf_wr),
      .wbuf_dma_wr_ready          (wbuf_dma_wr_ready),
      .dma_wbuf_copy_wr_valid     (dma_wbuf_copy_wr_valid),
      .dma_wbuf_copy_wr           (dma_wbuf_copy_wr),
      .wbuf_dma_copy_wr_ready     (wbuf_dma_copy_wr_ready),
      .dma_wbuf_rd_valid          (dma_wbuf_rd_valid),
      .dma_wbuf_rd                (dma_wbuf_rd),
      .wbuf_dma_rd_ready          (wbuf_dma_rd_ready),
      .wbuf_dma_data_valid        (wbuf_dma_data_valid),
      .wbuf_dma_data              (wbuf_dma_data),
      .wbuf_dma_data_last         (wbuf_dma_data_last),
      .dma_wbuf_data_ready        (dma_wbuf_data_ready),
      .dma_wbuf_drop_valid        (dma_wbuf_drop_valid),
      .dma_wbuf_drop_slot         (dma_wbuf_drop_slot),
      .wbuf_dma_drop_ready        (wbuf_dma_drop_ready),
      .bch_dma_valid              (bch_dma_valid),
      .bch_dma_data               (bch_dma_data),
      .bch_dma_last               (bch_dma_last),
      .bch_dma_meta               (bch_dma_meta),
      .dma_bch_ready              (dma_bch_ready),
      .dma_recover_done_valid     (dma_recover_done_valid),
      .dma_recover_done           (dma_recover_done),
      .recover_dma_done_ready     (recover_dma_done_ready)
  );

  // VECTOR COMMANDS
  sm_vector u_vector (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .regs_all_ctrl                (regs_all_ctrl),
      .vector_regs_idle             (vector_regs_idle),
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
      .vector_log_busy              (vector_log_busy),
      .vector_recover_cmd_valid     (vector_recover_cmd_valid),
      .vector_recover_cmd           (vector_recover_cmd),
      .recover_vector_cmd_ready     (recover_vector_cmd_ready),
      .vector_recover_err_valid     (vector_recover_err_valid),
      .vector_recover_err           (vector_recover_err),
      .recover_vector_err_ready     (recover_vector_err_ready),
      .vector_dma_rd_valid          (vector_dma_rd_valid),
      .vector_dma_rd                (vector_dma_rd),
      .dma_vector_rd_ready          (dma_vector_rd_ready),
      .dma_vector_rsp_valid         (dma_vector_rsp_valid),
      .dma_vector_rsp               (dma_vector_rsp),
      .vector_dma_rsp_ready         (vector_dma_rsp_ready),
      .vector_dma_prp_valid         (vector_dma_prp_valid),
      .vector_dma_prp               (vector_dma_prp),
      .dma_vector_prp_ready         (dma_vector_prp_ready),
      .vector_dma_fill_valid        (vector_dma_fill_valid),
      .vector_dma_fill              (vector_dma_fill),
      .dma_vector_fill_ready        (dma_vector_fill_ready),
      .vector_dma_bufrd_valid       (vector_dma_bufrd_valid),
      .vector_dma_bufrd             (vector_dma_bufrd),
      .dma_vector_bufrd_ready       (dma_vector_bufrd_ready),
      .vector_chunk_chk_valid       (vector_chunk_chk_valid),
      .vector_chunk_chk             (vector_chunk_chk),
      .chunk_vector_chk_ready       (chunk_vector_chk_ready),
      .chunk_vector_rsp_valid       (chunk_vector_rsp_valid),
      .chunk_vector_rsp             (chunk_vector_rsp),
      .vector_wbuf_lookup_valid     (vector_wbuf_lookup_valid),
      .vector_wbuf_lookup           (vector_wbuf_lookup),
      .wbuf_vector_lookup_ready     (wbuf_vector_lookup_ready),
      .wbuf_vector_lookup_rsp_valid (wbuf_vector_lookup_rsp_valid),
      .wbuf_vector_lookup_rsp       (wbuf_vector_lookup_rsp),
      .wbuf_vector_slot_valid       (wbuf_vector_slot_valid),
      .wbuf_vector_slot             (wbuf_vector_slot),
      .vector_wbuf_slot_ready       (vector_wbuf_slot_ready),
      .wbuf_vector_free_count       (wbuf_vector_free_count),
      .vector_wbuf_reserve_valid    (vector_wbuf_reserve_valid),
      .vector_wbuf_reserve          (vector_wbuf_reserve),
      .wbuf_vector_reserve_ready    (wbuf_vector_reserve_ready),
      .vector_wbuf_copy_valid       (vector_wbuf_copy_valid),
      .vector_wbuf_copy             (vector_wbuf_copy),
      .wbuf_vector_copy_ready       (wbuf_vector_copy_ready),
      .vector_dma_copy_dest_valid   (vector_dma_copy_dest_valid),
      .vector_dma_copy_dest         (vector_dma_copy_dest),
      .dma_vector_copy_dest_ready   (dma_vector_copy_dest_ready),
      .sched_vector_opid_valid      (sched_vector_opid_valid),
      .sched_vector_opid            (sched_vector_opid),
      .vector_sched_opid_ready      (vector_sched_opid_ready),
      .sched_vector_credit          (sched_vector_credit),
      .vector_sched_op_valid        (vector_sched_op_valid),
      .vector_sched_op              (vector_sched_op),
      .sched_vector_op_ready        (sched_vector_op_ready)
  );

  // CHUNK TABLE
  sm_chunk u_chunk (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_all_ctrl              (regs_all_ctrl),
      .chunk_regs_scan_done       (chunk_regs_scan_done),
      .vector_chunk_chk_valid     (vector_chunk_chk_valid),
      .vector_chunk_chk           (vector_chunk_chk),
      .chunk_vector_chk_ready     (chunk_vector_chk_ready),
      .chunk_vector_rsp_valid     (chunk_vector_rsp_valid),
      .chunk_vector_rsp           (chunk_vector_rsp),
      .recover_chunk_ev_valid     (recover_chunk_ev_valid),
      .recover_chunk_ev           (recover_chunk_ev),
      .chunk_recover_ev_ready     (chunk_recover_ev_ready),
      .recover_chunk_offline_valid(recover_chunk_offline_valid),
      .recover_chunk_offline_die  (recover_chunk_offline_die),
      .chunk_recover_offline_ready(chunk_recover_offline_ready),
      .chunk_wbuf_attach_valid    (chunk_wbuf_attach_valid),
      .chunk_wbuf_attach          (chunk_wbuf_attach),
      .wbuf_chunk_attach_ready    (wbuf_chunk_attach_ready),
      .wbuf_chunk_release_valid   (wbuf_chunk_release_valid),
      .wbuf_chunk_release         (wbuf_chunk_release),
      .chunk_wbuf_release_ready   (chunk_wbuf_release_ready),
      .chunk_sched_scan_valid     (chunk_sched_scan_valid),
      .chunk_sched_scan           (chunk_sched_scan),
      .sched_chunk_scan_ready     (sched_chunk_scan_ready),
      .chunk_sched_mark_free_valid(chunk_sched_mark_free_valid),
      .chunk_sched_mark_free      (chunk_sched_mark_free),
      .sched_chunk_mark_free_ready(sched_chunk_mark_free_ready),
      .sched_chunk_mark_done_valid(sched_chunk_mark_done_valid),
      .sched_chunk_mark_done      (sched_chunk_mark_done),
      .admin_chunk_rd_valid       (admin_chunk_rd_valid),
      .admin_chunk_rd_idx         (admin_chunk_rd_idx),
      .chunk_admin_rd_ready       (chunk_admin_rd_ready),
      .chunk_admin_rd_valid       (chunk_admin_rd_valid),
      .chunk_admin_rd             (chunk_admin_rd),
      .bch_chunk_dec_valid        (bch_dma_valid & dma_bch_ready),
      .bch_chunk_dec_data         (bch_dma_data),
      .bch_chunk_dec_last         (bch_dma_last),
      .bch_chunk_dec_meta         (bch_dma_meta),
      .sched_chunk_media_end_valid(sched_chunk_media_end_valid),
      .sched_chunk_media_end      (sched_chunk_media_end),
      .chunk_sched_media_end_ready(chunk_sched_media_end_ready),
      .chunk_bch_record_image     (chunk_bch_record_image),
      .chunk_bch_record_generation(chunk_bch_record_generation),
      .chunk_bch_record_retired   (chunk_bch_record_retired),
      .chunk_regs_media_idle      (chunk_regs_media_idle),
      .chunk_log_note_seq         (chunk_log_note_seq),
      .log_chunk_note_rd_valid    (log_chunk_note_rd_valid),
      .log_chunk_note_rd_idx      (log_chunk_note_rd_idx),
      .chunk_log_note_rd_ready    (chunk_log_note_rd_ready),
      .chunk_log_note_rd_valid    (chunk_log_note_rd_valid),
      .chunk_log_note_rd          (chunk_log_note_rd),
      .chunk_log_die_offline      (chunk_log_die_offline)
  );

  // WRITE BUFFER
  sm_wbuf u_wbuf (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .regs_all_ctrl               (regs_all_ctrl),
      .wbuf_regs_idle              (wbuf_regs_idle),
      .m_dram_awid                 (m_dram_awid),
      .m_dram_awaddr               (m_dram_awaddr),
      .m_dram_awlen                (m_dram_awlen),
      .m_dram_awsize               (m_dram_awsize),
      .m_dram_awburst              (m_dram_awburst),
      .m_dram_awvalid              (m_dram_awvalid),
      .m_dram_awready              (m_dram_awready),
      .m_dram_wdata                (m_dram_wdata),
      .m_dram_wstrb                (m_dram_wstrb),
      .m_dram_wlast                (m_dram_wlast),
      .m_dram_wvalid               (m_dram_wvalid),
      .m_dram_wready               (m_dram_wready),
      .m_dram_bid                  (m_dram_bid),
      .m_dram_bresp                (m_dram_bresp),
      .m_dram_bvalid               (m_dram_bvalid),
      .m_dram_bready               (m_dram_bready),
      .m_dram_arid                 (m_dram_arid),
      .m_dram_araddr               (m_dram_araddr),
      .m_dram_arlen                (m_dram_arlen),
      .m_dram_arsize               (m_dram_arsize),
      .m_dram_arburst              (m_dram_arburst),
      .m_dram_arvalid              (m_dram_arvalid),
      .m_dram_arready              (m_dram_arready),
      .m_dram_rid                  (m_dram_rid),
      .m_dram_rdata                (m_dram_rdata),
      .m_dram_rresp                (m_dram_rresp),
      .m_dram_rlast                (m_dram_rlast),
      .m_dram_rvalid               (m_dram_rvalid),
      .m_dram_rready               (m_dram_rready),
      .vector_wbuf_lookup_valid    (vector_wbuf_lookup_valid),
      .vector_wbuf_lookup          (vector_wbuf_lookup),
      .wbuf_vector_lookup_ready    (wbuf_vector_lookup_ready),
      .wbuf_vector_lookup_rsp_valid(wbuf_vector_lookup_rsp_valid),
      .wbuf_vector_lookup_rsp      (wbuf_vector_lookup_rsp),
      .wbuf_vector_slot_valid      (wbuf_vector_slot_valid),
      .wbuf_vector_slot            (wbuf_vector_slot),
      .vector_wbuf_slot_ready      (vector_wbuf_slot_ready),
      .wbuf_vector_free_count      (wbuf_vector_free_count),
      .vector_wbuf_reserve_valid   (vector_wbuf_reserve_valid),
      .vector_wbuf_reserve         (vector_wbuf_reserve),
      .wbuf_vector_reserve_ready   (wbuf_vector_reserve_ready),
      .vector_wbuf_copy_valid      (vector_wbuf_copy_valid),
      .vector_wbuf_copy            (vector_wbuf_copy),
      .wbuf_vector_copy_ready      (wbuf_vector_copy_ready),
      .dma_wbuf_copy_wr_valid      (dma_wbuf_copy_wr_valid),
      .dma_wbuf_copy_wr            (dma_wbuf_copy_wr),
      .wbuf_dma_copy_wr_ready      (wbuf_dma_copy_wr_ready),
      .dma_wbuf_wr_valid           (dma_wbuf_wr_valid),
      .dma_wbuf_wr                 (dma_wbuf_wr),
      .wbuf_dma_wr_ready           (wbuf_dma_wr_ready),
      .dma_wbuf_rd_valid           (dma_wbuf_rd_valid),
      .dma_wbuf_rd                 (dma_wbuf_rd),
      .wbuf_dma_rd_ready           (wbuf_dma_rd_ready),
      .wbuf_dma_data_valid         (wbuf_dma_data_valid),
      .wbuf_dma_data               (wbuf_dma_data),
      .wbuf_dma_data_last          (wbuf_dma_data_last),
      .dma_wbuf_data_ready         (dma_wbuf_data_ready),
      .dma_wbuf_drop_valid         (dma_wbuf_drop_valid),
      .dma_wbuf_drop_slot          (dma_wbuf_drop_slot),
      .wbuf_dma_drop_ready         (wbuf_dma_drop_ready),
      .bch_wbuf_rd_valid           (bch_wbuf_rd_valid),
      .bch_wbuf_rd_req             (bch_wbuf_rd_req),
      .wbuf_bch_rd_ready           (wbuf_bch_rd_ready),
      .wbuf_bch_data_valid         (wbuf_bch_data_valid),
      .wbuf_bch_data               (wbuf_bch_data),
      .wbuf_bch_data_last          (wbuf_bch_data_last),
      .bch_wbuf_data_ready         (bch_wbuf_data_ready),
      .wbuf_sched_fill_valid       (wbuf_sched_fill_valid),
      .wbuf_sched_fill             (wbuf_sched_fill),
      .sched_wbuf_fill_ready       (sched_wbuf_fill_ready),
      .chunk_wbuf_attach_valid     (chunk_wbuf_attach_valid),
      .chunk_wbuf_attach           (chunk_wbuf_attach),
      .wbuf_chunk_attach_ready     (wbuf_chunk_attach_ready),
      .wbuf_chunk_release_valid    (wbuf_chunk_release_valid),
      .wbuf_chunk_release          (wbuf_chunk_release),
      .chunk_wbuf_release_ready    (chunk_wbuf_release_ready),
      .recover_wbuf_ev_valid       (recover_wbuf_ev_valid),
      .recover_wbuf_ev             (recover_wbuf_ev),
      .wbuf_recover_ev_ready       (wbuf_recover_ev_ready),
      .wbuf_recover_op_done_valid  (wbuf_recover_op_done_valid),
      .wbuf_recover_op_done        (wbuf_recover_op_done)
  );

  // DIE SCHEDULER
  sm_sched u_sched (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .regs_all_ctrl              (regs_all_ctrl),
      .regs_all_vendor            (regs_all_vendor),
      .sched_regs_idle            (sched_regs_idle),
      .sched_vector_opid_valid    (sched_vector_opid_valid),
      .sched_vector_opid          (sched_vector_opid),
      .vector_sched_opid_ready    (vector_sched_opid_ready),
      .sched_vector_credit        (sched_vector_credit),
      .vector_sched_op_valid      (vector_sched_op_valid),
      .vector_sched_op            (vector_sched_op),
      .sched_vector_op_ready      (sched_vector_op_ready),
      .chunk_sched_scan_valid     (chunk_sched_scan_valid),
      .chunk_sched_scan           (chunk_sched_scan),
      .sched_chunk_scan_ready     (sched_chunk_scan_ready),
      .chunk_sched_mark_free_valid(chunk_sched_mark_free_valid),
      .chunk_sched_mark_free      (chunk_sched_mark_free),
      .sched_chunk_mark_free_ready(sched_chunk_mark_free_ready),
      .sched_chunk_mark_done_valid(sched_chunk_mark_done_valid),
      .sched_chunk_mark_done      (sched_chunk_mark_done),
      .wbuf_sched_fill_valid      (wbuf_sched_fill_valid),
      .wbuf_sched_fill            (wbuf_sched_fill),
      .sched_wbuf_fill_ready      (sched_wbuf_fill_ready),
      .sched_chan_op_valid        (sched_chan_op_valid),
      .sched_chan_op              (sched_chan_op),
      .sched_chan_pair            (sched_chan_pair),
      .chan_sched_op_ready        (chan_sched_op_ready),
      .chan_sched_done_valid      (chan_sched_done_valid),
      .chan_sched_done            (chan_sched_done),
      .sched_chan_done_ready      (sched_chan_done_ready),
      .chan_sched_pair_start      (chan_sched_pair_start),
      .sched_recover_start_valid  (sched_route_start_valid),
      .sched_recover_start        (sched_route_start),
      .recover_sched_start_ready  (route_sched_start_ready),
      .sched_recover_end_valid    (sched_route_end_valid),
      .sched_recover_end          (sched_route_end),
      .recover_sched_end_ready    (route_sched_end_ready),
      .recover_sched_free_valid   (route_sched_free_valid),
      .recover_sched_free         (route_sched_free),
      .sched_recover_free_ready   (sched_route_free_ready),
      .recover_sched_retry_valid  (recover_sched_retry_valid),
      .recover_sched_retry        (recover_sched_retry),
      .sched_recover_retry_ready  (sched_recover_retry_ready),
      .sched_regs_pair_programs   (sched_regs_pair_programs),
      .sched_regs_pair_erases     (sched_regs_pair_erases)
  );

  // MEDIA OP ROUTING
  sm_media_route u_media_route (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .sched_start_valid  (sched_route_start_valid),
      .sched_start        (sched_route_start),
      .sched_start_ready  (route_sched_start_ready),
      .sched_end_valid    (sched_route_end_valid),
      .sched_end          (sched_route_end),
      .sched_end_ready    (route_sched_end_ready),
      .recover_start_valid(sched_recover_start_valid),
      .recover_start      (sched_recover_start),
      .recover_start_ready(recover_sched_start_ready),
      .recover_end_valid  (sched_recover_end_valid),
      .recover_end        (sched_recover_end),
      .recover_end_ready  (recover_sched_end_ready),
      .media_end_valid    (sched_chunk_media_end_valid),
      .media_end          (sched_chunk_media_end),
      .media_end_ready    (chunk_sched_media_end_ready),
      .recover_free_valid (recover_sched_free_valid),
      .recover_free       (recover_sched_free),
      .recover_free_ready (sched_recover_free_ready),
      .sched_free_valid   (route_sched_free_valid),
      .sched_free         (route_sched_free),
      .sched_free_ready   (sched_route_free_ready),
      .idle               (route_regs_idle)
  );

  // NAND CHANNELS
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    sm_chan #(
        .CHANNEL(ch)
    ) u_chan (
        .clk                  (clk),
        .rst_n                (rst_n_sync),
        .regs_all_ctrl        (regs_all_ctrl),
        .regs_all_vendor      (regs_all_vendor),
        .chan_regs_idle       (chan_regs_idle[ch]),
        .chan_regs_busy_count (chan_regs_busy_count[ch]),
        .sched_chan_op_valid  (sched_chan_op_valid[ch]),
        .sched_chan_op        (sched_chan_op[ch]),
        .sched_chan_pair      (sched_chan_pair[ch]),
        .chan_sched_op_ready  (chan_sched_op_ready[ch]),
        .chan_sched_done_valid(chan_sched_done_valid[ch]),
        .chan_sched_done      (chan_sched_done[ch]),
        .sched_chan_done_ready(sched_chan_done_ready[ch]),
        .chan_sched_pair_start(chan_sched_pair_start[ch]),
        .chan_bch_dec_valid   (chan_bch_dec_valid[ch]),
        .chan_bch_dec_data    (chan_bch_dec_data[ch]),
        .chan_bch_dec_last    (chan_bch_dec_last[ch]),
        .chan_bch_dec_meta    (chan_bch_dec_meta[ch]),
        .bch_chan_dec_ready   (bch_chan_dec_ready[ch]),
        .chan_bch_enc_valid   (chan_bch_enc_valid[ch]),
        .chan_bch_enc_req     (chan_bch_enc_req[ch]),
        .bch_chan_enc_ready   (bch_chan_enc_ready[ch]),
        .bch_chan_enc_valid   (bch_chan_enc_valid[ch]),
        .bch_chan_enc_data    (bch_chan_enc_data[ch]),
        .bch_chan_enc_last    (bch_chan_enc_last[ch]),
        .chan_bch_enc_ready   (chan_bch_enc_ready[ch]),
        .nand_ce_n            (nand_ce_n[ch]),
        .nand_cle             (nand_cle[ch]),
        .nand_ale             (nand_ale[ch]),
        .nand_we_n            (nand_we_n[ch]),
        .nand_re_n            (nand_re_n[ch]),
        .nand_dq_o            (nand_dq_o[ch]),
        .nand_dq_oe           (nand_dq_oe[ch]),
        .nand_dq_i            (nand_dq_i[ch]),
        .nand_dqs_i           (nand_dqs_i[ch])
    );
  end

  // BCH
  sm_bch u_bch (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .chan_bch_dec_valid (chan_bch_dec_valid),
      .chan_bch_dec_data  (chan_bch_dec_data),
      .chan_bch_dec_last  (chan_bch_dec_last),
      .chan_bch_dec_meta  (chan_bch_dec_meta),
      .bch_chan_dec_ready (bch_chan_dec_ready),
      .bch_dma_valid      (bch_dma_valid),
      .bch_dma_data       (bch_dma_data),
      .bch_dma_last       (bch_dma_last),
      .bch_dma_meta       (bch_dma_meta),
      .dma_bch_ready      (dma_bch_ready),
      .bch_recover_valid  (bch_recover_valid),
      .bch_recover_status (bch_recover_status),
      .recover_bch_ready  (recover_bch_ready),
      .chan_bch_enc_valid (chan_bch_enc_valid),
      .chan_bch_enc_req   (chan_bch_enc_req),
      .bch_chan_enc_ready (bch_chan_enc_ready),
      .bch_wbuf_rd_valid  (bch_src_rd_valid),
      .bch_wbuf_rd_req    (bch_src_rd_req),
      .wbuf_bch_rd_ready  (src_bch_rd_ready),
      .wbuf_bch_data_valid(src_bch_data_valid),
      .wbuf_bch_data      (src_bch_data),
      .wbuf_bch_data_last (src_bch_data_last),
      .bch_wbuf_data_ready(bch_src_data_ready),
      .bch_chan_enc_valid (bch_chan_enc_valid),
      .bch_chan_enc_data  (bch_chan_enc_data),
      .bch_chan_enc_last  (bch_chan_enc_last),
      .chan_bch_enc_ready (chan_bch_enc_ready)
  );

  // ENCODER DATA SOURCES
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : g_enc_source
    sm_enc_source u_enc_source (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .rd_valid         (bch_src_rd_valid[e]),
        .rd_req           (bch_src_rd_req[e]),
        .rd_ready         (src_bch_rd_ready[e]),
        .data_valid       (src_bch_data_valid[e]),
        .data             (src_bch_data[e]),
        .data_last        (src_bch_data_last[e]),
        .data_ready       (bch_src_data_ready[e]),
        .wbuf_rd_valid    (bch_wbuf_rd_valid[e]),
        .wbuf_rd_req      (bch_wbuf_rd_req[e]),
        .wbuf_rd_ready    (wbuf_bch_rd_ready[e]),
        .wbuf_data_valid  (wbuf_bch_data_valid[e]),
        .wbuf_data        (wbuf_bch_data[e]),
        .wbuf_data_last   (wbuf_bch_data_last[e]),
        .wbuf_data_ready  (bch_wbuf_data_ready[e]),
        .record_image     (chunk_bch_record_image),
        .record_generation(chunk_bch_record_generation),
        .record_retired   (chunk_bch_record_retired)
    );
  end

  // COMPLETION HUB
  sm_recover u_recover (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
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
      .recover_dma_copy_fail_valid(recover_dma_copy_fail_valid),
      .recover_dma_copy_fail      (recover_dma_copy_fail),
      .dma_recover_copy_fail_ready(dma_recover_copy_fail_ready),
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
      .recover_log_stat           (recover_log_stat)
  );

endmodule
