// Host write channels: bursts from the lanes onto AW and W, responses back by ID.
module sm_dma_wr
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LANES
    input  logic          [NUM_LANES-1:0] lane_burst_valid,
    output logic          [NUM_LANES-1:0] lane_burst_ready,
    input  sm_dma_burst_t [NUM_LANES-1:0] lane_burst,
    input  logic          [NUM_LANES-1:0] lane_wbeat_valid,
    output logic          [NUM_LANES-1:0] lane_wbeat_ready,
    input  sm_dma_wbeat_t [NUM_LANES-1:0] lane_wbeat,
    output logic          [NUM_LANES-1:0] lane_bresp_valid,
    output logic                          lane_bresp_error,

    // PAGE LOOKUP
    output logic                   lookup_valid,
    input  logic                   lookup_ready,
    output logic [      TAG_W-1:0] lookup_tag,
    output logic [ PAGE_IDX_W-1:0] lookup_page,
    input  logic                   lookup_rsp_valid,
    input  logic [PAGE_BASE_W-1:0] lookup_rsp_base,

    // HOST WRITE CHANNELS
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

    output logic idle
);

  localparam int ORDER_DEPTH = 8;
  localparam int LANE_SPAN = 1 << LANE_W;  // lane-indexed reads cover every index value

  typedef enum logic [1:0] {
    AW_IDLE,
    AW_LOOKUP,
    AW_WAIT,
    AW_SEND
  } aw_state_e;

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ADDRESS CHANNEL
  aw_state_e                       aw_state_q;
  logic          [     LANE_W-1:0] aw_lane_q;
  sm_dma_burst_t                   aw_burst_q;
  logic          [HOST_ADDR_W-1:0] aw_addr_q;
  logic                            order_room;
  logic                            order_push;
  logic          [  NUM_LANES-1:0] aw_grant;
  logic          [     LANE_W-1:0] aw_grant_index;
  logic                            aw_grant_valid;
  sm_dma_burst_t                   picked;
  sm_dma_burst_t [  LANE_SPAN-1:0] burst_span;
  sm_dma_wbeat_t [  LANE_SPAN-1:0] wbeat_span;
  logic          [  LANE_SPAN-1:0] wbeat_valid_span;

  assign burst_span       = $bits(burst_span)'(lane_burst);
  assign wbeat_span       = $bits(wbeat_span)'(lane_wbeat);
  assign wbeat_valid_span = LANE_SPAN'(lane_wbeat_valid);

  sm_rr_arb #(
      .N(NUM_LANES)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lane_burst_valid & {NUM_LANES{live_q && (aw_state_q == AW_IDLE) && order_room}}),
      .advance    (aw_grant_valid),
      .grant      (aw_grant),
      .grant_index(aw_grant_index),
      .grant_valid(aw_grant_valid)
  );

  assign lane_burst_ready = aw_grant;
  assign picked           = burst_span[aw_grant_index];
  assign order_push       = (aw_state_q == AW_SEND) && m_host_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_state_q <= AW_IDLE;
    end else begin
      case (aw_state_q)
        AW_IDLE:   if (aw_grant_valid) aw_state_q <= picked.lookup ? AW_LOOKUP : AW_SEND;
        AW_LOOKUP: if (lookup_ready) aw_state_q <= AW_WAIT;
        AW_WAIT:   if (lookup_rsp_valid) aw_state_q <= AW_SEND;
        default:   if (m_host_awready) aw_state_q <= AW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (aw_state_q == AW_IDLE && aw_grant_valid) begin
      aw_lane_q  <= aw_grant_index;
      aw_burst_q <= picked;
      aw_addr_q  <= {picked.base, picked.beat, 4'h0};
    end else if (aw_state_q == AW_WAIT && lookup_rsp_valid) begin
      aw_addr_q <= {lookup_rsp_base, aw_burst_q.beat, 4'h0};
    end
  end

  assign lookup_valid = (aw_state_q == AW_LOOKUP);
  assign lookup_tag   = aw_burst_q.tag;
  assign lookup_page  = aw_burst_q.base[PAGE_IDX_W-1:0];

  assign m_host_awid    = HOST_ID_W'(aw_lane_q);
  assign m_host_awaddr  = aw_addr_q;
  assign m_host_awlen   = {4'h0, aw_burst_q.len};
  assign m_host_awsize  = 3'd4;
  assign m_host_awburst = 2'b01;
  assign m_host_awvalid = (aw_state_q == AW_SEND);

  // DATA CHANNEL, in address order
  logic                                      order_valid;
  logic                                      order_pop;
  logic          [               LANE_W-1:0] order_lane;
  logic          [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic                                      w_valid_q;
  sm_dma_wbeat_t                             w_beat_q;
  logic                                      w_load;

  sm_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_room),
      .in_data  (aw_lane_q),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_lane),
      .count    (order_count)
  );

  assign w_load    = order_valid && wbeat_valid_span[order_lane] && (!w_valid_q || m_host_wready);
  assign order_pop = w_load && wbeat_span[order_lane].last;

  always_comb begin
    lane_wbeat_ready = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (order_lane == LANE_W'(i)) begin
        lane_wbeat_ready[i] = w_load;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (m_host_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_beat_q <= wbeat_span[order_lane];
    end
  end

  assign m_host_wvalid = w_valid_q;
  assign m_host_wdata  = w_beat_q.data;
  assign m_host_wstrb  = w_beat_q.strb;
  assign m_host_wlast  = w_beat_q.last;

  // RESPONSE CHANNEL
  logic              b_valid_q;
  logic [LANE_W-1:0] b_lane_q;

  assign m_host_bready = live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_host_bvalid && m_host_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_host_bvalid && m_host_bready) begin
      b_lane_q         <= m_host_bid[LANE_W-1:0];
      lane_bresp_error <= m_host_bresp[1];
    end
  end

  always_comb begin
    lane_bresp_valid = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (b_lane_q == LANE_W'(i)) begin
        lane_bresp_valid[i] = b_valid_q;
      end
    end
  end

  assign idle = (aw_state_q == AW_IDLE) && !order_valid && !w_valid_q && !b_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{order_count, aw_burst_q.lookup, m_host_bid[HOST_ID_W-1:LANE_W], m_host_bresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
