// Protocol and invariant checks on the host DMA engine's ports.
module sm_dma_checker
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    // The checker sees every port of the unit, and not every port has a rule.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input sm_ctrl_t                                 regs_all_ctrl,
    input logic                                     dma_regs_idle,
    input logic            [   HOST_ID_W-1:0]       m_host_awid,
    input logic            [ HOST_ADDR_W-1:0]       m_host_awaddr,
    input logic            [             7:0]       m_host_awlen,
    input logic            [             2:0]       m_host_awsize,
    input logic            [             1:0]       m_host_awburst,
    input logic                                     m_host_awvalid,
    input logic                                     m_host_awready,
    input logic            [ HOST_DATA_W-1:0]       m_host_wdata,
    input logic            [            15:0]       m_host_wstrb,
    input logic                                     m_host_wlast,
    input logic                                     m_host_wvalid,
    input logic                                     m_host_wready,
    input logic            [   HOST_ID_W-1:0]       m_host_bid,
    input logic            [             1:0]       m_host_bresp,
    input logic                                     m_host_bvalid,
    input logic                                     m_host_bready,
    input logic            [   HOST_ID_W-1:0]       m_host_arid,
    input logic            [ HOST_ADDR_W-1:0]       m_host_araddr,
    input logic            [             7:0]       m_host_arlen,
    input logic            [             2:0]       m_host_arsize,
    input logic            [             1:0]       m_host_arburst,
    input logic                                     m_host_arvalid,
    input logic                                     m_host_arready,
    input logic            [   HOST_ID_W-1:0]       m_host_rid,
    input logic            [ HOST_DATA_W-1:0]       m_host_rdata,
    input logic            [             1:0]       m_host_rresp,
    input logic                                     m_host_rlast,
    input logic                                     m_host_rvalid,
    input logic                                     m_host_rready,
    input logic                                     queue_dma_rd_valid,
    input sm_host_rd_req_t                          queue_dma_rd,
    input logic                                     dma_queue_rd_ready,
    input logic                                     dma_queue_rsp_valid,
    input sm_host_rd_rsp_t                          dma_queue_rsp,
    input logic                                     queue_dma_rsp_ready,
    input logic                                     queue_dma_wr_valid,
    input sm_host_wr_req_t                          queue_dma_wr,
    input logic                                     dma_queue_wr_ready,
    input logic                                     dma_queue_wr_ack_valid,
    input logic                                     dma_queue_wr_ack_error,
    input logic                                     admin_dma_req_valid,
    input sm_admin_xfer_t                           admin_dma_req,
    input logic                                     dma_admin_req_ready,
    input logic                                     admin_dma_data_valid,
    input logic            [ HOST_DATA_W-1:0]       admin_dma_data,
    input logic                                     admin_dma_data_last,
    input logic                                     dma_admin_data_ready,
    input logic                                     dma_admin_done_valid,
    input logic                                     dma_admin_done_error,
    input logic                                     vector_dma_rd_valid,
    input sm_host_rd_req_t                          vector_dma_rd,
    input logic                                     dma_vector_rd_ready,
    input logic                                     dma_vector_rsp_valid,
    input sm_host_rd_rsp_t                          dma_vector_rsp,
    input logic                                     vector_dma_rsp_ready,
    input logic                                     vector_dma_prp_valid,
    input sm_prp_req_t                              vector_dma_prp,
    input logic                                     dma_vector_prp_ready,
    input logic                                     vector_dma_fill_valid,
    input sm_fill_req_t                             vector_dma_fill,
    input logic                                     dma_vector_fill_ready,
    input logic                                     vector_dma_bufrd_valid,
    input sm_bufrd_req_t                            vector_dma_bufrd,
    input logic                                     dma_vector_bufrd_ready,
    input logic                                     dma_wbuf_wr_valid,
    input sm_dram_wr_t                              dma_wbuf_wr,
    input logic                                     wbuf_dma_wr_ready,
    input logic                                     dma_wbuf_rd_valid,
    input sm_dram_rd_req_t                          dma_wbuf_rd,
    input logic                                     wbuf_dma_rd_ready,
    input logic                                     wbuf_dma_data_valid,
    input logic            [ DRAM_DATA_W-1:0]       wbuf_dma_data,
    input logic                                     wbuf_dma_data_last,
    input logic                                     dma_wbuf_data_ready,
    input logic                                     dma_wbuf_drop_valid,
    input logic            [      SLOT_W-1:0]       dma_wbuf_drop_slot,
    input logic                                     wbuf_dma_drop_ready,
    input logic            [NUM_DECODERS-1:0]       bch_dma_valid,
    input logic            [NUM_DECODERS-1:0][63:0] bch_dma_data,
    input logic            [NUM_DECODERS-1:0]       bch_dma_last,
    input sm_cw_meta_t     [NUM_DECODERS-1:0]       bch_dma_meta,
    input logic            [NUM_DECODERS-1:0]       dma_bch_ready,
    input logic                                     dma_recover_done_valid,
    input sm_xfer_done_t                            dma_recover_done,
    input logic                                     recover_dma_done_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal
    input logic            [NUM_RD_CLIENTS-1:0] order_head_valid,
    input logic            [NUM_RD_CLIENTS-1:0] order_queued,
    // only the queue and vector clients have slices
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            [NUM_RD_CLIENTS-1:0] rd_req_valid,
    input logic            [NUM_RD_CLIENTS-1:0] rd_req_ready,
    input sm_host_rd_req_t [NUM_RD_CLIENTS-1:0] rd_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  // queue and vector read requests after their slices
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_req
    if (c == RD_QUEUE || c == RD_VECTOR) begin : g_sliced
      sm_hs_checker #(
          .WIDTH($bits(sm_host_rd_req_t)),
          .NAME ("read request slice")
      ) u_hs (
          .clk    (clk),
          .rst_n  (rst_n),
          .valid  (rd_req_valid[c]),
          .ready  (rd_req_ready[c]),
          .payload(rd_req[c])
      );
    end
  end

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH(HOST_ID_W + HOST_ADDR_W + 13),
      .NAME ("host_ar")
  ) u_hs_host_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_host_arvalid),
      .ready  (m_host_arready),
      .payload({m_host_arid, m_host_araddr, m_host_arlen, m_host_arsize, m_host_arburst})
  );

  sm_hs_checker #(
      .WIDTH(HOST_ID_W + HOST_ADDR_W + 13),
      .NAME ("host_aw")
  ) u_hs_host_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_host_awvalid),
      .ready  (m_host_awready),
      .payload({m_host_awid, m_host_awaddr, m_host_awlen, m_host_awsize, m_host_awburst})
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W + 17),
      .NAME ("host_w")
  ) u_hs_host_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_host_wvalid),
      .ready  (m_host_wready),
      .payload({m_host_wdata, m_host_wstrb, m_host_wlast})
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_req_t)),
      .NAME ("queue_rd")
  ) u_hs_queue_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_dma_rd_valid),
      .ready  (dma_queue_rd_ready),
      .payload(queue_dma_rd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_rsp_t)),
      .NAME ("queue_rsp")
  ) u_hs_queue_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_queue_rsp_valid),
      .ready  (queue_dma_rsp_ready),
      .payload(dma_queue_rsp)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_wr_req_t)),
      .NAME ("queue_wr")
  ) u_hs_queue_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_dma_wr_valid),
      .ready  (dma_queue_wr_ready),
      .payload(queue_dma_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_admin_xfer_t)),
      .NAME ("admin_req")
  ) u_hs_admin_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_dma_req_valid),
      .ready  (dma_admin_req_ready),
      .payload(admin_dma_req)
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W + 1),
      .NAME ("admin_data")
  ) u_hs_admin_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_dma_data_valid),
      .ready  (dma_admin_data_ready),
      .payload({admin_dma_data, admin_dma_data_last})
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_req_t)),
      .NAME ("vector_rd")
  ) u_hs_vector_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_dma_rd_valid),
      .ready  (dma_vector_rd_ready),
      .payload(vector_dma_rd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_rsp_t)),
      .NAME ("vector_rsp")
  ) u_hs_vector_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_vector_rsp_valid),
      .ready  (vector_dma_rsp_ready),
      .payload(dma_vector_rsp)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_prp_req_t)),
      .NAME ("vector_prp")
  ) u_hs_vector_prp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_dma_prp_valid),
      .ready  (dma_vector_prp_ready),
      .payload(vector_dma_prp)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_fill_req_t)),
      .NAME ("vector_fill")
  ) u_hs_vector_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_dma_fill_valid),
      .ready  (dma_vector_fill_ready),
      .payload(vector_dma_fill)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_bufrd_req_t)),
      .NAME ("vector_bufrd")
  ) u_hs_vector_bufrd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (vector_dma_bufrd_valid),
      .ready  (dma_vector_bufrd_ready),
      .payload(vector_dma_bufrd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("wbuf_wr")
  ) u_hs_wbuf_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_wbuf_wr_valid),
      .ready  (wbuf_dma_wr_ready),
      .payload(dma_wbuf_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_rd_req_t)),
      .NAME ("wbuf_rd")
  ) u_hs_wbuf_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_wbuf_rd_valid),
      .ready  (wbuf_dma_rd_ready),
      .payload(dma_wbuf_rd)
  );

  sm_hs_checker #(
      .WIDTH(DRAM_DATA_W + 1),
      .NAME ("wbuf_data")
  ) u_hs_wbuf_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wbuf_dma_data_valid),
      .ready  (dma_wbuf_data_ready),
      .payload({wbuf_dma_data, wbuf_dma_data_last})
  );

  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("wbuf_drop")
  ) u_hs_wbuf_drop (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_wbuf_drop_valid),
      .ready  (wbuf_dma_drop_ready),
      .payload(dma_wbuf_drop_slot)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_xfer_done_t)),
      .NAME ("recover_done")
  ) u_hs_recover_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_recover_done_valid),
      .ready  (recover_dma_done_ready),
      .payload(dma_recover_done)
  );

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_decoder
    sm_hs_checker #(
        .WIDTH(64 + 1 + $bits(sm_cw_meta_t)),
        .NAME ("bch_dma")
    ) u_hs_bch (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bch_dma_valid[d]),
        .ready  (dma_bch_ready[d]),
        .payload({bch_dma_data[d], bch_dma_last[d], bch_dma_meta[d]})
    );

    // A codeword is 128 beats with one meta.
    logic [6:0] beat_q;
    sm_cw_meta_t meta_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (bch_dma_valid[d] && dma_bch_ready[d]) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == '0) begin
          meta_q <= bch_dma_meta[d];
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     bch_dma_valid[d] |-> (bch_dma_last[d] == (beat_q == 7'd127)))
    else $error("bch_dma: last flag not on beat 127");

    assert property (@(posedge clk) disable iff (!rst_n)
                     (bch_dma_valid[d] && beat_q != '0) |-> (bch_dma_meta[d] == meta_q))
    else $error("bch_dma: meta changed within a codeword");
  end

  // HOST READS
  // Every read is one ID's only burst, inside one 256-byte block.
  logic [(1 << HOST_ID_W)-1:0] read_busy_q;
  logic [                 6:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= '0;
      reads_q     <= '0;
    end else begin
      if (m_host_arvalid && m_host_arready) begin
        read_busy_q[m_host_arid] <= 1'b1;
      end
      if (m_host_rvalid && m_host_rready && m_host_rlast) begin
        read_busy_q[m_host_rid] <= 1'b0;
      end
      reads_q <= reads_q + 7'(m_host_arvalid && m_host_arready)
                         - 7'(m_host_rvalid && m_host_rready && m_host_rlast);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_host_arvalid |-> (!read_busy_q[m_host_arid] && m_host_araddr[3:0] == '0
                                      && m_host_arsize == 3'd4 && m_host_arburst == 2'b01
                                      && ({1'b0, m_host_araddr[7:4]} + m_host_arlen[4:0]) < 5'd16
                                      && m_host_arlen[7:4] == '0))
  else $error("host AR: burst shape or ID reuse");

  assert property (@(posedge clk) disable iff (!rst_n) m_host_rvalid |-> read_busy_q[m_host_rid])
  else $error("host R: data for an ID with no read");

  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= 7'd32)
  else $error("host AR: more than 32 reads outstanding");

  // HOST WRITES
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_host_awvalid |-> (m_host_awaddr[3:0] == '0 && m_host_awsize == 3'd4
                                      && m_host_awburst == 2'b01 && m_host_awlen[7:4] == '0
                                      && ({1'b0, m_host_awaddr[7:4]} + m_host_awlen[4:0]) < 5'd16))
  else $error("host AW: burst shape");

  assert property (@(posedge clk) disable iff (!rst_n) m_host_wvalid |-> (m_host_wstrb != '0))
  else $error("host W: beat with no strobe");

  // W beats follow the AW bursts in order, each ending with wlast.
  logic [3:0] aw_len_q[16];
  logic [3:0] aw_head_q;
  logic [3:0] aw_tail_q;
  logic [4:0] aw_count_q;
  logic [3:0] w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q  <= '0;
      aw_tail_q  <= '0;
      aw_count_q <= '0;
      w_beat_q   <= '0;
    end else begin
      if (m_host_awvalid && m_host_awready) begin
        aw_len_q[aw_tail_q] <= m_host_awlen[3:0];
        aw_tail_q           <= aw_tail_q + 1'b1;
      end
      if (m_host_wvalid && m_host_wready) begin
        w_beat_q <= m_host_wlast ? '0 : w_beat_q + 1'b1;
        if (m_host_wlast) begin
          aw_head_q <= aw_head_q + 1'b1;
        end
      end
      aw_count_q <= aw_count_q + 5'(m_host_awvalid && m_host_awready)
                               - 5'(m_host_wvalid && m_host_wready && m_host_wlast);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_host_wvalid |-> (aw_count_q != '0
                                      && m_host_wlast == (w_beat_q == aw_len_q[aw_head_q])))
  else $error("host W: beat outside an address burst or wlast misplaced");

  // SLOT WRITES
  logic [7:0] fill_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beat_q <= '0;
    end else if (dma_wbuf_wr_valid && wbuf_dma_wr_ready) begin
      fill_beat_q <= dma_wbuf_wr.last ? '0 : fill_beat_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_wbuf_wr_valid |-> (dma_wbuf_wr.beat == fill_beat_q
                                         && (dma_wbuf_wr.last == (dma_wbuf_wr.cancel || fill_beat_q == 8'hFF))
                                         && (!dma_wbuf_wr.cancel || dma_wbuf_wr.data == '0)))
  else $error("dma_wbuf_wr: beats out of order, or a fill ends without beat 255 or a cancel");

  // SLOT READS
  logic [7:0] read_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= '0;
    end else if (wbuf_dma_data_valid && dma_wbuf_data_ready) begin
      read_beat_q <= read_beat_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   wbuf_dma_data_valid |-> (wbuf_dma_data_last == (read_beat_q == 8'hFF)))
  else $error("wbuf_dma_data: last flag not on beat 255");

  // ADMIN DATA
  logic [8:0] admin_beats_q;
  logic [8:0] admin_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_beat_q <= '0;
    end else if (admin_dma_data_valid && dma_admin_data_ready) begin
      admin_beat_q <= admin_dma_data_last ? '0 : admin_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (admin_dma_req_valid && dma_admin_req_ready) begin
      admin_beats_q <= admin_dma_req.nbytes[12:4] + 9'(admin_dma_req.nbytes[3:0] != '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   admin_dma_req_valid |-> (admin_dma_req.nbytes[1:0] == '0 && admin_dma_req.nbytes != '0
                                           && admin_dma_req.nbytes <= 13'd4096))
  else $error("admin_dma_req: length not a multiple of 4 up to 4 KiB");

  assert property (@(posedge clk) disable iff (!rst_n)
                   admin_dma_data_valid |-> (admin_dma_data_last == (admin_beat_q == admin_beats_q - 1'b1)))
  else $error("admin_dma_data: last flag does not match the request length");

  // COMPLETION UNITS
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_recover_done_valid |-> ((dma_recover_done.unit_count == 3'd0 && dma_recover_done.error)
                                              || dma_recover_done.unit_count == 3'd1
                                              || dma_recover_done.unit_count == 3'd4))
  else $error("dma_recover_done: unexpected unit count");

  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_regs_idle |-> (reads_q == '0 && aw_count_q == '0))
  else $error("dma_regs_idle with work outstanding");

  // READ ORDER QUEUES
  // An entry waits in a client's order FIFO only behind the client's head register.
  assert property (@(posedge clk) disable iff (!rst_n) (order_queued & ~order_head_valid) == '0)
  else $error("read order queue holds entries with an empty head");

endmodule

bind sm_dma sm_dma_checker u_dma_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_all_ctrl         (regs_all_ctrl),
    .dma_regs_idle         (dma_regs_idle),
    .m_host_awid           (m_host_awid),
    .m_host_awaddr         (m_host_awaddr),
    .m_host_awlen          (m_host_awlen),
    .m_host_awsize         (m_host_awsize),
    .m_host_awburst        (m_host_awburst),
    .m_host_awvalid        (m_host_awvalid),
    .m_host_awready        (m_host_awready),
    .m_host_wdata          (m_host_wdata),
    .m_host_wstrb          (m_host_wstrb),
    .m_host_wlast          (m_host_wlast),
    .m_host_wvalid         (m_host_wvalid),
    .m_host_wready         (m_host_wready),
    .m_host_bid            (m_host_bid),
    .m_host_bresp          (m_host_bresp),
    .m_host_bvalid         (m_host_bvalid),
    .m_host_bready         (m_host_bready),
    .m_host_arid           (m_host_arid),
    .m_host_araddr         (m_host_araddr),
    .m_host_arlen          (m_host_arlen),
    .m_host_arsize         (m_host_arsize),
    .m_host_arburst        (m_host_arburst),
    .m_host_arvalid        (m_host_arvalid),
    .m_host_arready        (m_host_arready),
    .m_host_rid            (m_host_rid),
    .m_host_rdata          (m_host_rdata),
    .m_host_rresp          (m_host_rresp),
    .m_host_rlast          (m_host_rlast),
    .m_host_rvalid         (m_host_rvalid),
    .m_host_rready         (m_host_rready),
    .queue_dma_rd_valid    (queue_dma_rd_valid),
    .queue_dma_rd          (queue_dma_rd),
    .dma_queue_rd_ready    (dma_queue_rd_ready),
    .dma_queue_rsp_valid   (dma_queue_rsp_valid),
    .dma_queue_rsp         (dma_queue_rsp),
    .queue_dma_rsp_ready   (queue_dma_rsp_ready),
    .queue_dma_wr_valid    (queue_dma_wr_valid),
    .queue_dma_wr          (queue_dma_wr),
    .dma_queue_wr_ready    (dma_queue_wr_ready),
    .dma_queue_wr_ack_valid(dma_queue_wr_ack_valid),
    .dma_queue_wr_ack_error(dma_queue_wr_ack_error),
    .admin_dma_req_valid   (admin_dma_req_valid),
    .admin_dma_req         (admin_dma_req),
    .dma_admin_req_ready   (dma_admin_req_ready),
    .admin_dma_data_valid  (admin_dma_data_valid),
    .admin_dma_data        (admin_dma_data),
    .admin_dma_data_last   (admin_dma_data_last),
    .dma_admin_data_ready  (dma_admin_data_ready),
    .dma_admin_done_valid  (dma_admin_done_valid),
    .dma_admin_done_error  (dma_admin_done_error),
    .vector_dma_rd_valid   (vector_dma_rd_valid),
    .vector_dma_rd         (vector_dma_rd),
    .dma_vector_rd_ready   (dma_vector_rd_ready),
    .dma_vector_rsp_valid  (dma_vector_rsp_valid),
    .dma_vector_rsp        (dma_vector_rsp),
    .vector_dma_rsp_ready  (vector_dma_rsp_ready),
    .vector_dma_prp_valid  (vector_dma_prp_valid),
    .vector_dma_prp        (vector_dma_prp),
    .dma_vector_prp_ready  (dma_vector_prp_ready),
    .vector_dma_fill_valid (vector_dma_fill_valid),
    .vector_dma_fill       (vector_dma_fill),
    .dma_vector_fill_ready (dma_vector_fill_ready),
    .vector_dma_bufrd_valid(vector_dma_bufrd_valid),
    .vector_dma_bufrd      (vector_dma_bufrd),
    .dma_vector_bufrd_ready(dma_vector_bufrd_ready),
    .dma_wbuf_wr_valid     (dma_wbuf_wr_valid),
    .dma_wbuf_wr           (dma_wbuf_wr),
    .wbuf_dma_wr_ready     (wbuf_dma_wr_ready),
    .dma_wbuf_rd_valid     (dma_wbuf_rd_valid),
    .dma_wbuf_rd           (dma_wbuf_rd),
    .wbuf_dma_rd_ready     (wbuf_dma_rd_ready),
    .wbuf_dma_data_valid   (wbuf_dma_data_valid),
    .wbuf_dma_data         (wbuf_dma_data),
    .wbuf_dma_data_last    (wbuf_dma_data_last),
    .dma_wbuf_data_ready   (dma_wbuf_data_ready),
    .dma_wbuf_drop_valid   (dma_wbuf_drop_valid),
    .dma_wbuf_drop_slot    (dma_wbuf_drop_slot),
    .wbuf_dma_drop_ready   (wbuf_dma_drop_ready),
    .bch_dma_valid         (bch_dma_valid),
    .bch_dma_data          (bch_dma_data),
    .bch_dma_last          (bch_dma_last),
    .bch_dma_meta          (bch_dma_meta),
    .dma_bch_ready         (dma_bch_ready),
    .dma_recover_done_valid(dma_recover_done_valid),
    .dma_recover_done      (dma_recover_done),
    .recover_dma_done_ready(recover_dma_done_ready),
    .order_head_valid      (u_rd.order_valid),
    .order_queued          (u_rd.order_queued),
    .rd_req_valid          (rd_req_valid),
    .rd_req_ready          (rd_req_ready),
    .rd_req                (rd_req)
);

// SLICE OUTPUTS INSIDE THE ENGINE
bind sm_dma sm_hs_checker #(
    .WIDTH($bits(sm_pkg::sm_admin_xfer_t)),
    .NAME ("admin request slice")
) u_admin_req_slice_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (admin_req_valid),
    .ready  (admin_req_ready),
    .payload(admin_req)
);

bind sm_dma_wlane sm_hs_checker #(
    .WIDTH(sm_pkg::HOST_DATA_W),
    .NAME ("write lane data")
) u_data_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (data_valid),
    .ready  (data_ready),
    .payload(data)
);

bind sm_dma_bch sm_hs_checker #(
    .WIDTH($bits(sm_pkg::sm_cw_meta_t) + 65),
    .NAME ("decoded beat slice")
) u_beat_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (bch_dma_valid),
    .ready  (dma_bch_ready),
    .payload({bch_dma_meta, bch_dma_last, bch_dma_data})
);

bind sm_dma_qlane sm_hs_checker #(
    .WIDTH($bits(sm_pkg::sm_host_wr_req_t)),
    .NAME ("queue write slice")
) u_wr_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (queue_dma_wr_valid),
    .ready  (dma_queue_wr_ready),
    .payload(queue_dma_wr)
);

bind sm_dma_fill sm_hs_checker #(
    .WIDTH($bits(sm_pkg::sm_fill_req_t)),
    .NAME ("fill request slice")
) u_fill_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (vector_dma_fill_valid),
    .ready  (dma_vector_fill_ready),
    .payload(vector_dma_fill)
);

bind sm_dma_bufrd sm_hs_checker #(
    .WIDTH($bits(sm_pkg::sm_bufrd_req_t)),
    .NAME ("buffer read request slice")
) u_bufrd_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (vector_dma_bufrd_valid),
    .ready  (dma_vector_bufrd_ready),
    .payload(vector_dma_bufrd)
);
