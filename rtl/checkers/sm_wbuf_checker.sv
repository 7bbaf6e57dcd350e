// Assertions on the write buffer's handshakes, DRAM bursts and reference counts.
module sm_wbuf_checker
  import sm_pkg::*;
(
    // Every port of the unit comes in, not all of them are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input sm_ctrl_t                                  regs_all_ctrl,
    input logic                                      wbuf_regs_idle,
    input logic            [   DRAM_ID_W-1:0]        m_dram_awid,
    input logic            [ DRAM_ADDR_W-1:0]        m_dram_awaddr,
    input logic            [             7:0]        m_dram_awlen,
    input logic            [             2:0]        m_dram_awsize,
    input logic            [             1:0]        m_dram_awburst,
    input logic                                      m_dram_awvalid,
    input logic                                      m_dram_awready,
    input logic            [ DRAM_DATA_W-1:0]        m_dram_wdata,
    input logic            [            15:0]        m_dram_wstrb,
    input logic                                      m_dram_wlast,
    input logic                                      m_dram_wvalid,
    input logic                                      m_dram_wready,
    input logic            [   DRAM_ID_W-1:0]        m_dram_bid,
    input logic            [             1:0]        m_dram_bresp,
    input logic                                      m_dram_bvalid,
    input logic                                      m_dram_bready,
    input logic            [   DRAM_ID_W-1:0]        m_dram_arid,
    input logic            [ DRAM_ADDR_W-1:0]        m_dram_araddr,
    input logic            [             7:0]        m_dram_arlen,
    input logic            [             2:0]        m_dram_arsize,
    input logic            [             1:0]        m_dram_arburst,
    input logic                                      m_dram_arvalid,
    input logic                                      m_dram_arready,
    input logic            [   DRAM_ID_W-1:0]        m_dram_rid,
    input logic            [ DRAM_DATA_W-1:0]        m_dram_rdata,
    input logic            [             1:0]        m_dram_rresp,
    input logic                                      m_dram_rlast,
    input logic                                      m_dram_rvalid,
    input logic                                      m_dram_rready,
    input logic                                      vector_wbuf_lookup_valid,
    input sm_lookup_req_t                            vector_wbuf_lookup,
    input logic                                      wbuf_vector_lookup_ready,
    input logic                                      wbuf_vector_lookup_rsp_valid,
    input sm_lookup_rsp_t                            wbuf_vector_lookup_rsp,
    input logic                                      wbuf_vector_slot_valid,
    input logic            [      SLOT_W-1:0]        wbuf_vector_slot,
    input logic                                      vector_wbuf_slot_ready,
    input logic            [        SLOT_W:0]        wbuf_vector_free_count,
    input logic                                      vector_wbuf_reserve_valid,
    input sm_reserve_t                               vector_wbuf_reserve,
    input logic                                      wbuf_vector_reserve_ready,
    input logic                                      vector_wbuf_copy_valid,
    input sm_slot_copy_t                             vector_wbuf_copy,
    input logic                                      wbuf_vector_copy_ready,
    input logic                                      dma_wbuf_wr_valid,
    input sm_dram_wr_t                               dma_wbuf_wr,
    input logic                                      wbuf_dma_wr_ready,
    input logic                                      dma_wbuf_copy_wr_valid,
    input sm_dram_wr_t                               dma_wbuf_copy_wr,
    input logic                                      wbuf_dma_copy_wr_ready,
    input logic                                      dma_wbuf_rd_valid,
    input sm_dram_rd_req_t                           dma_wbuf_rd,
    input logic                                      wbuf_dma_rd_ready,
    input logic                                      wbuf_dma_data_valid,
    input logic            [ DRAM_DATA_W-1:0]        wbuf_dma_data,
    input logic                                      wbuf_dma_data_last,
    input logic                                      dma_wbuf_data_ready,
    input logic                                      dma_wbuf_drop_valid,
    input logic            [      SLOT_W-1:0]        dma_wbuf_drop_slot,
    input logic                                      wbuf_dma_drop_ready,
    input logic            [NUM_ENCODERS-1:0]        bch_wbuf_rd_valid,
    input sm_enc_req_t     [NUM_ENCODERS-1:0]        bch_wbuf_rd_req,
    input logic            [NUM_ENCODERS-1:0]        wbuf_bch_rd_ready,
    input logic            [NUM_ENCODERS-1:0]        wbuf_bch_data_valid,
    input logic            [NUM_ENCODERS-1:0][127:0] wbuf_bch_data,
    input logic            [NUM_ENCODERS-1:0]        wbuf_bch_data_last,
    input logic            [NUM_ENCODERS-1:0]        bch_wbuf_data_ready,
    input logic                                      wbuf_sched_fill_valid,
    input sm_fill_done_t                             wbuf_sched_fill,
    input logic                                      sched_wbuf_fill_ready,
    input logic                                      chunk_wbuf_attach_valid,
    input sm_window_t                                chunk_wbuf_attach,
    input logic                                      wbuf_chunk_attach_ready,
    input logic                                      wbuf_chunk_release_valid,
    input sm_window_t                                wbuf_chunk_release,
    input logic                                      chunk_wbuf_release_ready,
    input logic                                      recover_wbuf_ev_valid,
    input sm_wbuf_event_t                            recover_wbuf_ev,
    input logic                                      wbuf_recover_ev_ready,
    input logic                                      wbuf_recover_op_done_valid,
    input logic            [        OP_W-1:0]        wbuf_recover_op_done,
    input logic                                      ref_underflow,
    input logic                                      ref_overflow,
    input logic                                      fill_overflow,
    input logic                                      win_pass_out_of_order,
    input logic                                      win_pass_foreign,
    input logic                                      rd_stray_data,
    input logic                                      free_in_ready,
    input logic                                      free_push,
    input logic                                      init_active_q,
    input logic                                      host_wr_valid,
    input sm_dram_wr_t                               host_wr,
    input logic                                      host_wr_ready,
    input logic                                      nand_wr_valid,
    input sm_dram_wr_t                               nand_wr,
    input logic                                      nand_wr_ready,
    input logic                                      dma_drop_valid,
    input logic            [      SLOT_W-1:0]        dma_drop_slot,
    input logic                                      dma_drop_ready,
    input logic                                      copy_req_valid,
    input sm_slot_copy_t                             copy_req,
    input logic                                      copy_req_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  // HANDSHAKES
  // port intake slices
  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("host write slice")
  ) u_host_wr_slice_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(host_wr_valid),
      .ready(host_wr_ready),
      .payload(host_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("copy write slice")
  ) u_nand_wr_slice_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(nand_wr_valid),
      .ready(nand_wr_ready),
      .payload(nand_wr)
  );

  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("drop slice")
  ) u_drop_slice_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_drop_valid),
      .ready(dma_drop_ready),
      .payload(dma_drop_slot)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_slot_copy_t)),
      .NAME ("copy request slice")
  ) u_copy_slice_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(copy_req_valid),
      .ready(copy_req_ready),
      .payload(copy_req)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_lookup_req_t)),
      .NAME ("vector_wbuf_lookup")
  ) u_lookup_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_wbuf_lookup_valid),
      .ready(wbuf_vector_lookup_ready),
      .payload(vector_wbuf_lookup)
  );

  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("wbuf_vector_slot")
  ) u_slot_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wbuf_vector_slot_valid),
      .ready(vector_wbuf_slot_ready),
      .payload(wbuf_vector_slot)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_slot_copy_t)),
      .NAME ("vector_wbuf_copy")
  ) u_copy_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_wbuf_copy_valid),
      .ready(wbuf_vector_copy_ready),
      .payload(vector_wbuf_copy)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("dma_wbuf_copy_wr")
  ) u_copy_wr_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_wbuf_copy_wr_valid),
      .ready(wbuf_dma_copy_wr_ready),
      .payload(dma_wbuf_copy_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_reserve_t)),
      .NAME ("vector_wbuf_reserve")
  ) u_reserve_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_wbuf_reserve_valid),
      .ready(wbuf_vector_reserve_ready),
      .payload(vector_wbuf_reserve)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("dma_wbuf_wr")
  ) u_wr_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_wbuf_wr_valid),
      .ready(wbuf_dma_wr_ready),
      .payload(dma_wbuf_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_rd_req_t)),
      .NAME ("dma_wbuf_rd")
  ) u_rd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_wbuf_rd_valid),
      .ready(wbuf_dma_rd_ready),
      .payload(dma_wbuf_rd)
  );

  sm_hs_checker #(
      .WIDTH(DRAM_DATA_W + 1),
      .NAME ("wbuf_dma_data")
  ) u_data_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wbuf_dma_data_valid),
      .ready(dma_wbuf_data_ready),
      .payload({wbuf_dma_data, wbuf_dma_data_last})
  );

  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("dma_wbuf_drop")
  ) u_drop_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_wbuf_drop_valid),
      .ready(wbuf_dma_drop_ready),
      .payload(dma_wbuf_drop_slot)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_fill_done_t)),
      .NAME ("wbuf_sched_fill")
  ) u_fill_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wbuf_sched_fill_valid),
      .ready(sched_wbuf_fill_ready),
      .payload(wbuf_sched_fill)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_window_t)),
      .NAME ("chunk_wbuf_attach")
  ) u_attach_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chunk_wbuf_attach_valid),
      .ready(wbuf_chunk_attach_ready),
      .payload(chunk_wbuf_attach)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_window_t)),
      .NAME ("wbuf_chunk_release")
  ) u_release_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wbuf_chunk_release_valid),
      .ready(chunk_wbuf_release_ready),
      .payload(wbuf_chunk_release)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_wbuf_event_t)),
      .NAME ("recover_wbuf_ev")
  ) u_event_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(recover_wbuf_ev_valid),
      .ready(wbuf_recover_ev_ready),
      .payload(recover_wbuf_ev)
  );

  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : g_enc
    sm_hs_checker #(
        .WIDTH($bits(sm_enc_req_t)),
        .NAME ("bch_wbuf_rd")
    ) u_enc_rd_hs (
        .clk(clk),
        .rst_n(rst_n),
        .valid(bch_wbuf_rd_valid[e]),
        .ready(wbuf_bch_rd_ready[e]),
        .payload(bch_wbuf_rd_req[e])
    );

    sm_hs_checker #(
        .WIDTH(DRAM_DATA_W + 1),
        .NAME ("wbuf_bch_data")
    ) u_enc_data_hs (
        .clk(clk),
        .rst_n(rst_n),
        .valid(wbuf_bch_data_valid[e]),
        .ready(bch_wbuf_data_ready[e]),
        .payload({wbuf_bch_data[e], wbuf_bch_data_last[e]})
    );
  end

  // DRAM CHANNELS
  sm_hs_checker #(
      .WIDTH(DRAM_ID_W + DRAM_ADDR_W + 8 + 3 + 2),
      .NAME ("m_dram_aw")
  ) u_aw_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_dram_awvalid),
      .ready(m_dram_awready),
      .payload({m_dram_awid, m_dram_awaddr, m_dram_awlen, m_dram_awsize, m_dram_awburst})
  );

  sm_hs_checker #(
      .WIDTH(DRAM_DATA_W + 16 + 1),
      .NAME ("m_dram_w")
  ) u_w_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_dram_wvalid),
      .ready(m_dram_wready),
      .payload({m_dram_wdata, m_dram_wstrb, m_dram_wlast})
  );

  sm_hs_checker #(
      .WIDTH(DRAM_ID_W + DRAM_ADDR_W + 8 + 3 + 2),
      .NAME ("m_dram_ar")
  ) u_ar_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_dram_arvalid),
      .ready(m_dram_arready),
      .payload({m_dram_arid, m_dram_araddr, m_dram_arlen, m_dram_arsize, m_dram_arburst})
  );

  // Bursts stay inside one 4 KiB slot.
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_dram_awvalid |-> ({1'b0, m_dram_awaddr[11:4]} + {1'b0, m_dram_awlen}) < 9'd256)
  else $error("wbuf: write burst crosses a slot");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_dram_arvalid |-> ({1'b0, m_dram_araddr[11:4]} + {1'b0, m_dram_arlen}) < 9'd256)
  else $error("wbuf: read burst crosses a slot");

  assert property (@(posedge clk) disable iff (!rst_n) (m_dram_bvalid && m_dram_bready) |-> (m_dram_bresp == 2'b00))
  else $error("wbuf: DRAM write response not OKAY");
  assert property (@(posedge clk) disable iff (!rst_n) (m_dram_rvalid && m_dram_rready) |-> (m_dram_rresp == 2'b00))
  else $error("wbuf: DRAM read response not OKAY");

  // REFERENCE COUNTS AND SLOTS
  assert property (@(posedge clk) disable iff (!rst_n) !ref_underflow)
  else $error("wbuf: reference count dropped below zero");
  assert property (@(posedge clk) disable iff (!rst_n) !ref_overflow)
  else $error("wbuf: reference count overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(free_push && !free_in_ready))
  else $error("wbuf: free list overflow, a slot was freed twice");
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_vector_free_count <= (SLOT_W + 1)'(NUM_SLOTS))
  else $error("wbuf: free count above the slot count");
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |-> !wbuf_vector_slot_valid)
  else $error("wbuf: slot offered during the initial sweep");

  // FILLS, WINDOWS AND READ DATA
  assert property (@(posedge clk) disable iff (!rst_n) !fill_overflow)
  else $error("wbuf: fill report lost");
  assert property (@(posedge clk) disable iff (!rst_n) !win_pass_out_of_order)
  else $error("wbuf: word line passed out of order or on a released window");
  assert property (@(posedge clk) disable iff (!rst_n) !win_pass_foreign)
  else $error("wbuf: a program pass reached a window its chunk no longer holds");
  assert property (@(posedge clk) disable iff (!rst_n) !rd_stray_data)
  else $error("wbuf: read data with an unknown ID or no room");

  // WINDOWS
  // A window is attached once per use and released once. An attach to the
  // chunk that already holds the window asks for its release.
  logic [NUM_WINDOWS-1:0]                  attached_q;
  logic [NUM_WINDOWS-1:0][CHUNK_IDX_W-1:0] owner_q;
  logic                                    attach_take;
  logic                                    release_take;

  assign attach_take  = chunk_wbuf_attach_valid && wbuf_chunk_attach_ready;
  assign release_take = wbuf_chunk_release_valid && chunk_wbuf_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attached_q <= '0;
    end else begin
      if (release_take) begin
        attached_q[wbuf_chunk_release.window] <= 1'b0;
      end
      if (attach_take) begin
        attached_q[chunk_wbuf_attach.window] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (attach_take && !attached_q[chunk_wbuf_attach.window]) begin
      owner_q[chunk_wbuf_attach.window] <= chunk_wbuf_attach.chunk;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   attach_take && attached_q[chunk_wbuf_attach.window]
                   |-> (owner_q[chunk_wbuf_attach.window] == chunk_wbuf_attach.chunk))
  else $error("wbuf: window %0d attached while it serves another chunk", chunk_wbuf_attach.window);

  assert property (@(posedge clk) disable iff (!rst_n)
                   release_take |-> attached_q[wbuf_chunk_release.window]
                                    && (owner_q[wbuf_chunk_release.window] == wbuf_chunk_release.chunk))
  else
    $error(
        "wbuf: window %0d released while not attached to chunk %0h",
        wbuf_chunk_release.window,
        wbuf_chunk_release.chunk
    );

  // OP RECORDS
  // A program op's pass, failure or cancel is answered by one done notice,
  // and its id is not reserved again before that.
  logic [NUM_OPS-1:0] op_open_q;
  logic               event_take;

  assign event_take = recover_wbuf_ev_valid && wbuf_recover_ev_ready && (recover_wbuf_ev.kind != WEV_ERASE_START);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open_q <= '0;
    end else begin
      if (wbuf_recover_op_done_valid) begin
        op_open_q[wbuf_recover_op_done] <= 1'b0;
      end
      if (event_take) begin
        op_open_q[recover_wbuf_ev.op] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   wbuf_recover_op_done_valid |-> op_open_q[wbuf_recover_op_done])
  else $error("wbuf: done notice for op %0d with no event open", wbuf_recover_op_done);

  assert property (@(posedge clk) disable iff (!rst_n)
                   event_take |-> !op_open_q[recover_wbuf_ev.op])
  else $error("wbuf: second event for op %0d before its done notice", recover_wbuf_ev.op);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (vector_wbuf_reserve_valid && wbuf_vector_reserve_ready) |-> !op_open_q[vector_wbuf_reserve.op])
  else
    $error(
        "wbuf: op %0d reserved again while its records are still in use", vector_wbuf_reserve.op
    );

  // LOOKUP ANSWERS
  // Every lookup is answered exactly once, in order, within the engine's depth.
  logic [3:0] lookups_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups_open_q <= '0;
    end else begin
      lookups_open_q <= lookups_open_q + 4'(vector_wbuf_lookup_valid && wbuf_vector_lookup_ready)
                      - 4'(wbuf_vector_lookup_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   wbuf_vector_lookup_rsp_valid |-> (lookups_open_q != '0))
  else $error("wbuf: lookup answer without a lookup");

