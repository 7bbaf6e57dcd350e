// Harness of the sm_bch unit test: clock, codeword sources, sinks and random stalls.
module sm_bch_tb
  import sm_pkg::*;
#(
    parameter int SOURCE_SLOTS = 2,  // codewords a channel holds ready
    parameter int SINK_SLOTS   = 8,  // decoded codewords a decoder can park
    parameter int STATUS_SLOTS = 32
);
  timeunit 1ns; timeprecision 1ps;

  // The testbench reads and writes the slots and counters below between
  // clock edges. A counter is written by one side only.
  localparam int CW_BITS = CW_BEATS64 * 64;
  localparam int DATA_BEATS = CW_DATA_BYTES / 8;
  localparam int DATA_BITS = DATA_BEATS * 64;
  localparam int META_W = $bits(sm_cw_meta_t);
  localparam int STATUS_BITS = $bits(sm_cw_status_t);

  // CLOCK AND CONTROL
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle_count = 0;
  logic   source_flush = 1'b0;
  int     dma_ready_percent = 100;
  int     recover_ready_percent = 100;
  int     gap_max = 0;

  always #0.87 clk = ~clk;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // DUT PORTS
  logic          [NUM_CHANNELS-1:0]        chan_bch_dec_valid;
  logic          [NUM_CHANNELS-1:0][ 63:0] chan_bch_dec_data;
  logic          [NUM_CHANNELS-1:0]        chan_bch_dec_last;
  sm_cw_meta_t   [NUM_CHANNELS-1:0]        chan_bch_dec_meta;
  logic          [NUM_CHANNELS-1:0]        bch_chan_dec_ready;
  logic          [NUM_DECODERS-1:0]        bch_dma_valid;
  logic          [NUM_DECODERS-1:0][ 63:0] bch_dma_data;
  logic          [NUM_DECODERS-1:0]        bch_dma_last;
  sm_cw_meta_t   [NUM_DECODERS-1:0]        bch_dma_meta;
  logic          [NUM_DECODERS-1:0]        dma_bch_ready;
  logic                                    bch_recover_valid;
  sm_cw_status_t                           bch_recover_status;
  logic                                    recover_bch_ready;

  // The encoder side is driven by the testbench directly.
  logic          [NUM_CHANNELS-1:0]        chan_bch_enc_valid;
  sm_enc_req_t   [NUM_CHANNELS-1:0]        chan_bch_enc_req;
  logic          [NUM_CHANNELS-1:0]        bch_chan_enc_ready;
  logic          [NUM_ENCODERS-1:0]        bch_wbuf_rd_valid;
  sm_enc_req_t   [NUM_ENCODERS-1:0]        bch_wbuf_rd_req;
  logic          [NUM_ENCODERS-1:0]        wbuf_bch_rd_ready;
  logic          [NUM_ENCODERS-1:0]        wbuf_bch_data_valid;
  logic          [NUM_ENCODERS-1:0][127:0] wbuf_bch_data;
  logic          [NUM_ENCODERS-1:0]        wbuf_bch_data_last;
  logic          [NUM_ENCODERS-1:0]        bch_wbuf_data_ready;
  logic          [NUM_CHANNELS-1:0]        bch_chan_enc_valid;
  logic          [NUM_CHANNELS-1:0][ 63:0] bch_chan_enc_data;
  logic          [NUM_CHANNELS-1:0]        bch_chan_enc_last;
  logic          [NUM_CHANNELS-1:0]        chan_bch_enc_ready;

  sm_bch dut (.*);

  // CODEWORD SOURCES
  logic [NUM_CHANNELS-1:0] source_gap;
  logic [     CW_BITS-1:0] source_data    [NUM_CHANNELS*SOURCE_SLOTS];  // beat b at [64b+63:64b]
  logic [      META_W-1:0] source_meta    [NUM_CHANNELS*SOURCE_SLOTS];
  int                      source_produced[             NUM_CHANNELS];  // written by the testbench
  int                      source_consumed[             NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_source
    logic sending;
    int   beat;
    int   gap;
    int   slot;

    initial begin
      source_produced[c] = 0;
      source_consumed[c] = 0;
      sending = 1'b0;
      beat = 0;
      gap = 0;
    end

    assign slot = c * SOURCE_SLOTS + (source_consumed[c] % SOURCE_SLOTS);

    always @(posedge clk) begin
      if (source_flush) begin
        sending <= 1'b0;
        beat <= 0;
        gap <= 0;
        source_consumed[c] <= source_produced[c];
      end else if (sending) begin
        if (bch_chan_dec_ready[c]) begin
          if (beat == CW_BEATS64 - 1) begin
            sending <= 1'b0;
            beat <= 0;
            gap <= (gap_max > 0) ? $urandom_range(gap_max) : 0;
            source_consumed[c] <= source_consumed[c] + 1;
          end else begin
            beat <= beat + 1;
          end
        end
      end else if (gap != 0) begin
        gap <= gap - 1;
      end else if (source_produced[c] != source_consumed[c]) begin
        sending <= 1'b1;
        beat <= 0;
      end
    end

    assign source_gap[c]         = !sending && (gap != 0);
    assign chan_bch_dec_valid[c] = sending;
    assign chan_bch_dec_data[c]  = source_data[slot][64*beat+:64];
    assign chan_bch_dec_last[c]  = sending && (beat == CW_BEATS64 - 1);
    assign chan_bch_dec_meta[c]  = source_meta[slot];
  end

  // STALL COUNTERS
  // Cycles in which a handshake waited, read by the testbench for its cover
  // points. They count from time zero and are never reset.
  longint source_stall_cycles = 0;
  longint gap_cycles = 0;
  longint dma_stall_cycles[NUM_DECODERS];
  longint recover_stall_cycles = 0;

  initial begin
    for (int d = 0; d < NUM_DECODERS; d++) dma_stall_cycles[d] = 0;
  end

  always @(posedge clk) begin
    if ((chan_bch_dec_valid & ~bch_chan_dec_ready) != '0)
      source_stall_cycles <= source_stall_cycles + 1;
    if (source_gap != '0) gap_cycles <= gap_cycles + 1;
    if (bch_recover_valid && !recover_bch_ready) recover_stall_cycles <= recover_stall_cycles + 1;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      if (bch_dma_valid[d] && !dma_bch_ready[d]) dma_stall_cycles[d] <= dma_stall_cycles[d] + 1;
    end
  end

  // DECODED DATA SINKS
  logic   [DATA_BITS-1:0] sink_data    [NUM_DECODERS*SINK_SLOTS];
  logic   [   META_W-1:0] sink_meta    [NUM_DECODERS*SINK_SLOTS];
  longint                 sink_cycle   [NUM_DECODERS*SINK_SLOTS];  // cycle of the first beat
  int                     sink_beats   [NUM_DECODERS*SINK_SLOTS];
  int                     sink_produced[           NUM_DECODERS];
  int                     sink_consumed[           NUM_DECODERS];  // written by the testbench

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_sink
    logic   [DATA_BITS-1:0] collect;
    int                     beat;
    longint                 first_cycle;
    logic                   stall;
    int                     slot;

    initial begin
      sink_produced[d] = 0;
      sink_consumed[d] = 0;
      beat = 0;
      stall = 1'b0;
    end

    assign slot = d * SINK_SLOTS + (sink_produced[d] % SINK_SLOTS);
    assign dma_bch_ready[d] = !stall && (sink_produced[d] - sink_consumed[d] < SINK_SLOTS);

    always @(posedge clk) begin
      stall <= ($urandom_range(99) >= dma_ready_percent);
      if (!rst_n) begin
        beat <= 0;
      end else if (bch_dma_valid[d] && dma_bch_ready[d]) begin
        if (beat == 0) begin
          first_cycle <= cycle_count;
        end
        collect[64*(beat%DATA_BEATS)+:64] <= bch_dma_data[d];
        if (bch_dma_last[d] || (beat == DATA_BEATS - 1)) begin
          sink_data[slot] <= {bch_dma_data[d], collect[DATA_BITS-65:0]};
          sink_meta[slot] <= bch_dma_meta[d];
          sink_cycle[slot] <= (beat == 0) ? cycle_count : first_cycle;
          sink_beats[slot] <= beat + 1;
          sink_produced[d] <= sink_produced[d] + 1;
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  // STATUS SINK
  logic [STATUS_BITS-1:0] status_ring                                      [STATUS_SLOTS];
  int                     status_produced = 0;
  int                     status_consumed = 0;  // written by the testbench
  logic                   status_stall = 1'b0;

  assign recover_bch_ready = !status_stall && (status_produced - status_consumed < STATUS_SLOTS);

  always @(posedge clk) begin
    status_stall <= ($urandom_range(99) >= recover_ready_percent);
    if (bch_recover_valid && recover_bch_ready) begin
      status_ring[status_produced%STATUS_SLOTS] <= bch_recover_status;
      status_produced <= status_produced + 1;
    end
  end

endmodule
