// DRAM write channel: builds bursts from the slot write stream and reports ended fills.
module sm_wbuf_wr
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot write stream from sm_dma
    input  logic        in_valid,
    input  sm_dram_wr_t in_beat,
    input  logic        in_copy,   // a cancel here means a copy source failed
    output logic        in_ready,

    // DRAM WRITE CHANNELS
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
    input  logic                   m_dram_bvalid,
    output logic                   m_dram_bready,

    // fill ended: last write acknowledged, or cancel drained behind earlier writes
    output logic              end_valid,
    output logic [SLOT_W-1:0] end_slot,
    output logic              end_cancel,
    output logic              end_copy,
    input  logic              end_take,

    output logic busy
);

  localparam int BURST_BEATS = 16;  // 256 bytes
  localparam int BURST_W = $clog2(BURST_BEATS);
  localparam int BEAT_W = 8;  // beats in a slot
  localparam int BEAT_BYTES_W = 4;
  localparam int W_DEPTH = 32;
  localparam int AW_DEPTH = 4;
  localparam int TRACK_DEPTH = 16;  // bursts in flight
  localparam int IDLE_LIMIT = 7;  // cycles a part burst waits for its next beat
  localparam int IDLE_W = $clog2(IDLE_LIMIT + 1);
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_INCR = 2'b01;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BEAT_W-1:0]  beat;
    logic [BURST_W-1:0] len;   // beats minus one
  } burst_t;

  typedef struct packed {
    logic              has_write;  // wait for a write response
    logic              fill_end;
    logic              copy;
    logic [SLOT_W-1:0] slot;
  } track_t;

  typedef struct packed {
    sm_dram_wr_t beat;
    logic        copy;
  } in_t;

  // INPUT REGISTER
  in_t               in_word;
  in_t               head_word;
  sm_dram_wr_t       head;
  logic              head_valid;
  logic              head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0] head_count;  // depth not needed
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_word.beat = in_beat;
  assign in_word.copy = in_copy;

  sm_fifo #(
      .WIDTH($bits(in_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_word),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_word),
      .count    (head_count)
  );

  assign head = head_word.beat;

  // BURST BUILDER
  // Beats that continue the open burst join it. A burst closes at a 256-byte
  // boundary, at the last beat of a fill, on a beat that does not continue
  // it, or when no beat has come for IDLE_LIMIT cycles.
  logic                open_q;
  burst_t              open_burst_q;
  logic   [BEAT_W-1:0] open_next_q;
  logic   [IDLE_W-1:0] idle_q;

  logic                extend;
  logic                close_open;
  logic                room;
  logic                take_data;
  logic                take_cancel;
  logic                close_with_beat;
  logic                push_burst;
  burst_t              push_burst_data;
  logic                push_track;
  track_t              push_track_data;

  logic                w_in_ready;
  logic                aw_in_ready;
  logic                len_in_ready;
  logic                track_in_ready;

  assign extend = open_q && !head.cancel && (head.slot == open_burst_q.slot) && (head.beat == open_next_q)
               && (head.beat[BURST_W-1:0] != '0);
  assign close_open = open_q && (head_valid ? !extend : (idle_q == IDLE_W'(IDLE_LIMIT)));
  assign room = w_in_ready && aw_in_ready && len_in_ready && track_in_ready;

  assign take_data = head_valid && !head.cancel && !close_open && room;
  assign take_cancel = head_valid && head.cancel && !open_q && room;
  assign head_pop = take_data || take_cancel;
  assign close_with_beat = take_data && (head.last || (head.beat[BURST_W-1:0] == BURST_W'(BURST_BEATS - 1)));

  always_comb begin
    push_burst      = 1'b0;
    push_burst_data = open_burst_q;
    push_track      = 1'b0;
    push_track_data = '{has_write: 1'b1, fill_end: 1'b0, copy: 1'b0, slot: open_burst_q.slot};
    if (close_open && room) begin
      push_burst = 1'b1;
      push_track = 1'b1;
    end else if (close_with_beat) begin
      push_burst               = 1'b1;
      push_track               = 1'b1;
      push_burst_data.slot     = head.slot;
      push_burst_data.beat     = open_q ? open_burst_q.beat : head.beat;
      push_burst_data.len      = open_q ? open_burst_q.len + 1'b1 : '0;
      push_track_data.slot     = head.slot;
      push_track_data.fill_end = head.last;
    end else if (take_cancel) begin
      push_track                = 1'b1;
      push_track_data.has_write = 1'b0;
      push_track_data.fill_end  = 1'b1;
      push_track_data.copy      = head_word.copy;
      push_track_data.slot      = head.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      idle_q <= '0;
    end else begin
      if (close_open && room) begin
        open_q <= 1'b0;
      end else if (take_data) begin
        open_q <= !close_with_beat;
      end
      if (head_valid || !open_q) begin
        idle_q <= '0;
      end else if (idle_q != IDLE_W'(IDLE_LIMIT)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_data) begin
      open_next_q <= head.beat + 1'b1;
      if (open_q) begin
        open_burst_q.len <= open_burst_q.len + 1'b1;
      end else begin
        open_burst_q.slot <= head.slot;
        open_burst_q.beat <= head.beat;
        open_burst_q.len  <= '0;
      end
    end
  end

  // WRITE ADDRESS
  burst_t                             aw_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [   $clog2(AW_DEPTH+1)-1:0] aw_count;
  logic   [   $clog2(AW_DEPTH+1)-1:0] len_count;
  logic   [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic   [    $clog2(W_DEPTH+3)-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_burst),
      .in_ready (aw_in_ready),
      .in_data  (push_burst_data),
      .out_valid(m_dram_awvalid),
      .out_ready(m_dram_awready),
      .out_data (aw_head),
      .count    (aw_count)
  );

  assign m_dram_awid    = '0;
  assign m_dram_awaddr  = DRAM_ADDR_W'({aw_head.slot, aw_head.beat, BEAT_BYTES_W'(0)});
  assign m_dram_awlen   = 8'(aw_head.len);
  assign m_dram_awsize  = AXI_SIZE_16;
  assign m_dram_awburst = AXI_INCR;

  // WRITE DATA
  // Beats leave only once their burst is closed, so wlast is known.
  logic [BURST_W-1:0] w_len_head;
  logic               w_len_valid;
  logic [BURST_W-1:0] w_beat_q;
  logic               w_data_valid;
  logic               w_pop;

  sm_fifo_ram #(
      .WIDTH(DRAM_DATA_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_data),
      .in_ready (w_in_ready),
      .in_data  (head.data),
      .out_valid(w_data_valid),
      .out_ready(w_pop),
      .out_data (m_dram_wdata),
      .count    (w_count)
  );

  sm_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(AW_DEPTH)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_burst),
      .in_ready (len_in_ready),
      .in_data  (push_burst_data.len),
      .out_valid(w_len_valid),
      .out_ready(w_pop && m_dram_wlast),
      .out_data (w_len_head),
      .count    (len_count)
  );

  assign m_dram_wvalid = w_data_valid && w_len_valid;
  assign m_dram_wstrb  = '1;
  assign m_dram_wlast  = (w_beat_q == w_len_head);
  assign w_pop         = m_dram_wvalid && m_dram_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_pop) begin
      w_beat_q <= m_dram_wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  // WRITE RESPONSES
  // One write ID, so responses come back in burst order, and a cancel entry
  // at the head has every earlier write of its slot acknowledged.
  track_t track_head;
  logic   track_valid;
  logic   track_pop;

  sm_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_track),
      .in_ready (track_in_ready),
      .in_data  (push_track_data),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  // The response that ends a fill waits in a register for the count update,
  // so the ready on the response channel never depends on its valid.
  logic response_held_q;
  logic response_take;

  assign m_dram_bready = track_valid && track_head.has_write && !response_held_q;
  assign response_take = m_dram_bvalid && m_dram_bready;
  assign end_valid = track_valid && track_head.fill_end && (!track_head.has_write || response_held_q);
  assign end_slot = track_head.slot;
  assign end_cancel = !track_head.has_write;
  assign end_copy = track_head.copy;
  assign track_pop = track_head.fill_end ? (end_valid && end_take) : response_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_held_q <= 1'b0;
    end else if (track_pop) begin
      response_held_q <= 1'b0;
    end else if (response_take && track_head.fill_end) begin
      response_held_q <= 1'b1;
    end
  end

  assign busy = head_valid || open_q || m_dram_awvalid || w_data_valid || track_valid;

endmodule