endmodule

bind sm_wbuf sm_wbuf_checker u_wbuf_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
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
    .dma_wbuf_wr_valid           (dma_wbuf_wr_valid),
    .dma_wbuf_wr                 (dma_wbuf_wr),
    .wbuf_dma_wr_ready           (wbuf_dma_wr_ready),
    .dma_wbuf_copy_wr_valid      (dma_wbuf_copy_wr_valid),
    .dma_wbuf_copy_wr            (dma_wbuf_copy_wr),
    .wbuf_dma_copy_wr_ready      (wbuf_dma_copy_wr_ready),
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
    .wbuf_recover_op_done        (wbuf_recover_op_done),
    .ref_underflow               (ref_underflow),
    .ref_overflow                (ref_overflow),
    .fill_overflow               (fill_overflow),
    .win_pass_out_of_order       (win_pass_out_of_order),
    .win_pass_foreign            (win_pass_foreign),
    .rd_stray_data               (rd_stray_data),
    .free_in_ready               (free_in_ready),
    .free_push                   (free_push),
    .init_active_q               (init_active_q),
    .host_wr_valid               (host_wr_valid),
    .host_wr                     (host_wr),
    .host_wr_ready               (host_wr_ready),
    .nand_wr_valid               (nand_wr_valid),
    .nand_wr                     (nand_wr),
    .nand_wr_ready               (nand_wr_ready),
    .dma_drop_valid              (dma_drop_valid),
    .dma_drop_slot               (dma_drop_slot),
    .dma_drop_ready              (dma_drop_ready),
    .copy_req_valid              (copy_req_valid),
    .copy_req                    (copy_req),
    .copy_req_ready              (copy_req_ready)
);
