// Buffer reads: a slot out of DRAM to the host, then the slot reference is dropped.
module sm_dma_bufrd
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          vector_dma_bufrd_valid,
    input  sm_bufrd_req_t vector_dma_bufrd,
    output logic          dma_vector_bufrd_ready,

    input logic [NUM_TAGS-1:0] prp_ready,
    input logic [NUM_TAGS-1:0] prp_failed,

    // LANE
    output logic         unit_valid,
    input  logic         unit_ready,
    output sm_dma_unit_t unit,
    input  logic         done_valid,
    output logic         done_ready,
    input  sm_dma_info_t done_info,
    input  logic         done_error,

    // DRAM READ AND REFERENCE DROP
    output logic                         dma_wbuf_rd_valid,
    output sm_dram_rd_req_t              dma_wbuf_rd,
    input  logic                         wbuf_dma_rd_ready,
    output logic                         dma_wbuf_drop_valid,
    output logic            [SLOT_W-1:0] dma_wbuf_drop_slot,
    input  logic                         wbuf_dma_drop_ready,

    output logic          report_valid,
    input  logic          report_ready,
    output sm_xfer_done_t report,

    output logic idle
);

  typedef enum logic [1:0] {
    BR_HEAD,
    BR_UNIT,
    BR_READ
  } bufrd_state_e;

  logic                live_q;
  bufrd_state_e        state_q;
  logic                head_valid;
  logic                head_pop;
  sm_bufrd_req_t       head;
  logic          [1:0] request_count;
  logic                request_room;
  logic                drop_room;
  logic                report_room;
  logic          [1:0] report_count;
  sm_xfer_done_t       report_in;

  sm_fifo #(
      .WIDTH($bits(sm_bufrd_req_t)),
      .DEPTH(2)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_dma_bufrd_valid && live_q),
      .in_ready (request_room),
      .in_data  (vector_dma_bufrd),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (request_count)
  );

  assign dma_vector_bufrd_ready = live_q && request_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      state_q <= BR_HEAD;
    end else begin
      live_q <= 1'b1;
      case (state_q)
        BR_HEAD: if (head_valid && prp_ready[head.tag]) state_q <= BR_UNIT;
        BR_UNIT: if (unit_ready) state_q <= unit.skip ? BR_HEAD : BR_READ;
        default: if (wbuf_dma_rd_ready) state_q <= BR_HEAD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BR_HEAD) begin
      unit.skip       <= prp_failed[head.tag];
      unit.tag        <= head.tag;
      unit.offset     <= {1'b0, head.entry, 12'h000};
      unit.beats      <= UNIT_BEATS_W'(SECTOR_BYTES / (HOST_DATA_W / 8));
      unit.info.tag   <= head.tag;
      unit.info.entry <= head.entry;
      unit.info.slot  <= head.slot;
    end
  end

  assign unit_valid = (state_q == BR_UNIT);
  assign head_pop          = (state_q == BR_UNIT && unit_ready && unit.skip)
                          || (state_q == BR_READ && wbuf_dma_rd_ready);
  assign dma_wbuf_rd_valid = (state_q == BR_READ);
  // The unit register holds the head from BR_HEAD on, so the port reads
  // flops and not the request FIFO's pointer mux.
  assign dma_wbuf_rd = '{slot: unit.info.slot, ctx: 16'({unit.info.tag, unit.info.entry})};

  // COMPLETION
  assign done_ready = drop_room && report_room;
  assign report_in = '{
          tag: done_info.tag,
          entry: done_info.entry,
          unit_count: 3'd4,
          error: done_error
      };

  // A slice, not a FIFO, so the port is driven from flops.
  sm_skid #(
      .WIDTH(SLOT_W)
  ) u_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid && done_ready),
      .in_ready (drop_room),
      .in_data  (done_info.slot),
      .out_valid(dma_wbuf_drop_valid),
      .out_ready(wbuf_dma_drop_ready),
      .out_data (dma_wbuf_drop_slot)
  );

  sm_fifo #(
      .WIDTH($bits(sm_xfer_done_t)),
      .DEPTH(2)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid && done_ready),
      .in_ready (report_room),
      .in_data  (report_in),
      .out_valid(report_valid),
      .out_ready(report_ready),
      .out_data (report),
      .count    (report_count)
  );

  assign idle = (state_q == BR_HEAD) && !head_valid && !dma_wbuf_drop_valid && !report_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{request_count, report_count};  // occupancy comes from valid and ready
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
