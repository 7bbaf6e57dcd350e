// Copies inside the buffer: slot-to-slot copies, source reference drops and destination cancels.
module sm_wbuf_copy
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic hold,  // a reservation is still on its way to the counts

    // REQUESTS FROM SM_VECTOR
    input  logic          req_valid,
    input  sm_slot_copy_t req,
    output logic          req_ready,

    // SOURCE READS, sharing the sm_dma read stream
    output logic                   rd_valid,
    output logic [     SLOT_W-1:0] rd_slot,
    input  logic                   rd_ready,
    input  logic                   data_valid,
    input  logic [DRAM_DATA_W-1:0] data,
    input  logic                   data_last,
    output logic                   data_ready,

    // DESTINATION WRITES
    output logic        wr_valid,
    output sm_dram_wr_t wr_beat,
    input  logic        wr_ready,

    // READER REFERENCE DROPS
    output logic              drop_valid,
    output logic [SLOT_W-1:0] drop_slot,
    input  logic              drop_ready,

    output logic busy
);

  localparam int COPY_DEPTH = 4;  // slot reads in flight
  localparam int COPY_CNT_W = $clog2(COPY_DEPTH + 1);
  localparam int DROP_DEPTH = 4;
  localparam int DROP_CNT_W = $clog2(DROP_DEPTH + 1);
  localparam int BEAT_W = 8;

  typedef struct packed {
    logic [SLOT_W-1:0] source;
    logic [SLOT_W-1:0] dest;
  } copy_t;

  // REQUEST INTAKE
  // Each kind has its own way out, and a request waits only for its own.
  logic copy_in_ready;
  logic drop_in_ready;
  logic cancel_busy_q;
  logic [SLOT_W-1:0] cancel_slot_q;
  logic take;
  logic take_drop;
  logic take_cancel;
  logic read_taken;
  logic copy_valid;

  always_comb begin
    case (req.kind)
      SCOPY_COPY:        req_ready = !hold && rd_ready && copy_in_ready;
      SCOPY_DROP_SOURCE: req_ready = drop_in_ready && !(data_valid && data_last && copy_valid);
      default:           req_ready = !hold && !cancel_busy_q;
    endcase
  end

  assign take        = req_valid && req_ready;
  assign take_drop   = take && (req.kind == SCOPY_DROP_SOURCE);
  assign take_cancel = take && (req.kind == SCOPY_CANCEL_DEST);
  assign rd_valid    = req_valid && (req.kind == SCOPY_COPY) && !hold && copy_in_ready;
  assign rd_slot     = req.source;
  assign read_taken  = rd_valid && rd_ready;

  // COPIES IN FLIGHT
  copy_t                  copy_in;
  copy_t                  copy_head;
  logic                   copy_pop;
  logic  [COPY_CNT_W-1:0] copy_count;
  logic  [    BEAT_W-1:0] beat_q;

  assign copy_in.source = req.source;
  assign copy_in.dest   = req.dest;

  sm_fifo #(
      .WIDTH($bits(copy_t)),
      .DEPTH(COPY_DEPTH)
  ) u_copies (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_taken),
      .in_ready (copy_in_ready),
      .in_data  (copy_in),
      .out_valid(copy_valid),
      .out_ready(copy_pop),
      .out_data (copy_head),
      .count    (copy_count)
  );

  // DESTINATION BEATS
  // The last beat of a copy also queues the drop of its source's reader
  // reference, so it waits for room there.
  logic data_take;
  logic cancel_pick;
  logic cancel_wait_q;

  // A cancel goes out while no copy beat waits. Once shown it stays on the
  // port until taken, even if copy data lands meanwhile, because a refused
  // write must hold its payload.
  assign cancel_pick = cancel_busy_q && (!data_valid || cancel_wait_q);
  assign wr_valid    = cancel_pick || (data_valid && copy_valid && (!data_last || drop_in_ready));
  assign data_ready  = !cancel_pick && copy_valid && wr_ready && (!data_last || drop_in_ready);
  assign data_take   = data_valid && data_ready;
  assign copy_pop    = data_take && data_last;

  always_comb begin
    wr_beat = '{slot: copy_head.dest, beat: beat_q, data: data, last: data_last, cancel: 1'b0};
    if (cancel_pick) begin
      wr_beat = '{slot: cancel_slot_q, beat: '0, data: '0, last: 1'b1, cancel: 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      cancel_busy_q <= 1'b0;
      cancel_wait_q <= 1'b0;
    end else begin
      if (data_take) begin
        beat_q <= data_last ? '0 : beat_q + 1'b1;
      end
      if (take_cancel) begin
        cancel_busy_q <= 1'b1;
      end else if (cancel_pick && wr_ready) begin
        cancel_busy_q <= 1'b0;
      end
      cancel_wait_q <= cancel_pick && !wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (take_cancel) begin
      cancel_slot_q <= req.dest;
    end
  end

  // SOURCE DROPS
  logic [    SLOT_W-1:0] drop_in_slot;
  logic [DROP_CNT_W-1:0] drop_count;

  assign drop_in_slot = copy_pop ? copy_head.source : req.source;

  sm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(DROP_DEPTH)
  ) u_drops (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_pop || take_drop),
      .in_ready (drop_in_ready),
      .in_data  (drop_in_slot),
      .out_valid(drop_valid),
      .out_ready(drop_ready),
      .out_data (drop_slot),
      .count    (drop_count)
  );

  assign busy = req_valid || (copy_count != '0) || cancel_busy_q || (drop_count != '0);

endmodule
