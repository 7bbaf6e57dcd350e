// Host write lane: aligns a data stream to host addresses and cuts it into bursts.
module sm_dma_wlane
  import sm_pkg::*;
  import sm_dma_pkg::*;
#(
    parameter bit VIRTUAL    = 1'b1,  // translate through the tag's PRP table, else page0 and page1
    parameter int UNIT_DEPTH = 2,
    parameter int W_DEPTH    = 32,
    parameter bit W_IN_RAM   = 1'b1,
    parameter int CREDITS    = 16     // bursts written and not yet acknowledged
) (
    input logic clk,
    input logic rst_n,

    // UNITS AND THEIR DATA
    input logic unit_valid,
    output logic unit_ready,
    input sm_dma_unit_t unit,
    input logic [PAGE_BASE_W-1:0] page0,
    input logic [PAGE_BASE_W-1:0] page1,
    input logic [3:0] tail,  // bytes of the last beat, 0 for 16, held like page0
    input logic [NUM_TAGS-1:0][PAGE_OFS_W-1:0] prp_offset,
    input logic data_valid,
    output logic data_ready,
    input logic [HOST_DATA_W-1:0] data,

    // BURSTS
    output logic          burst_valid,
    input  logic          burst_ready,
    output sm_dma_burst_t burst,
    output logic          wbeat_valid,
    input  logic          wbeat_ready,
    output sm_dma_wbeat_t wbeat,
    input  logic          bresp_valid,
    input  logic          bresp_error,

    // UNIT COMPLETION
    output logic         done_valid,
    input  logic         done_ready,
    output sm_dma_info_t done_info,
    output logic         done_error,

    output logic idle
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int BURSTS_W = 5;  // at most 17 bursts a unit
  localparam int LEN_W = UNIT_BEATS_W;

  typedef struct packed {
    logic         failed;
    sm_dma_info_t info;
  } record_t;

  typedef enum logic [1:0] {
    LN_IDLE,
    LN_SETUP,
    LN_STREAM,
    LN_SKIP
  } lane_state_e;

  // UNIT QUEUE
  logic         [$clog2(UNIT_DEPTH+1)-1:0] unit_count;
  logic         [                     2:0] burst_count;
  logic         [                     2:0] record_count;
  logic         [                     2:0] count_count;
  logic         [   $clog2(CREDITS+1)-1:0] ack_count;
  logic                                    ack_room;
  logic                                    head_valid;
  logic                                    head_pop;
  sm_dma_unit_t                            head;

  sm_fifo #(
      .WIDTH($bits(sm_dma_unit_t)),
      .DEPTH(UNIT_DEPTH)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (unit_valid),
      .in_ready (unit_ready),
      .in_data  (unit),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (unit_count)
  );

  // STREAM STATE
  lane_state_e                     state_q;
  sm_dma_unit_t                    cur_q;
  logic          [    VBEAT_W-1:0] beat_q;  // host beat in virtual space
  logic          [    VBEAT_W-1:0] burst_start_q;
  logic          [            3:0] shift_q;
  logic          [            3:0] end_q;  // lanes used in the last host beat, 0 for all
  logic          [      LEN_W-1:0] index_q;  // host beat within the unit
  logic          [      LEN_W-1:0] total_q;  // host beats of the unit
  logic          [   BURSTS_W-1:0] bursts_q;
  logic          [HOST_DATA_W-1:0] prev_q;
  logic          [    VADDR_W-1:0] start;
  logic          [   CREDIT_W-1:0] credits_q;

  logic                            w_room;
  logic                            burst_room;
  logic                            record_room;
  logic                            count_room;
  logic                            credit_ok;
  logic                            need_source;
  logic                            is_last;
  logic                            burst_first;
  logic                            burst_end;
  logic                            can_fire;
  logic                            fire;
  logic          [    VBEAT_W-1:0] burst_begin;
  logic          [HOST_DATA_W-1:0] rotated;
  logic          [           15:0] high_lanes;
  logic          [           15:0] strobe;
  sm_dma_wbeat_t                   beat_out;
  sm_dma_burst_t                   burst_out;
  logic                            record_push;
  record_t                         record_in;

  assign head_pop = (state_q == LN_IDLE) && head_valid;

  if (VIRTUAL) begin : g_virtual
    assign start = cur_q.offset + VADDR_W'(prp_offset[cur_q.tag]);
  end else begin : g_physical
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_offset;
    assign unused_offset = ^prp_offset;  // physical pages need no table
    /* verilator lint_on UNUSEDSIGNAL */

    assign start = cur_q.offset;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LN_IDLE;
    end else begin
      case (state_q)
        LN_IDLE:   if (head_pop) state_q <= LN_SETUP;
        LN_SETUP:  if (record_room) state_q <= cur_q.skip ? LN_SKIP : LN_STREAM;
        LN_STREAM: if (fire && is_last) state_q <= LN_IDLE;
        default:   if (count_room) state_q <= LN_IDLE;
      endcase
    end
  end

  assign need_source = (index_q < cur_q.beats);
  assign is_last = (index_q == total_q - 1'b1);
  assign burst_first = (index_q == '0) || (beat_q[3:0] == 4'h0);
  assign burst_end = is_last || (beat_q[3:0] == 4'hF);
  assign credit_ok = (credits_q != CREDIT_W'(CREDITS));
  assign can_fire    = (state_q == LN_STREAM) && w_room
                    && (!burst_end || (burst_room && credit_ok))
                    && (!is_last || count_room);
  assign data_ready = can_fire && need_source;
  assign fire = can_fire && (!need_source || data_valid);

  // The first beat carries the lanes from the shift up, the extra last beat
  // of a shifted unit only the lanes below it.
  assign rotated = rotate_up(data, shift_q);
  assign high_lanes = 16'hFFFF << shift_q;
  assign strobe     = ((index_q == '0) ? high_lanes : 16'hFFFF)
                   & ((is_last && (end_q != '0)) ? ~(16'hFFFF << end_q) : 16'hFFFF);
  assign beat_out = '{
          data:
          (
          (prev_q & ~expand_strobe(high_lanes)) | (rotated & expand_strobe(high_lanes))
          ) &
          expand_strobe
          (
              strobe
          ),
          strb: strobe,
          last: burst_end
      };

  assign burst_begin = burst_first ? beat_q : burst_start_q;

  always_comb begin
    burst_out        = '0;
    burst_out.lookup = VIRTUAL;
    burst_out.tag    = cur_q.tag;
    burst_out.beat   = burst_begin[7:0];
    burst_out.len    = beat_q[3:0] - burst_begin[3:0];
    if (VIRTUAL) begin
      burst_out.base = PAGE_BASE_W'(burst_begin[VBEAT_W-1:8]);
    end else begin
      burst_out.base = (burst_begin[VBEAT_W-1:8] == '0) ? page0 : page1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      cur_q <= head;
    end
    if (state_q == LN_SETUP && record_room) begin
      beat_q   <= start[VADDR_W-1:4];
      shift_q  <= start[3:0];
      index_q  <= '0;
      end_q    <= start[3:0] + tail;
      total_q  <= cur_q.beats + LEN_W'(({1'b0, start[3:0]} + {tail == '0, tail}) > 5'd16);
      bursts_q <= '0;
    end else if (fire) begin
      beat_q  <= beat_q + 1'b1;
      index_q <= index_q + 1'b1;
      if (burst_first) begin
        burst_start_q <= beat_q;
      end
      if (burst_end) begin
        bursts_q <= bursts_q + 1'b1;
      end
      if (need_source) begin
        prev_q <= rotated;
      end
    end
  end

  // BURST AND BEAT QUEUES
  if (W_IN_RAM) begin : g_w_ram
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(W_DEPTH+3)-1:0] w_count;  // occupancy comes from valid and ready
    /* verilator lint_on UNUSEDSIGNAL */

    sm_fifo_ram #(
        .WIDTH($bits(sm_dma_wbeat_t)),
        .DEPTH(W_DEPTH)
    ) u_w (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fire),
        .in_ready (w_room),
        .in_data  (beat_out),
        .out_valid(wbeat_valid),
        .out_ready(wbeat_ready),
        .out_data (wbeat),
        .count    (w_count)
    );
  end else begin : g_w_flops
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(W_DEPTH+1)-1:0] w_count;  // occupancy comes from valid and ready
    /* verilator lint_on UNUSEDSIGNAL */

    sm_fifo #(
        .WIDTH($bits(sm_dma_wbeat_t)),
        .DEPTH(W_DEPTH)
    ) u_w (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fire),
        .in_ready (w_room),
        .in_data  (beat_out),
        .out_valid(wbeat_valid),
        .out_ready(wbeat_ready),
        .out_data (wbeat),
        .count    (w_count)
    );
  end

  // A burst is offered only once all its beats are queued, so the write
  // channel never waits on the source.
  sm_fifo #(
      .WIDTH($bits(sm_dma_burst_t)),
      .DEPTH(4)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && burst_end),
      .in_ready (burst_room),
      .in_data  (burst_out),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    (burst_count)
  );

  // ACKNOWLEDGEMENTS
  // A unit's record is queued when the unit starts and its burst count when
  // it ends, so every response finds its unit even while the unit is still
  // being cut. Credits come back as responses are counted.
  logic                   record_valid;
  logic                   record_pop;
  record_t                record;
  logic                   count_valid;
  logic    [BURSTS_W-1:0] count;
  logic                   count_push;
  logic    [BURSTS_W-1:0] count_in;
  logic                   ack_valid;
  logic                   ack_error;
  logic                   ack_pop;
  logic    [BURSTS_W-1:0] acked_q;
  logic                   acked_error_q;
  logic                   record_complete;

  assign record_push = (state_q == LN_SETUP) && record_room;
  assign record_in   = '{failed: cur_q.skip, info: cur_q.info};
  assign count_push  = (fire && is_last) || (state_q == LN_SKIP && count_room);
  assign count_in    = (state_q == LN_SKIP) ? '0 : bursts_q + BURSTS_W'(burst_end);

  sm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(4)
  ) u_record (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_push),
      .in_ready (record_room),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record),
      .count    (record_count)
  );

  sm_fifo #(
      .WIDTH(BURSTS_W),
      .DEPTH(4)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (count_push),
      .in_ready (count_room),
      .in_data  (count_in),
      .out_valid(count_valid),
      .out_ready(record_pop),
      .out_data (count),
      .count    (count_count)
  );

  // Credits bound the responses in flight, so this queue never overflows.
  sm_fifo #(
      .WIDTH(1),
      .DEPTH(CREDITS)
  ) u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bresp_valid),
      .in_ready (ack_room),
      .in_data  (bresp_error),
      .out_valid(ack_valid),
      .out_ready(ack_pop),
      .out_data (ack_error),
      .count    (ack_count)
  );

  assign record_complete = record_valid && count_valid && (acked_q == count);
  assign ack_pop         = ack_valid && record_valid && !(count_valid && (acked_q == count));
  assign done_valid      = record_complete;
  assign done_info       = record.info;
  assign done_error      = record.failed || acked_error_q;
  assign record_pop      = record_complete && done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q     <= '0;
      acked_q       <= '0;
      acked_error_q <= 1'b0;
    end else begin
      if ((fire && burst_end) != ack_pop) begin
        credits_q <= ack_pop ? credits_q - 1'b1 : credits_q + 1'b1;
      end
      if (record_pop) begin
        acked_q       <= '0;
        acked_error_q <= 1'b0;
      end else if (ack_pop) begin
        acked_q       <= acked_q + 1'b1;
        acked_error_q <= acked_error_q || ack_error;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{unit_count, burst_count, record_count, count_count, ack_count, ack_room};  // occupancy comes from valid and ready
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = (state_q == LN_IDLE) && !head_valid && !record_valid && (credits_q == '0);

endmodule
