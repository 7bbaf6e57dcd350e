// Decoder stage four: corrected data out of the buffer, then the status.
module sm_bch_out
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
#(
    parameter  int DATA_SLOTS  = 4,
    parameter  int MASK_SLOTS  = 2,
    localparam int BUF_SLOT_W  = $clog2(DATA_SLOTS),
    localparam int BUF_ADDR_W  = BUF_SLOT_W + $clog2(DATA_BEATS),
    localparam int MASK_SLOT_W = (MASK_SLOTS > 1) ? $clog2(MASK_SLOTS) : 1,
    localparam int MASK_ADDR_W = MASK_SLOT_W + $clog2(DATA_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // verdict of the oldest codeword
    input  logic                          res_out_valid,
    output logic                          out_res_pop,
    input  sm_cw_meta_t                   res_out_meta,
    input  logic        [ BUF_SLOT_W-1:0] res_out_slot,
    input  logic        [MASK_SLOT_W-1:0] res_out_mask_slot,
    input  logic                          res_out_uncorrectable,
    input  logic        [            5:0] res_out_corrected,

    // buffer reads and slot returns
    output logic                   out_buf_rd_en,
    output logic [ BUF_ADDR_W-1:0] out_buf_rd_addr,
    input  logic [           63:0] buf_out_rd_data,
    output logic                   out_mask_rd_en,
    output logic [MASK_ADDR_W-1:0] out_mask_rd_addr,
    input  logic [           63:0] mask_out_rd_data,
    output logic                   out_syn_slot_release,
    output logic                   out_chien_mask_release,

    // decoded data
    output logic               out_dma_valid,
    output logic        [63:0] out_dma_data,
    output logic               out_dma_last,
    output sm_cw_meta_t        out_dma_meta,
    input  logic               dma_out_ready,

    // codeword status
    output logic          out_status_valid,
    output sm_cw_status_t out_status,
    input  logic          status_out_ready
);

  localparam int DATA_BEAT_W = $clog2(DATA_BEATS);
  localparam int STREAM_DEPTH = 4;  // covers the read latency at full rate
  localparam int STREAM_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam logic [DATA_BEAT_W-1:0] LAST_DATA_BEAT = DATA_BEAT_W'(DATA_BEATS - 1);

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_STREAM,
    OUT_DRAIN,
    OUT_STATUS
  } out_state_e;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } out_beat_t;

  out_state_e                         state_q;
  logic          [   DATA_BEAT_W-1:0] read_beat_q;
  logic                               inflight_q;
  logic                               inflight_last_q;
  logic                               issue;
  logic                               status_taken;

  out_beat_t                          stream_in;
  out_beat_t                          stream_out;
  logic                               stream_valid;
  logic                               stream_ready;
  out_beat_t                          dma_beat;
  logic                               status_slice_ready;
  sm_cw_status_t                      status_record;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               stream_in_ready;  // room is checked before each read
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [STREAM_COUNT_W-1:0] stream_count;

  // Reads go out only while the stream FIFO has room for every beat in flight.
  assign issue = (state_q == OUT_STREAM)
                 && ((STREAM_COUNT_W + 1)'(stream_count) + (STREAM_COUNT_W + 1)'(inflight_q)
                     < (STREAM_COUNT_W + 1)'(STREAM_DEPTH));
  assign status_taken = (state_q == OUT_STATUS) && status_slice_ready;

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= OUT_IDLE;
      read_beat_q <= '0;
    end else begin
      case (state_q)
        OUT_IDLE: begin
          if (res_out_valid) begin
            state_q     <= res_out_uncorrectable ? OUT_STATUS : OUT_STREAM;
            read_beat_q <= '0;
          end
        end
        OUT_STREAM: begin
          if (issue) begin
            read_beat_q <= read_beat_q + 1'b1;
            if (read_beat_q == LAST_DATA_BEAT) begin
              state_q <= OUT_DRAIN;
            end
          end
        end
        OUT_DRAIN: begin
          if (!inflight_q && (stream_count == '0) && !out_dma_valid) begin
            state_q <= OUT_STATUS;
          end
        end
        OUT_STATUS: begin
          if (status_slice_ready) begin
            state_q <= OUT_IDLE;
          end
        end
        default: state_q <= OUT_IDLE;
      endcase
    end
  end

  // BUFFER READS
  assign out_buf_rd_en    = issue;
  assign out_buf_rd_addr  = {res_out_slot, read_beat_q};
  assign out_mask_rd_en   = issue;
  assign out_mask_rd_addr = {res_out_mask_slot, read_beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q      <= issue;
      inflight_last_q <= issue && (read_beat_q == LAST_DATA_BEAT);
    end
  end

  // STREAM FIFO
  assign stream_in.data = buf_out_rd_data ^ mask_out_rd_data;
  assign stream_in.last = inflight_last_q;

  sm_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q),
      .in_ready (stream_in_ready),
      .in_data  (stream_in),
      .out_valid(stream_valid),
      .out_ready(stream_ready),
      .out_data (stream_out),
      .count    (stream_count)
  );

  // OUTPUT SLICES
  // Beats and the status leave the decoder from flops and not through the
  // read muxes of the FIFOs. The record stays at the head until its status
  // is sent, which is after the stream and its slice have drained, so its
  // meta covers every beat and the status never passes a beat.
  sm_skid #(
      .WIDTH($bits(out_beat_t) + $bits(sm_cw_meta_t))
  ) u_dma_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_valid),
      .in_ready (stream_ready),
      .in_data  ({stream_out, res_out_meta}),
      .out_valid(out_dma_valid),
      .out_ready(dma_out_ready),
      .out_data ({dma_beat, out_dma_meta})
  );

  assign out_dma_data                = dma_beat.data;
  assign out_dma_last                = dma_beat.last;

  // STATUS AND RELEASE
  assign status_record.meta          = res_out_meta;
  assign status_record.uncorrectable = res_out_uncorrectable;
  assign status_record.corrected     = res_out_corrected;

  sm_skid #(
      .WIDTH($bits(sm_cw_status_t))
  ) u_status_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_q == OUT_STATUS),
      .in_ready (status_slice_ready),
      .in_data  (status_record),
      .out_valid(out_status_valid),
      .out_ready(status_out_ready),
      .out_data (out_status)
  );

  assign out_res_pop            = status_taken;
  assign out_syn_slot_release   = status_taken;
  assign out_chien_mask_release = status_taken;

endmodule
