// Write buffer: DRAM slots with reference counts, buffer windows and the DRAM port.
module sm_wbuf
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t regs_all_ctrl,  // failures and cancels reach the buffer as events
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     wbuf_regs_idle,

    // DRAM PORT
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  DRAM_ID_W-1:0] m_dram_bid,      // one write ID
    input  logic [            1:0] m_dram_bresp,    // the buffer memory always answers OKAY
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            1:0] m_dram_rresp,
    input  logic                   m_dram_rlast,    // beats are counted per stream
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   m_dram_rvalid,
    output logic                   m_dram_rready,

    // SM_VECTOR
    input  logic                        vector_wbuf_lookup_valid,
    input  sm_lookup_req_t              vector_wbuf_lookup,
    output logic                        wbuf_vector_lookup_ready,
    output logic                        wbuf_vector_lookup_rsp_valid,
    output sm_lookup_rsp_t              wbuf_vector_lookup_rsp,
    output logic                        wbuf_vector_slot_valid,
    output logic           [SLOT_W-1:0] wbuf_vector_slot,
    input  logic                        vector_wbuf_slot_ready,
    output logic           [  SLOT_W:0] wbuf_vector_free_count,
    input  logic                        vector_wbuf_reserve_valid,
    input  sm_reserve_t                 vector_wbuf_reserve,
    output logic                        wbuf_vector_reserve_ready,
    input  logic                        vector_wbuf_copy_valid,
    input  sm_slot_copy_t               vector_wbuf_copy,
    output logic                        wbuf_vector_copy_ready,

    // SM_DMA
    input  logic                              dma_wbuf_wr_valid,
    input  sm_dram_wr_t                       dma_wbuf_wr,
    output logic                              wbuf_dma_wr_ready,
    input  logic                              dma_wbuf_copy_wr_valid,  // corrected copy codewords
    input  sm_dram_wr_t                       dma_wbuf_copy_wr,
    output logic                              wbuf_dma_copy_wr_ready,
    input  logic                              dma_wbuf_rd_valid,
    input  sm_dram_rd_req_t                   dma_wbuf_rd,
    output logic                              wbuf_dma_rd_ready,
    output logic                              wbuf_dma_data_valid,
    output logic            [DRAM_DATA_W-1:0] wbuf_dma_data,
    output logic                              wbuf_dma_data_last,
    input  logic                              dma_wbuf_data_ready,
    input  logic                              dma_wbuf_drop_valid,
    input  logic            [     SLOT_W-1:0] dma_wbuf_drop_slot,
    output logic                              wbuf_dma_drop_ready,

    // SM_BCH ENCODERS
    input  logic        [NUM_ENCODERS-1:0]        bch_wbuf_rd_valid,
    input  sm_enc_req_t [NUM_ENCODERS-1:0]        bch_wbuf_rd_req,
    output logic        [NUM_ENCODERS-1:0]        wbuf_bch_rd_ready,
    output logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_valid,
    output logic        [NUM_ENCODERS-1:0][127:0] wbuf_bch_data,
    output logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_last,
    input  logic        [NUM_ENCODERS-1:0]        bch_wbuf_data_ready,

    // SM_SCHED, SM_CHUNK AND SM_RECOVER
    output logic                      wbuf_sched_fill_valid,
    output sm_fill_done_t             wbuf_sched_fill,
    input  logic                      sched_wbuf_fill_ready,
    input  logic                      chunk_wbuf_attach_valid,
    input  sm_window_t                chunk_wbuf_attach,
    output logic                      wbuf_chunk_attach_ready,
    output logic                      wbuf_chunk_release_valid,
    output sm_window_t                wbuf_chunk_release,
    input  logic                      chunk_wbuf_release_ready,
    input  logic                      recover_wbuf_ev_valid,
    input  sm_wbuf_event_t            recover_wbuf_ev,
    output logic                      wbuf_recover_ev_ready,
    output logic                      wbuf_recover_op_done_valid,
    output logic           [OP_W-1:0] wbuf_recover_op_done
);

  localparam int DELTA_W = 3;
  localparam int OPSLOT_ADDR_W = OP_W + 4;  // op and sector within its word line
  localparam int FREE_CNT_W = $clog2(NUM_SLOTS + 3);
  localparam int STARVE_LIMIT = 8;
  localparam int STARVE_W = $clog2(STARVE_LIMIT + 1);

  // Fault flags of the parts, watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              ref_underflow;
  logic              ref_overflow;
  logic              fill_overflow;
  logic              win_pass_out_of_order;
  logic              win_pass_foreign;
  logic              rd_stray_data;
  logic              free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // INITIAL SWEEP
  // After reset every count, fill record and window is written once and
  // every slot enters the free list. Nothing else runs meanwhile.
  logic              init_active_q;
  logic [SLOT_W-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == SLOT_W'(NUM_SLOTS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // PORT INTAKE
  // Host fills, corrected copy data, reader drops and copy requests pass
  // through two-entry slices, so the readies on these ports come from flops
  // and not from the arbitration behind them. Nothing is taken during the
  // initial sweep.
  logic                       host_wr_valid;
  sm_dram_wr_t                host_wr;
  logic                       host_wr_ready;
  logic                       host_wr_in_ready;
  logic                       nand_wr_valid;
  sm_dram_wr_t                nand_wr;
  logic                       nand_wr_ready;
  logic                       nand_wr_in_ready;
  logic                       dma_drop_valid;
  logic          [SLOT_W-1:0] dma_drop_slot;
  logic                       dma_drop_ready;
  logic                       dma_drop_in_ready;
  logic                       copy_req_valid;
  sm_slot_copy_t              copy_req;
  logic                       copy_req_ready;
  logic                       copy_req_in_ready;

  assign wbuf_dma_wr_ready      = host_wr_in_ready && !init_active_q;
  assign wbuf_dma_copy_wr_ready = nand_wr_in_ready && !init_active_q;
  assign wbuf_dma_drop_ready    = dma_drop_in_ready && !init_active_q;
  assign wbuf_vector_copy_ready = copy_req_in_ready && !init_active_q;

  sm_skid #(
      .WIDTH($bits(sm_dram_wr_t))
  ) u_host_wr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_wbuf_wr_valid && !init_active_q),
      .in_ready (host_wr_in_ready),
      .in_data  (dma_wbuf_wr),
      .out_valid(host_wr_valid),
      .out_ready(host_wr_ready),
      .out_data (host_wr)
  );

  sm_skid #(
      .WIDTH($bits(sm_dram_wr_t))
  ) u_nand_wr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_wbuf_copy_wr_valid && !init_active_q),
      .in_ready (nand_wr_in_ready),
      .in_data  (dma_wbuf_copy_wr),
      .out_valid(nand_wr_valid),
      .out_ready(nand_wr_ready),
      .out_data (nand_wr)
  );

  sm_skid #(
      .WIDTH(SLOT_W)
  ) u_drop_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_wbuf_drop_valid && !init_active_q),
      .in_ready (dma_drop_in_ready),
      .in_data  (dma_wbuf_drop_slot),
      .out_valid(dma_drop_valid),
      .out_ready(dma_drop_ready),
      .out_data (dma_drop_slot)
  );

  sm_skid #(
      .WIDTH($bits(sm_slot_copy_t))
  ) u_copy_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_wbuf_copy_valid && !init_active_q),
      .in_ready (copy_req_in_ready),
      .in_data  (vector_wbuf_copy),
      .out_valid(copy_req_valid),
      .out_ready(copy_req_ready),
      .out_data (copy_req)
  );

  // REFERENCE UPDATES
  // The window engine never waits, so lookups and residency drops reach the
  // counts in the order the engine saw them. A reservation comes next: its
  // two references must be counted before its fill can end, and the fill end
  // can only arrive after the reservation was taken. Fill ends and reader
  // drops share what is left in turn, and hold the engine briefly if they
  // starve.
  logic                       win_ref_valid;
  logic        [  SLOT_W-1:0] win_ref_slot;
  logic signed [ DELTA_W-1:0] win_ref_delta;
  logic                       fill_end_room;
  logic                       wr_end_valid;
  logic        [  SLOT_W-1:0] wr_end_slot;
  logic                       wr_end_cancel;
  logic                       reserve_pending;
  logic                       reserve_take;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_reserve_t                reserve_head;  // the window returns with the pass event
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       fill_request;
  logic                       drop_request;
  logic                       fill_take;
  logic                       drop_take;
  logic                       turn_drop_q;
  logic        [STARVE_W-1:0] starve_q;
  logic                       update_valid;
  logic        [  SLOT_W-1:0] update_slot;
  logic signed [ DELTA_W-1:0] update_delta;
  logic                       ref_free_valid;
  logic        [  SLOT_W-1:0] ref_free_slot;
  logic                       wr_end_copy;
  logic                       copy_drop_valid;
  logic        [  SLOT_W-1:0] copy_drop_slot;
  logic        [  SLOT_W-1:0] drop_slot;

  // reader drops from buffer reads go ahead of those from slot copies
  assign reserve_take = !win_ref_valid && reserve_pending && !init_active_q;
  assign fill_request = wr_end_valid && fill_end_room;
  assign drop_request = (dma_drop_valid || copy_drop_valid) && !init_active_q;
  assign drop_slot = dma_drop_valid ? dma_drop_slot : copy_drop_slot;
  assign fill_take    = !win_ref_valid && !reserve_pending && fill_request && (!drop_request || !turn_drop_q);
  assign drop_take    = !win_ref_valid && !reserve_pending && drop_request && (!fill_request || turn_drop_q);

  assign dma_drop_ready = drop_take && dma_drop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_drop_q <= 1'b0;
      starve_q    <= '0;
    end else begin
      if (fill_take || drop_take) begin
        turn_drop_q <= fill_take;
      end
      if (reserve_take || fill_take || drop_take || !(reserve_pending || fill_request || drop_request)) begin
        starve_q <= '0;
      end else if (starve_q != STARVE_W'(STARVE_LIMIT)) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  always_comb begin
    update_valid = win_ref_valid || reserve_take || fill_take || drop_take;
    update_slot  = win_ref_slot;
    update_delta = win_ref_delta;
    if (reserve_take) begin
      update_slot  = reserve_head.slot;
      update_delta = DELTA_W'(2);  // residency and fill
    end else if (!win_ref_valid) begin
      update_slot  = fill_take ? wr_end_slot : drop_slot;
      update_delta = -DELTA_W'(1);
    end
  end

  logic ref_busy;

  sm_wbuf_ref u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (init_active_q),
      .init_slot   (init_index_q),
      .update_valid(update_valid),
      .update_slot (update_slot),
      .update_delta(update_delta),
      .free_valid  (ref_free_valid),
      .free_slot   (ref_free_slot),
      .busy        (ref_busy),
      .underflow   (ref_underflow),
      .overflow    (ref_overflow)
  );

  // FREE LIST
  logic                  free_push;
  logic [    SLOT_W-1:0] free_push_slot;
  logic                  free_out_valid;
  logic                  free_pop;
  logic [      SLOT_W:0] free_count_q;
  logic [    SLOT_W-1:0] free_head_slot;
  logic                  free_head_ready;
  logic                  slot_given;
  logic [      SLOT_W:0] free_count_add;
  logic [      SLOT_W:0] free_count_sub;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FREE_CNT_W-1:0] free_fifo_count;  // kept in free_count_q as a register
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_push      = init_active_q || ref_free_valid;
  assign free_push_slot = init_active_q ? init_index_q : ref_free_slot;

  sm_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_push_slot),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data (free_head_slot),
      .count    (free_fifo_count)
  );

  assign free_pop = free_out_valid && !init_active_q && free_head_ready;

  // Free slots leave through a slice, so the ready of sm_vector reaches
  // neither the free list nor the count adder. The count holds the slots in
  // the slice too, and both of its next values are formed ahead of the
  // ready.
  sm_skid #(
      .WIDTH(SLOT_W)
  ) u_slot_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_out_valid && !init_active_q),
      .in_ready (free_head_ready),
      .in_data  (free_head_slot),
      .out_valid(wbuf_vector_slot_valid),
      .out_ready(vector_wbuf_slot_ready),
      .out_data (wbuf_vector_slot)
  );

  assign slot_given     = wbuf_vector_slot_valid && vector_wbuf_slot_ready;
  assign free_count_add = free_count_q + (SLOT_W + 1)'(free_push);
  assign free_count_sub = free_count_q + (SLOT_W + 1)'(free_push) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
    end else begin
      free_count_q <= slot_given ? free_count_sub : free_count_add;
    end
  end

  assign wbuf_vector_free_count = init_active_q ? '0 : free_count_q;

  // RESERVATIONS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              1:0] reserve_count;  // depth not needed
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OPSLOT_ADDR_W-1:0] reserve_addr;

  sm_fifo #(
      .WIDTH($bits(sm_reserve_t)),
      .DEPTH(2)
  ) u_reserve_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_wbuf_reserve_valid),
      .in_ready (wbuf_vector_reserve_ready),
      .in_data  (vector_wbuf_reserve),
      .out_valid(reserve_pending),
      .out_ready(reserve_take),
      .out_data (reserve_head),
      .count    (reserve_count)
  );

  assign reserve_addr = {reserve_head.op, reserve_head.index};

  // WINDOWS
  logic                     enc_slot_valid;
  logic [OPSLOT_ADDR_W-1:0] enc_slot_addr;
  logic                     enc_slot_ready;
  logic                     enc_slot_rsp_valid;
  logic [       SLOT_W-1:0] enc_slot_rsp;
  logic                     win_busy;

  sm_wbuf_win u_win (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_active_q),
      .init_index        (init_index_q),
      .hold              (starve_q == STARVE_W'(STARVE_LIMIT)),
      .lookup_valid      (vector_wbuf_lookup_valid),
      .lookup            (vector_wbuf_lookup),
      .lookup_ready      (wbuf_vector_lookup_ready),
      .lookup_rsp_valid  (wbuf_vector_lookup_rsp_valid),
      .lookup_rsp        (wbuf_vector_lookup_rsp),
      .record_valid      (reserve_take),
      .record_addr       (reserve_addr),
      .record_op         (reserve_head.op),
      .record_wl         (reserve_head.wl),
      .record_slot       (reserve_head.slot),
      .attach_valid      (chunk_wbuf_attach_valid),
      .attach            (chunk_wbuf_attach),
      .attach_ready      (wbuf_chunk_attach_ready),
      .wbuf_event_valid  (recover_wbuf_ev_valid),
      .wbuf_event        (recover_wbuf_ev),
      .wbuf_event_ready  (wbuf_recover_ev_ready),
      .release_valid     (wbuf_chunk_release_valid),
      .release_window    (wbuf_chunk_release),
      .release_ready     (chunk_wbuf_release_ready),
      .ref_valid         (win_ref_valid),
      .ref_slot          (win_ref_slot),
      .ref_delta         (win_ref_delta),
      .enc_slot_valid    (enc_slot_valid),
      .enc_slot_addr     (enc_slot_addr),
      .enc_slot_ready    (enc_slot_ready),
      .enc_slot_rsp_valid(enc_slot_rsp_valid),
      .enc_slot_rsp      (enc_slot_rsp),
      .op_done_valid     (wbuf_recover_op_done_valid),
      .op_done           (wbuf_recover_op_done),
      .busy              (win_busy),
      .pass_out_of_order (win_pass_out_of_order),
      .pass_foreign      (win_pass_foreign)
  );

  // FILL TRACKING
  logic          fill_busy;
  logic          fill_done_valid;
  sm_fill_done_t fill_done;
  logic          fill_done_ready;

  sm_wbuf_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (init_active_q),
      .init_index    (init_index_q),
      .reserved_valid(reserve_take),
      .reserved_slot (reserve_head.slot),
      .reserved_op   (reserve_head.op),
      .end_room      (fill_end_room),
      .end_take      (fill_take),
      .end_slot      (wr_end_slot),
      .end_cancel    (wr_end_cancel),
      .end_copy      (wr_end_copy),
      .fill_valid    (fill_done_valid),
      .fill          (fill_done),
      .fill_ready    (fill_done_ready),
      .busy          (fill_busy),
      .overflow      (fill_overflow)
  );

  // Fill ends leave through a slice, so the port to sm_sched is driven from
  // flops and not through the end queue's read select.
  sm_skid #(
      .WIDTH($bits(sm_fill_done_t))
  ) u_fill_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_done_valid),
      .in_ready (fill_done_ready),
      .in_data  (fill_done),
      .out_valid(wbuf_sched_fill_valid),
      .out_ready(sched_wbuf_fill_ready),
      .out_data (wbuf_sched_fill)
  );

  // DRAM WRITES
  localparam int WR_HOST = 0;
  localparam int WR_NAND_COPY = 1;
  localparam int WR_SLOT_COPY = 2;

  logic              wr_busy;
  logic              wr_in_ready;
  logic              wr_in_valid;
  sm_dram_wr_t       wr_in_beat;
  logic        [1:0] wr_in_source;
  logic        [2:0] stream_valid;
  sm_dram_wr_t [2:0] stream_beat;
  logic        [2:0] stream_ready;
  logic              slot_copy_wr_valid;
  sm_dram_wr_t       slot_copy_wr;

  assign stream_valid[WR_HOST]      = host_wr_valid;
  assign stream_beat[WR_HOST]       = host_wr;
  assign stream_valid[WR_NAND_COPY] = nand_wr_valid;
  assign stream_beat[WR_NAND_COPY]  = nand_wr;
  assign stream_valid[WR_SLOT_COPY] = slot_copy_wr_valid;
  assign stream_beat[WR_SLOT_COPY]  = slot_copy_wr;
  assign host_wr_ready              = stream_ready[WR_HOST];
  assign nand_wr_ready              = stream_ready[WR_NAND_COPY];

  sm_wbuf_wrarb #(
      .N(3)
  ) u_wrarb (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stream_valid),
      .in_beat   (stream_beat),
      .in_ready  (stream_ready),
      .out_valid (wr_in_valid),
      .out_beat  (wr_in_beat),
      .out_source(wr_in_source),
      .out_ready (wr_in_ready)
  );

  sm_wbuf_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (wr_in_valid),
      .in_beat       (wr_in_beat),
      .in_copy       (wr_in_source != 2'(WR_HOST)),
      .in_ready      (wr_in_ready),
      .m_dram_awid   (m_dram_awid),
      .m_dram_awaddr (m_dram_awaddr),
      .m_dram_awlen  (m_dram_awlen),
      .m_dram_awsize (m_dram_awsize),
      .m_dram_awburst(m_dram_awburst),
      .m_dram_awvalid(m_dram_awvalid),
      .m_dram_awready(m_dram_awready),
      .m_dram_wdata  (m_dram_wdata),
      .m_dram_wstrb  (m_dram_wstrb),
      .m_dram_wlast  (m_dram_wlast),
      .m_dram_wvalid (m_dram_wvalid),
      .m_dram_wready (m_dram_wready),
      .m_dram_bvalid (m_dram_bvalid),
      .m_dram_bready (m_dram_bready),
      .end_valid     (wr_end_valid),
      .end_slot      (wr_end_slot),
      .end_cancel    (wr_end_cancel),
      .end_copy      (wr_end_copy),
      .end_take      (fill_take),
      .busy          (wr_busy)
  );

  // SLOT COPIES
  logic [DRAM_DATA_W-1:0] rd_data;
  logic                   rd_data_last;
  logic                   copy_busy;
  logic                   copy_rd_valid;
  logic [     SLOT_W-1:0] copy_rd_slot;
  logic                   copy_rd_ready;
  logic                   copy_data_valid;
  logic                   copy_data_ready;
  logic                   copy_drop_ready;

  assign copy_drop_ready = drop_take && !dma_drop_valid;

  sm_wbuf_copy u_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (reserve_pending || init_active_q),
      .req_valid (copy_req_valid),
      .req       (copy_req),
      .req_ready (copy_req_ready),
      .rd_valid  (copy_rd_valid),
      .rd_slot   (copy_rd_slot),
      .rd_ready  (copy_rd_ready),
      .data_valid(copy_data_valid),
      .data      (rd_data),
      .data_last (rd_data_last),
      .data_ready(copy_data_ready),
      .wr_valid  (slot_copy_wr_valid),
      .wr_beat   (slot_copy_wr),
      .wr_ready  (stream_ready[WR_SLOT_COPY]),
      .drop_valid(copy_drop_valid),
      .drop_slot (copy_drop_slot),
      .drop_ready(copy_drop_ready),
      .busy      (copy_busy)
  );

  // DRAM READS
  // Buffer reads and slot copies share the read stream of sm_dma. Data comes
  // back in request order, so a queue of owners routes it.
  localparam int OWNER_DEPTH = 8;

  logic                                               rd_busy;
  logic                                               dma_rd_ready;
  logic            [         NUM_ENCODERS-1:0]        enc_rd_ready;
  logic            [         NUM_ENCODERS-1:0]        enc_beat_valid;
  logic            [         NUM_ENCODERS-1:0][127:0] enc_beat;
  logic            [         NUM_ENCODERS-1:0]        enc_beat_last;
  logic            [         NUM_ENCODERS-1:0]        enc_beat_ready;
  logic                                               dma_req_in_ready;
  logic                                               dma_req_valid;
  logic            [               SLOT_W-1:0]        dma_req_slot;
  logic                                               dma_req_ready;
  logic                                               rd_valid;
  sm_dram_rd_req_t                                    rd_req;
  logic                                               rd_taken;
  logic                                               rd_data_valid;
  logic                                               rd_data_ready;
  logic                                               owner_in_ready;
  logic                                               owner_valid;
  logic                                               owner_copy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [$clog2(OWNER_DEPTH+1)-1:0]        owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer read requests enter through a slice, so their ready is a flop
  // and the choice between them and slot copies starts from flops.
  sm_skid #(
      .WIDTH(SLOT_W)
  ) u_rd_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_wbuf_rd_valid && !init_active_q),
      .in_ready (dma_req_in_ready),
      .in_data  (dma_wbuf_rd.slot),
      .out_valid(dma_req_valid),
      .out_ready(dma_req_ready),
      .out_data (dma_req_slot)
  );

  assign wbuf_dma_rd_ready = dma_req_in_ready && !init_active_q;
  assign rd_valid = owner_in_ready && !init_active_q && (dma_req_valid || copy_rd_valid);
  assign rd_req.slot = dma_req_valid ? dma_req_slot : copy_rd_slot;
  assign rd_req.ctx = '0;
  assign rd_taken = rd_valid && dma_rd_ready;
  assign dma_req_ready = dma_rd_ready && owner_in_ready && !init_active_q;
  assign copy_rd_ready = dma_rd_ready && owner_in_ready && !init_active_q && !dma_req_valid;
  assign wbuf_bch_rd_ready = init_active_q ? '0 : enc_rd_ready;

  sm_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH)
  ) u_owner (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_taken),
      .in_ready (owner_in_ready),
      .in_data  (!dma_req_valid),
      .out_valid(owner_valid),
      .out_ready(rd_data_valid && rd_data_ready && rd_data_last),
      .out_data (owner_copy),
      .count    (owner_count)
  );

  logic dma_beat_valid;
  logic dma_beat_ready;

  assign dma_beat_valid  = rd_data_valid && owner_valid && !owner_copy;
  assign copy_data_valid = rd_data_valid && owner_valid && owner_copy;
  assign rd_data_ready   = owner_valid && (owner_copy ? copy_data_ready : dma_beat_ready);

  // Beats to sm_dma leave through a slice, so the data port is driven from
  // flops rather than through the read queue's output select.
  sm_skid #(
      .WIDTH(DRAM_DATA_W + 1)
  ) u_dma_data_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_beat_valid),
      .in_ready (dma_beat_ready),
      .in_data  ({rd_data_last, rd_data}),
      .out_valid(wbuf_dma_data_valid),
      .out_ready(dma_wbuf_data_ready),
      .out_data ({wbuf_dma_data_last, wbuf_dma_data})
  );

  sm_wbuf_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .dma_rd_valid  (rd_valid),
      .dma_rd        (rd_req),
      .dma_rd_ready  (dma_rd_ready),
      .dma_data_valid(rd_data_valid),
      .dma_data      (rd_data),
      .dma_data_last (rd_data_last),
      .dma_data_ready(rd_data_ready),
      .enc_rd_valid  (init_active_q ? '0 : bch_wbuf_rd_valid),
      .enc_rd        (bch_wbuf_rd_req),
      .enc_rd_ready  (enc_rd_ready),
      .enc_data_valid(enc_beat_valid),
      .enc_data      (enc_beat),
      .enc_data_last (enc_beat_last),
      .enc_data_ready(enc_beat_ready),
      .slot_req_valid(enc_slot_valid),
      .slot_req_addr (enc_slot_addr),
      .slot_req_ready(enc_slot_ready),
      .slot_rsp_valid(enc_slot_rsp_valid),
      .slot_rsp      (enc_slot_rsp),
      .m_dram_arid   (m_dram_arid),
      .m_dram_araddr (m_dram_araddr),
      .m_dram_arlen  (m_dram_arlen),
      .m_dram_arsize (m_dram_arsize),
      .m_dram_arburst(m_dram_arburst),
      .m_dram_arvalid(m_dram_arvalid),
      .m_dram_arready(m_dram_arready),
      .m_dram_rid    (m_dram_rid),
      .m_dram_rdata  (m_dram_rdata),
      .m_dram_rvalid (m_dram_rvalid),
      .m_dram_rready (m_dram_rready),
      .busy          (rd_busy),
      .stray_data    (rd_stray_data)
  );

  // Codeword beats to each encoder leave through a slice of their own, as
  // the beats to sm_dma do.
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : g_enc_skid
    sm_skid #(
        .WIDTH(DRAM_DATA_W + 1)
    ) u_enc_data_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (enc_beat_valid[e]),
        .in_ready (enc_beat_ready[e]),
        .in_data  ({enc_beat_last[e], enc_beat[e]}),
        .out_valid(wbuf_bch_data_valid[e]),
        .out_ready(bch_wbuf_data_ready[e]),
        .out_data ({wbuf_bch_data_last[e], wbuf_bch_data[e]})
    );
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_regs_idle <= 1'b0;
    end else begin
      wbuf_regs_idle <= !init_active_q && !reserve_pending && !win_busy && !ref_busy && !fill_busy && !wr_busy && !rd_busy
                     && !copy_busy && !vector_wbuf_copy_valid && !dma_wbuf_copy_wr_valid
                     && !vector_wbuf_lookup_valid && !vector_wbuf_reserve_valid && !dma_wbuf_wr_valid
                     && !dma_wbuf_rd_valid && !dma_wbuf_drop_valid && (bch_wbuf_rd_valid == '0)
                     && !host_wr_valid && !nand_wr_valid && !dma_drop_valid && !copy_req_valid && !dma_req_valid && !wbuf_dma_data_valid && !wbuf_sched_fill_valid
                     && (wbuf_bch_data_valid == '0)
                     && !chunk_wbuf_attach_valid && !recover_wbuf_ev_valid;
    end
  end

endmodule
