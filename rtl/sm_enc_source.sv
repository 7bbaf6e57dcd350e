// Encoder data source: buffer reads pass to sm_wbuf, padding and record codewords are made here.
module sm_enc_source
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FROM THE ENCODER
    input  logic                rd_valid,
    input  sm_enc_req_t         rd_req,
    output logic                rd_ready,
    output logic                data_valid,
    output logic        [127:0] data,
    output logic                data_last,
    input  logic                data_ready,

    // TO THE WRITE BUFFER
    output logic                wbuf_rd_valid,
    output sm_enc_req_t         wbuf_rd_req,
    input  logic                wbuf_rd_ready,
    input  logic                wbuf_data_valid,
    input  logic        [127:0] wbuf_data,
    input  logic                wbuf_data_last,
    output logic                wbuf_data_ready,

    // RECORD IMAGE
    input logic [ RECORD_BITS-1:0] record_image,
    input logic [             7:0] record_generation,
    input logic [RECORD_UNITS-1:0] record_retired
);

  localparam int BEATS = CW_DATA_BYTES / 16;  // 64
  localparam int BEAT_W = $clog2(BEATS);
  localparam int ORDER_DEPTH = 4;
  localparam int IMAGE_BEATS = RECORD_BITS / 128;  // 8
  localparam logic [31:0] RECORD_MAGIC = 32'h4443_4552;  // "RECD", byte 128 first

  typedef struct packed {
    logic made;    // answered here
    logic record;  // the record image, else zeros
  } order_t;

  typedef struct packed {
    order_t      order;
    sm_enc_req_t req;
  } request_t;

  typedef struct packed {
    logic         last;
    logic [127:0] data;
  } beat_t;

  // Requests and answers each cross a skid buffer, so every output and both
  // returned readies come from flops. The ports on both sides belong to
  // other units, whose budgets leave no time for logic in between.

  // REQUESTS
  request_t request_in;
  request_t request_head;
  logic     request_valid;
  logic     request_ready;

  assign request_in.order.made   = (rd_req.source != ENC_SRC_BUFFER);
  assign request_in.order.record = (rd_req.source == ENC_SRC_RECORD);
  assign request_in.req          = rd_req;

  sm_skid #(
      .WIDTH($bits(request_t))
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid),
      .in_ready (rd_ready),
      .in_data  (request_in),
      .out_valid(request_valid),
      .out_ready(request_ready),
      .out_data (request_head)
  );

  // ANSWER ORDER
  // Answers leave in request order, so a made codeword waits for the buffer
  // reads ahead of it and holds back the ones behind it. A buffer read is
  // offered only while the order queue has room, and only its own push fills
  // that queue, so the offer holds until taken.
  logic                               order_in_ready;
  logic                               order_valid;
  order_t                             order_head;
  logic                               order_pop;
  logic                               order_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wbuf_rd_valid = request_valid && !request_head.order.made && order_in_ready;
  assign wbuf_rd_req   = request_head.req;
  assign request_ready = order_in_ready && (request_head.order.made || wbuf_rd_ready);
  assign order_push    = request_valid && request_ready;

  sm_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (request_head.order),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // DATA
  logic  [BEAT_W-1:0] beat_q;
  logic               beat_valid;
  logic               beat_ready;
  logic               beat_taken;
  beat_t              beat_in;
  beat_t              beat_out;
  logic  [     127:0] made_beat;

  always_comb begin
    made_beat = '0;
    if (order_head.record) begin
      if (beat_q < BEAT_W'(IMAGE_BEATS)) begin
        made_beat = record_image[128*beat_q[2:0]+:128];
      end else if (beat_q == BEAT_W'(IMAGE_BEATS)) begin
        made_beat = {record_retired[63:0], 24'd0, record_generation, RECORD_MAGIC};
      end else if (beat_q == BEAT_W'(IMAGE_BEATS + 1)) begin
        made_beat = {64'd0, record_retired[127:64]};
      end
    end
  end

  assign beat_valid      = order_valid && (order_head.made || wbuf_data_valid);
  assign beat_in.data    = order_head.made ? made_beat : wbuf_data;
  assign beat_in.last    = order_head.made ? (beat_q == BEAT_W'(BEATS - 1)) : wbuf_data_last;
  assign wbuf_data_ready = order_valid && !order_head.made && beat_ready;
  assign beat_taken      = beat_valid && beat_ready;
  assign order_pop       = beat_taken && (beat_q == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_taken) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  sm_skid #(
      .WIDTH($bits(beat_t))
  ) u_answer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_in),
      .out_valid(data_valid),
      .out_ready(data_ready),
      .out_data (beat_out)
  );

  assign data      = beat_out.data;
  assign data_last = beat_out.last;

endmodule
