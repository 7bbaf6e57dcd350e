// Host memory DMA engine.
module sm_dma
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  sm_ctrl_t regs_all_ctrl,
    output logic     dma_regs_idle,

    // HOST MEMORY PORT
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

    // QUEUE CLIENT
    input  logic            queue_dma_rd_valid,
    input  sm_host_rd_req_t queue_dma_rd,
    output logic            dma_queue_rd_ready,
    output logic            dma_queue_rsp_valid,
    output sm_host_rd_rsp_t dma_queue_rsp,
    input  logic            queue_dma_rsp_ready,
    input  logic            queue_dma_wr_valid,
    input  sm_host_wr_req_t queue_dma_wr,
    output logic            dma_queue_wr_ready,
    output logic            dma_queue_wr_ack_valid,
    output logic            dma_queue_wr_ack_error,

    // ADMIN CLIENT
    input  logic                             admin_dma_req_valid,
    input  sm_admin_xfer_t                   admin_dma_req,
    output logic                             dma_admin_req_ready,
    input  logic                             admin_dma_data_valid,
    input  logic           [HOST_DATA_W-1:0] admin_dma_data,
    input  logic                             admin_dma_data_last,
    output logic                             dma_admin_data_ready,
    output logic                             dma_admin_done_valid,
    output logic                             dma_admin_done_error,

    // VECTOR CLIENT
    input  logic            vector_dma_rd_valid,
    input  sm_host_rd_req_t vector_dma_rd,
    output logic            dma_vector_rd_ready,
    output logic            dma_vector_rsp_valid,
    output sm_host_rd_rsp_t dma_vector_rsp,
    input  logic            vector_dma_rsp_ready,
    input  logic            vector_dma_prp_valid,
    input  sm_prp_req_t     vector_dma_prp,
    output logic            dma_vector_prp_ready,
    input  logic            vector_dma_fill_valid,
    input  sm_fill_req_t    vector_dma_fill,
    output logic            dma_vector_fill_ready,
    input  logic            vector_dma_bufrd_valid,
    input  sm_bufrd_req_t   vector_dma_bufrd,
    output logic            dma_vector_bufrd_ready,
    input  logic            vector_dma_copy_dest_valid,
    input  sm_copy_dest_t   vector_dma_copy_dest,
    output logic            dma_vector_copy_dest_ready,

    // COPY SOURCES THAT FAILED
    input  logic          recover_dma_copy_fail_valid,
    input  sm_copy_fail_t recover_dma_copy_fail,
    output logic          dma_recover_copy_fail_ready,

    // WRITE BUFFER
    output logic                              dma_wbuf_wr_valid,
    output sm_dram_wr_t                       dma_wbuf_wr,
    input  logic                              wbuf_dma_wr_ready,
    output logic                              dma_wbuf_copy_wr_valid,
    output sm_dram_wr_t                       dma_wbuf_copy_wr,
    input  logic                              wbuf_dma_copy_wr_ready,
    output logic                              dma_wbuf_rd_valid,
    output sm_dram_rd_req_t                   dma_wbuf_rd,
    input  logic                              wbuf_dma_rd_ready,
    input  logic                              wbuf_dma_data_valid,
    input  logic            [DRAM_DATA_W-1:0] wbuf_dma_data,
    input  logic                              wbuf_dma_data_last,
    output logic                              dma_wbuf_data_ready,
    output logic                              dma_wbuf_drop_valid,
    output logic            [     SLOT_W-1:0] dma_wbuf_drop_slot,
    input  logic                              wbuf_dma_drop_ready,

    // DECODED DATA
    input  logic        [NUM_DECODERS-1:0]       bch_dma_valid,
    input  logic        [NUM_DECODERS-1:0][63:0] bch_dma_data,
    input  logic        [NUM_DECODERS-1:0]       bch_dma_last,
    input  sm_cw_meta_t [NUM_DECODERS-1:0]       bch_dma_meta,
    output logic        [NUM_DECODERS-1:0]       dma_bch_ready,

    // COMPLETION UNITS
    output logic          dma_recover_done_valid,
    output sm_xfer_done_t dma_recover_done,
    input  logic          recover_dma_done_ready
);

  localparam int NUM_FAILS = 2 + NUM_DECODERS;
  localparam int NUM_REPORTS = 3 + NUM_DECODERS;
  localparam int REPORT_W = $clog2(NUM_REPORTS);
  localparam int LOOKUP_FILL = 0;
  localparam int LOOKUP_WR = 1;

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // READ ENGINE
  logic            [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic            [NUM_RD_CLIENTS-1:0] rd_req_ready;
  sm_host_rd_req_t [NUM_RD_CLIENTS-1:0] rd_req;
  logic            [NUM_RD_CLIENTS-1:0] rd_rsp_valid;
  logic            [NUM_RD_CLIENTS-1:0] rd_rsp_ready;
  sm_host_rd_rsp_t [NUM_RD_CLIENTS-1:0] rd_rsp;
  logic                                 rd_idle;

  // Each read request is registered before the engine works out its shape.
  sm_skid #(
      .WIDTH($bits(sm_host_rd_req_t))
  ) u_queue_rd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_dma_rd_valid),
      .in_ready (dma_queue_rd_ready),
      .in_data  (queue_dma_rd),
      .out_valid(rd_req_valid[RD_QUEUE]),
      .out_ready(rd_req_ready[RD_QUEUE]),
      .out_data (rd_req[RD_QUEUE])
  );

  sm_skid #(
      .WIDTH($bits(sm_host_rd_req_t))
  ) u_vector_rd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_dma_rd_valid),
      .in_ready (dma_vector_rd_ready),
      .in_data  (vector_dma_rd),
      .out_valid(rd_req_valid[RD_VECTOR]),
      .out_ready(rd_req_ready[RD_VECTOR]),
      .out_data (rd_req[RD_VECTOR])
  );

  // The response FIFOs read through a pointer mux, so each client port
  // takes its beats from a slice.
  sm_skid #(
      .WIDTH($bits(sm_host_rd_rsp_t))
  ) u_queue_rsp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid[RD_QUEUE]),
      .in_ready (rd_rsp_ready[RD_QUEUE]),
      .in_data  (rd_rsp[RD_QUEUE]),
      .out_valid(dma_queue_rsp_valid),
      .out_ready(queue_dma_rsp_ready),
      .out_data (dma_queue_rsp)
  );

  sm_skid #(
      .WIDTH($bits(sm_host_rd_rsp_t))
  ) u_vector_rsp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid[RD_VECTOR]),
      .in_ready (rd_rsp_ready[RD_VECTOR]),
      .in_data  (rd_rsp[RD_VECTOR]),
      .out_valid(dma_vector_rsp_valid),
      .out_ready(vector_dma_rsp_ready),
      .out_data (dma_vector_rsp)
  );

  sm_dma_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (rd_req_valid),
      .req_ready     (rd_req_ready),
      .req           (rd_req),
      .rsp_valid     (rd_rsp_valid),
      .rsp_ready     (rd_rsp_ready),
      .rsp           (rd_rsp),
      .m_host_arid   (m_host_arid),
      .m_host_araddr (m_host_araddr),
      .m_host_arlen  (m_host_arlen),
      .m_host_arsize (m_host_arsize),
      .m_host_arburst(m_host_arburst),
      .m_host_arvalid(m_host_arvalid),
      .m_host_arready(m_host_arready),
      .m_host_rid    (m_host_rid),
      .m_host_rdata  (m_host_rdata),
      .m_host_rresp  (m_host_rresp),
      .m_host_rlast  (m_host_rlast),
      .m_host_rvalid (m_host_rvalid),
      .m_host_rready (m_host_rready),
      .idle          (rd_idle)
  );

  // PRP TABLE
  logic [            1:0]                 lookup_valid;
  logic [            1:0]                 lookup_ready;
  logic [            1:0][     TAG_W-1:0] lookup_tag;
  logic [            1:0][PAGE_IDX_W-1:0] lookup_page;
  logic [            1:0]                 lookup_rsp_valid;
  logic [PAGE_BASE_W-1:0]                 lookup_rsp_base;
  logic [  NUM_FAILS-1:0]                 fail_valid;
  logic [  NUM_FAILS-1:0][     TAG_W-1:0] fail_tag;
  logic [   NUM_TAGS-1:0]                 prp_ready;
  logic [   NUM_TAGS-1:0]                 prp_failed;
  logic [   NUM_TAGS-1:0][PAGE_OFS_W-1:0] prp_offset;
  logic                                   prp_idle;

  sm_dma_prp #(
      .NUM_LOOKUPS(2),
      .NUM_FAILS  (NUM_FAILS)
  ) u_prp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .vector_dma_prp_valid(vector_dma_prp_valid),
      .vector_dma_prp      (vector_dma_prp),
      .dma_vector_prp_ready(dma_vector_prp_ready),
      .rd_valid            (rd_req_valid[RD_PRP]),
      .rd_ready            (rd_req_ready[RD_PRP]),
      .rd                  (rd_req[RD_PRP]),
      .rsp_valid           (rd_rsp_valid[RD_PRP]),
      .rsp_ready           (rd_rsp_ready[RD_PRP]),
      .rsp                 (rd_rsp[RD_PRP]),
      .lookup_valid        (lookup_valid),
      .lookup_ready        (lookup_ready),
      .lookup_tag          (lookup_tag),
      .lookup_page         (lookup_page),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_base     (lookup_rsp_base),
      .fail_valid          (fail_valid),
      .fail_tag            (fail_tag),
      .prp_ready           (prp_ready),
      .prp_failed          (prp_failed),
      .prp_offset          (prp_offset),
      .idle                (prp_idle)
  );

  // FILLS
  logic          fill_valid;
  logic          fill_ready;
  sm_fill_req_t  fill;
  logic          fill_report_valid;
  logic          fill_report_ready;
  sm_xfer_done_t fill_report;
  logic          fill_idle;

  sm_skid #(
      .WIDTH($bits(sm_fill_req_t))
  ) u_fill_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_dma_fill_valid),
      .in_ready (dma_vector_fill_ready),
      .in_data  (vector_dma_fill),
      .out_valid(fill_valid),
      .out_ready(fill_ready),
      .out_data (fill)
  );

  sm_dma_fill u_fill (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vector_dma_fill_valid(fill_valid),
      .vector_dma_fill      (fill),
      .dma_vector_fill_ready(fill_ready),
      .prp_ready            (prp_ready),
      .prp_failed           (prp_failed),
      .prp_offset           (prp_offset),
      .lookup_valid         (lookup_valid[LOOKUP_FILL]),
      .lookup_ready         (lookup_ready[LOOKUP_FILL]),
      .lookup_tag           (lookup_tag[LOOKUP_FILL]),
      .lookup_page          (lookup_page[LOOKUP_FILL]),
      .lookup_rsp_valid     (lookup_rsp_valid[LOOKUP_FILL]),
      .lookup_rsp_base      (lookup_rsp_base),
      .rd_valid             (rd_req_valid[RD_FILL]),
      .rd_ready             (rd_req_ready[RD_FILL]),
      .rd                   (rd_req[RD_FILL]),
      .rsp_valid            (rd_rsp_valid[RD_FILL]),
      .rsp_ready            (rd_rsp_ready[RD_FILL]),
      .rsp                  (rd_rsp[RD_FILL]),
      .dma_wbuf_wr_valid    (dma_wbuf_wr_valid),
      .dma_wbuf_wr          (dma_wbuf_wr),
      .wbuf_dma_wr_ready    (wbuf_dma_wr_ready),
      .report_valid         (fill_report_valid),
      .report_ready         (fill_report_ready),
      .report               (fill_report),
      .fail_valid           (fail_valid[0]),
      .fail_tag             (fail_tag[0]),
      .idle                 (fill_idle)
  );

  // WRITE CHANNELS
  logic          [NUM_LANES-1:0] lane_burst_valid;
  logic          [NUM_LANES-1:0] lane_burst_ready;
  sm_dma_burst_t [NUM_LANES-1:0] lane_burst;
  logic          [NUM_LANES-1:0] lane_wbeat_valid;
  logic          [NUM_LANES-1:0] lane_wbeat_ready;
  sm_dma_wbeat_t [NUM_LANES-1:0] lane_wbeat;
  logic          [NUM_LANES-1:0] lane_bresp_valid;
  logic                          lane_bresp_error;
  logic          [NUM_LANES-1:0] lane_idle;
  logic                          wr_idle;

  sm_dma_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_burst_valid(lane_burst_valid),
      .lane_burst_ready(lane_burst_ready),
      .lane_burst      (lane_burst),
      .lane_wbeat_valid(lane_wbeat_valid),
      .lane_wbeat_ready(lane_wbeat_ready),
      .lane_wbeat      (lane_wbeat),
      .lane_bresp_valid(lane_bresp_valid),
      .lane_bresp_error(lane_bresp_error),
      .lookup_valid    (lookup_valid[LOOKUP_WR]),
      .lookup_ready    (lookup_ready[LOOKUP_WR]),
      .lookup_tag      (lookup_tag[LOOKUP_WR]),
      .lookup_page     (lookup_page[LOOKUP_WR]),
      .lookup_rsp_valid(lookup_rsp_valid[LOOKUP_WR]),
      .lookup_rsp_base (lookup_rsp_base),
      .m_host_awid     (m_host_awid),
      .m_host_awaddr   (m_host_awaddr),
      .m_host_awlen    (m_host_awlen),
      .m_host_awsize   (m_host_awsize),
      .m_host_awburst  (m_host_awburst),
      .m_host_awvalid  (m_host_awvalid),
      .m_host_awready  (m_host_awready),
      .m_host_wdata    (m_host_wdata),
      .m_host_wstrb    (m_host_wstrb),
      .m_host_wlast    (m_host_wlast),
      .m_host_wvalid   (m_host_wvalid),
      .m_host_wready   (m_host_wready),
      .m_host_bid      (m_host_bid),
      .m_host_bresp    (m_host_bresp),
      .m_host_bvalid   (m_host_bvalid),
      .m_host_bready   (m_host_bready),
      .idle            (wr_idle)
  );

  // COMPLETION ENTRIES AND MESSAGES
  logic            queue_wr_valid;
  logic            queue_wr_ready;
  sm_host_wr_req_t queue_wr;

  sm_skid #(
      .WIDTH($bits(sm_host_wr_req_t))
  ) u_queue_wr_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_dma_wr_valid),
      .in_ready (dma_queue_wr_ready),
      .in_data  (queue_dma_wr),
      .out_valid(queue_wr_valid),
      .out_ready(queue_wr_ready),
      .out_data (queue_wr)
  );

  sm_dma_qlane u_queue_lane (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .queue_dma_wr_valid    (queue_wr_valid),
      .queue_dma_wr          (queue_wr),
      .dma_queue_wr_ready    (queue_wr_ready),
      .dma_queue_wr_ack_valid(dma_queue_wr_ack_valid),
      .dma_queue_wr_ack_error(dma_queue_wr_ack_error),
      .burst_valid           (lane_burst_valid[LANE_QUEUE]),
      .burst_ready           (lane_burst_ready[LANE_QUEUE]),
      .burst                 (lane_burst[LANE_QUEUE]),
      .wbeat_valid           (lane_wbeat_valid[LANE_QUEUE]),
      .wbeat_ready           (lane_wbeat_ready[LANE_QUEUE]),
      .wbeat                 (lane_wbeat[LANE_QUEUE]),
      .bresp_valid           (lane_bresp_valid[LANE_QUEUE]),
      .bresp_error           (lane_bresp_error),
      .idle                  (lane_idle[LANE_QUEUE])
  );

  // ADMIN DATA
  logic                             admin_req_valid;
  logic                             admin_req_ready;
  sm_admin_xfer_t                   admin_req;
  logic                             admin_data_valid;
  logic                             admin_data_ready;
  logic           [HOST_DATA_W-1:0] admin_data;
  logic                             admin_unit_ready;
  sm_dma_unit_t                     admin_unit;
  logic           [PAGE_BASE_W-1:0] admin_page0_q;
  logic           [PAGE_BASE_W-1:0] admin_page1_q;
  logic           [            3:0] admin_tail_q;
  logic                             admin_done_valid;
  sm_dma_info_t                     admin_done_info;
  logic                             admin_done_error;

  sm_skid #(
      .WIDTH($bits(sm_admin_xfer_t))
  ) u_admin_req_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_dma_req_valid),
      .in_ready (dma_admin_req_ready),
      .in_data  (admin_dma_req),
      .out_valid(admin_req_valid),
      .out_ready(admin_req_ready),
      .out_data (admin_req)
  );

  sm_skid #(
      .WIDTH(HOST_DATA_W)
  ) u_admin_data_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_dma_data_valid),
      .in_ready (dma_admin_data_ready),
      .in_data  (admin_dma_data),
      .out_valid(admin_data_valid),
      .out_ready(admin_data_ready),
      .out_data (admin_data)
  );

  // A new transfer waits for the lane to empty, so the page registers never
  // change under bursts still being cut.
  assign admin_req_ready = live_q && admin_unit_ready && lane_idle[LANE_ADMIN];
  assign admin_unit = '{
          skip: 1'b0,
          tag: '0,
          offset: VADDR_W'(admin_req.prp1[PAGE_OFS_W-1:0]),
          beats: UNIT_BEATS_W'((14'(admin_req.nbytes) + 14'd15) >> 4),
          info: '0
      };

  always_ff @(posedge clk) begin
    if (admin_req_valid && admin_req_ready) begin
      admin_page0_q <= admin_req.prp1[HOST_ADDR_W-1:PAGE_OFS_W];
      admin_page1_q <= admin_req.prp2[HOST_ADDR_W-1:PAGE_OFS_W];
      admin_tail_q  <= admin_req.nbytes[3:0];
    end
  end

  sm_dma_wlane #(
      .VIRTUAL   (1'b0),
      .UNIT_DEPTH(2),
      .W_DEPTH   (16),
      .W_IN_RAM  (1'b0),
      .CREDITS   (8)
  ) u_admin_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .unit_valid (admin_req_valid && admin_req_ready),
      .unit_ready (admin_unit_ready),
      .unit       (admin_unit),
      .page0      (admin_page0_q),
      .page1      (admin_page1_q),
      .tail       (admin_tail_q),
      .prp_offset (prp_offset),
      .data_valid (admin_data_valid),
      .data_ready (admin_data_ready),
      .data       (admin_data),
      .burst_valid(lane_burst_valid[LANE_ADMIN]),
      .burst_ready(lane_burst_ready[LANE_ADMIN]),
      .burst      (lane_burst[LANE_ADMIN]),
      .wbeat_valid(lane_wbeat_valid[LANE_ADMIN]),
      .wbeat_ready(lane_wbeat_ready[LANE_ADMIN]),
      .wbeat      (lane_wbeat[LANE_ADMIN]),
      .bresp_valid(lane_bresp_valid[LANE_ADMIN]),
      .bresp_error(lane_bresp_error),
      .done_valid (admin_done_valid),
      .done_ready (1'b1),
      .done_info  (admin_done_info),
      .done_error (admin_done_error),
      .idle       (lane_idle[LANE_ADMIN])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_admin_done_valid <= 1'b0;
      dma_admin_done_error <= 1'b0;
    end else begin
      dma_admin_done_valid <= admin_done_valid;
      dma_admin_done_error <= admin_done_valid && admin_done_error;
    end
  end

  // BUFFER READS
  logic          bufrd_valid;
  logic          bufrd_ready;
  sm_bufrd_req_t bufrd;
  logic          bufrd_unit_valid;
  logic          bufrd_unit_ready;
  sm_dma_unit_t  bufrd_unit;
  logic          bufrd_done_valid;
  logic          bufrd_done_ready;
  sm_dma_info_t  bufrd_done_info;
  logic          bufrd_done_error;
  logic          bufrd_report_valid;
  logic          bufrd_report_ready;
  sm_xfer_done_t bufrd_report;
  logic          bufrd_idle;

  sm_skid #(
      .WIDTH($bits(sm_bufrd_req_t))
  ) u_bufrd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_dma_bufrd_valid),
      .in_ready (dma_vector_bufrd_ready),
      .in_data  (vector_dma_bufrd),
      .out_valid(bufrd_valid),
      .out_ready(bufrd_ready),
      .out_data (bufrd)
  );

  sm_dma_bufrd u_bufrd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .vector_dma_bufrd_valid(bufrd_valid),
      .vector_dma_bufrd      (bufrd),
      .dma_vector_bufrd_ready(bufrd_ready),
      .prp_ready             (prp_ready),
      .prp_failed            (prp_failed),
      .unit_valid            (bufrd_unit_valid),
      .unit_ready            (bufrd_unit_ready),
      .unit                  (bufrd_unit),
      .done_valid            (bufrd_done_valid),
      .done_ready            (bufrd_done_ready),
      .done_info             (bufrd_done_info),
      .done_error            (bufrd_done_error),
      .dma_wbuf_rd_valid     (dma_wbuf_rd_valid),
      .dma_wbuf_rd           (dma_wbuf_rd),
      .wbuf_dma_rd_ready     (wbuf_dma_rd_ready),
      .dma_wbuf_drop_valid   (dma_wbuf_drop_valid),
      .dma_wbuf_drop_slot    (dma_wbuf_drop_slot),
      .wbuf_dma_drop_ready   (wbuf_dma_drop_ready),
      .report_valid          (bufrd_report_valid),
      .report_ready          (bufrd_report_ready),
      .report                (bufrd_report),
      .idle                  (bufrd_idle)
  );

  logic                   bufrd_data_valid;
  logic                   bufrd_data_ready;
  logic [DRAM_DATA_W-1:0] bufrd_data;

  sm_skid #(
      .WIDTH(DRAM_DATA_W)
  ) u_bufrd_data_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_dma_data_valid),
      .in_ready (dma_wbuf_data_ready),
      .in_data  (wbuf_dma_data),
      .out_valid(bufrd_data_valid),
      .out_ready(bufrd_data_ready),
      .out_data (bufrd_data)
  );

  sm_dma_wlane #(
      .VIRTUAL   (1'b1),
      .UNIT_DEPTH(4),
      .W_DEPTH   (32),
      .W_IN_RAM  (1'b1),
      .CREDITS   (32)
  ) u_bufrd_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .unit_valid (bufrd_unit_valid),
      .unit_ready (bufrd_unit_ready),
      .unit       (bufrd_unit),
      .page0      ('0),
      .page1      ('0),
      .tail       ('0),
      .prp_offset (prp_offset),
      .data_valid (bufrd_data_valid),
      .data_ready (bufrd_data_ready),
      .data       (bufrd_data),
      .burst_valid(lane_burst_valid[LANE_BUFRD]),
      .burst_ready(lane_burst_ready[LANE_BUFRD]),
      .burst      (lane_burst[LANE_BUFRD]),
      .wbeat_valid(lane_wbeat_valid[LANE_BUFRD]),
      .wbeat_ready(lane_wbeat_ready[LANE_BUFRD]),
      .wbeat      (lane_wbeat[LANE_BUFRD]),
      .bresp_valid(lane_bresp_valid[LANE_BUFRD]),
      .bresp_error(lane_bresp_error),
      .done_valid (bufrd_done_valid),
      .done_ready (bufrd_done_ready),
      .done_info  (bufrd_done_info),
      .done_error (bufrd_done_error),
      .idle       (lane_idle[LANE_BUFRD])
  );

  assign fail_valid[1] = bufrd_done_valid && bufrd_done_ready && bufrd_done_error;
  assign fail_tag[1]   = bufrd_done_info.tag;

  // DECODED DATA
  logic          [NUM_DECODERS-1:0]                  bch_report_valid;
  logic          [NUM_DECODERS-1:0]                  bch_report_ready;
  sm_xfer_done_t [NUM_DECODERS-1:0]                  bch_report;
  logic          [NUM_DECODERS-1:0]                  bch_idle;
  logic          [NUM_DECODERS-1:0]                  copy_cw_valid;
  logic          [NUM_DECODERS-1:0]                  copy_cw_ready;
  sm_cw_meta_t   [NUM_DECODERS-1:0]                  copy_cw_meta;
  logic          [NUM_DECODERS-1:0][DRAM_DATA_W-1:0] copy_cw_data;
  logic          [NUM_DECODERS-1:0]                  copy_cw_last;

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_decoder
    logic                              beat_valid;
    logic                              beat_ready;
    sm_dma_cw_beat_t                   beat;
    logic                              unit_valid;
    logic                              unit_ready;
    sm_dma_unit_t                      unit;
    logic                              data_valid;
    logic                              data_ready;
    logic            [HOST_DATA_W-1:0] data;
    sm_dma_info_t                      done_info;
    logic                              done_error;
    logic                              front_idle;

    sm_skid #(
        .WIDTH($bits(sm_dma_cw_beat_t))
    ) u_beat_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bch_dma_valid[d]),
        .in_ready (dma_bch_ready[d]),
        .in_data  ({bch_dma_meta[d], bch_dma_last[d], bch_dma_data[d]}),
        .out_valid(beat_valid),
        .out_ready(beat_ready),
        .out_data (beat)
    );

    sm_dma_bch u_front (
        .clk          (clk),
        .rst_n        (rst_n),
        .bch_dma_valid(beat_valid),
        .bch_dma_data (beat.data),
        .bch_dma_last (beat.last),
        .bch_dma_meta (beat.meta),
        .dma_bch_ready(beat_ready),
        .prp_ready    (prp_ready),
        .prp_failed   (prp_failed),
        .unit_valid   (unit_valid),
        .unit_ready   (unit_ready),
        .unit         (unit),
        .data_valid   (data_valid),
        .data_ready   (data_ready),
        .data         (data),
        .copy_valid   (copy_cw_valid[d]),
        .copy_ready   (copy_cw_ready[d]),
        .copy_meta    (copy_cw_meta[d]),
        .copy_last    (copy_cw_last[d]),
        .idle         (front_idle)
    );

    assign copy_cw_data[d] = data;

    sm_dma_wlane #(
        .VIRTUAL   (1'b1),
        .UNIT_DEPTH(2),
        .W_DEPTH   (32),
        .W_IN_RAM  (1'b1),
        .CREDITS   (32)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .unit_valid (unit_valid),
        .unit_ready (unit_ready),
        .unit       (unit),
        .page0      ('0),
        .page1      ('0),
        .tail       ('0),
        .prp_offset (prp_offset),
        .data_valid (data_valid),
        .data_ready (data_ready),
        .data       (data),
        .burst_valid(lane_burst_valid[LANE_BCH+d]),
        .burst_ready(lane_burst_ready[LANE_BCH+d]),
        .burst      (lane_burst[LANE_BCH+d]),
        .wbeat_valid(lane_wbeat_valid[LANE_BCH+d]),
        .wbeat_ready(lane_wbeat_ready[LANE_BCH+d]),
        .wbeat      (lane_wbeat[LANE_BCH+d]),
        .bresp_valid(lane_bresp_valid[LANE_BCH+d]),
        .bresp_error(lane_bresp_error),
        .done_valid (bch_report_valid[d]),
        .done_ready (bch_report_ready[d]),
        .done_info  (done_info),
        .done_error (done_error),
        .idle       (lane_idle[LANE_BCH+d])
    );

    assign bch_report[d] = '{
            tag: done_info.tag,
            entry: done_info.entry,
            unit_count: 3'd1,
            error: done_error
        };
    assign bch_idle[d] = front_idle && !beat_valid;
    assign fail_valid[2+d] = bch_report_valid[d] && bch_report_ready[d] && done_error;
    assign fail_tag[2+d] = done_info.tag;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_slot;
    assign unused_slot = ^done_info.slot;  // codewords carry no slot
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // COPY WRITER
  logic          copy_report_valid;
  logic          copy_report_ready;
  sm_xfer_done_t copy_report;
  logic          copy_idle;

  sm_dma_copy u_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .dest_valid(vector_dma_copy_dest_valid),
      .dest      (vector_dma_copy_dest),
      .dest_ready(dma_vector_copy_dest_ready),
      .fail_valid(recover_dma_copy_fail_valid),
      .fail      (recover_dma_copy_fail),
      .fail_ready(dma_recover_copy_fail_ready),
      .cw_valid  (copy_cw_valid),
      .cw_meta   (copy_cw_meta),
      .cw_data   (copy_cw_data),
      .cw_last   (copy_cw_last),
      .cw_ready  (copy_cw_ready),
      .wr_valid  (dma_wbuf_copy_wr_valid),
      .wr_beat   (dma_wbuf_copy_wr),
      .wr_ready  (wbuf_dma_copy_wr_ready),
      .unit_valid(copy_report_valid),
      .unit      (copy_report),
      .unit_ready(copy_report_ready),
      .idle      (copy_idle)
  );

  // COMPLETION UNITS TO THE HUB
  logic          [NUM_REPORTS-1:0] report_valid;
  logic          [NUM_REPORTS-1:0] report_ready;
  sm_xfer_done_t [NUM_REPORTS-1:0] report;
  logic          [NUM_REPORTS-1:0] report_grant;
  logic          [   REPORT_W-1:0] report_grant_index;
  logic                            report_grant_valid;
  logic                            report_load;

  assign report_valid = {
    copy_report_valid, bch_report_valid, bufrd_report_valid, fill_report_valid
  };
  assign report = {copy_report, bch_report, bufrd_report, fill_report};

  sm_rr_arb #(
      .N(NUM_REPORTS)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (report_valid & {NUM_REPORTS{report_load}}),
      .advance    (report_grant_valid),
      .grant      (report_grant),
      .grant_index(report_grant_index),
      .grant_valid(report_grant_valid)
  );

  assign report_ready = report_grant;
  assign {copy_report_ready, bch_report_ready, bufrd_report_ready, fill_report_ready} = report_ready;

  // The grant is always below NUM_REPORTS. Codes past it read the last
  // report, so that the read stays inside the array in every build.
  function automatic logic [REPORT_W-1:0] report_bounded(input logic [REPORT_W-1:0] index);
    return (index >= REPORT_W'(NUM_REPORTS - 1)) ? REPORT_W'(NUM_REPORTS - 1) : index;
  endfunction

  // The hub's ready only reaches the slice, and the arbiter waits on the
  // slice's registered ready.
  sm_skid #(
      .WIDTH($bits(sm_xfer_done_t))
  ) u_done_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report_grant_valid),
      .in_ready (report_load),
      .in_data  (report[report_bounded(report_grant_index)]),
      .out_valid(dma_recover_done_valid),
      .out_ready(recover_dma_done_ready),
      .out_data (dma_recover_done)
  );

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_regs_idle <= 1'b0;
    end else begin
      dma_regs_idle <= rd_idle && prp_idle && fill_idle && wr_idle && bufrd_idle && (lane_idle == '1)
                    && (bch_idle == '1) && copy_idle && !dma_recover_done_valid && !dma_admin_done_valid
                    && !dma_queue_rsp_valid && !dma_vector_rsp_valid && !admin_req_valid && !admin_data_valid
                    && !bufrd_data_valid && !queue_wr_valid && !fill_valid && !bufrd_valid
                    && !rd_req_valid[RD_QUEUE] && !rd_req_valid[RD_VECTOR];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{regs_all_ctrl, admin_dma_data_last, admin_done_info, wbuf_dma_data_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
