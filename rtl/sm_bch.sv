// BCH unit: channel arbitration, the decoders, the status merge and the encoders.
module sm_bch
  import sm_pkg::*;
(
    input logic clk,
    // The bound checker's disable conditions also read the reset, and lint
    // counts that as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // decode input, one stream per channel
    input logic [NUM_CHANNELS-1:0] chan_bch_dec_valid,
    input logic [NUM_CHANNELS-1:0][63:0] chan_bch_dec_data,
    input logic [NUM_CHANNELS-1:0] chan_bch_dec_last,
    input sm_cw_meta_t [NUM_CHANNELS-1:0] chan_bch_dec_meta,  // stable for the whole codeword
    output logic [NUM_CHANNELS-1:0] bch_chan_dec_ready,

    // decoded data, one stream per decoder
    output logic        [NUM_DECODERS-1:0]       bch_dma_valid,
    output logic        [NUM_DECODERS-1:0][63:0] bch_dma_data,
    output logic        [NUM_DECODERS-1:0]       bch_dma_last,
    output sm_cw_meta_t [NUM_DECODERS-1:0]       bch_dma_meta,
    input  logic        [NUM_DECODERS-1:0]       dma_bch_ready,

    // one status per codeword, merged over the decoders
    output logic          bch_recover_valid,
    output sm_cw_status_t bch_recover_status,
    input  logic          recover_bch_ready,

    // encode requests, one per channel
    input  logic        [NUM_CHANNELS-1:0] chan_bch_enc_valid,
    input  sm_enc_req_t [NUM_CHANNELS-1:0] chan_bch_enc_req,
    output logic        [NUM_CHANNELS-1:0] bch_chan_enc_ready,

    // write buffer reads for the encoders
    output logic        [NUM_ENCODERS-1:0]        bch_wbuf_rd_valid,
    output sm_enc_req_t [NUM_ENCODERS-1:0]        bch_wbuf_rd_req,
    input  logic        [NUM_ENCODERS-1:0]        wbuf_bch_rd_ready,
    input  logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_valid,
    input  logic        [NUM_ENCODERS-1:0][127:0] wbuf_bch_data,
    input  logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_last,
    output logic        [NUM_ENCODERS-1:0]        bch_wbuf_data_ready,

    // encoded codewords back to the channels
    output logic [NUM_CHANNELS-1:0]       bch_chan_enc_valid,
    output logic [NUM_CHANNELS-1:0][63:0] bch_chan_enc_data,
    output logic [NUM_CHANNELS-1:0]       bch_chan_enc_last,
    input  logic [NUM_CHANNELS-1:0]       chan_bch_enc_ready
);

  localparam int DEC_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;
  localparam int CHANNELS_PER_ENCODER = 8;

  // Codewords are framed by the beat count, so the last flags are only checked.
  logic unused_last;
  assign unused_last = ^{chan_bch_dec_last, wbuf_bch_data_last};

  // DECODER INPUT ARBITRATION
  // A free decoder takes the next channel with a full codeword and stays
  // locked to it until the codeword's last beat.
  logic [NUM_DECODERS-1:0]           dec_idle;
  logic [NUM_DECODERS-1:0]           dec_receiving;
  logic [NUM_DECODERS-1:0]           dec_ready;
  logic [NUM_DECODERS-1:0]           dec_start;
  logic [NUM_DECODERS-1:0][CH_W-1:0] lock_channel_q;
  logic [NUM_CHANNELS-1:0]           channel_locked;
  logic [NUM_CHANNELS-1:0]           channel_request;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHANNELS-1:0]           channel_grant;  // the index form is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        CH_W-1:0]           channel_grant_index;
  logic                              channel_grant_valid;
  logic                              free_valid;
  logic [       DEC_W-1:0]           free_index;
  logic                              take_channel;

  always_comb begin
    channel_locked     = '0;
    bch_chan_dec_ready = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      channel_locked[lock_channel_q[d]] |= dec_receiving[d];
      bch_chan_dec_ready[lock_channel_q[d]] |= dec_ready[d];
    end
  end

  assign channel_request = chan_bch_dec_valid & ~channel_locked;

  sm_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_dec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (channel_request),
      .advance    (take_channel),
      .grant      (channel_grant),
      .grant_index(channel_grant_index),
      .grant_valid(channel_grant_valid)
  );

  // lowest free decoder
  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (dec_idle[d]) begin
        free_valid = 1'b1;
        free_index = DEC_W'(d);
      end
    end
  end

  assign take_channel = channel_grant_valid && free_valid;

  always_comb begin
    dec_start = '0;
    dec_start[free_index] = take_channel;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_channel_q <= '0;
    end else if (take_channel) begin
      lock_channel_q[free_index] <= channel_grant_index;
    end
  end

  // DECODERS
  logic          [NUM_DECODERS-1:0] dec_status_valid;
  sm_cw_status_t [NUM_DECODERS-1:0] dec_status;
  logic          [NUM_DECODERS-1:0] status_dec_ready;

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_decoder
    sm_bch_dec u_dec (
        .clk              (clk),
        .rst_n            (rst_n),
        .arb_dec_start    (dec_start[d]),
        .dec_arb_idle     (dec_idle[d]),
        .dec_arb_receiving(dec_receiving[d]),
        .arb_dec_valid    (chan_bch_dec_valid[lock_channel_q[d]]),
        .arb_dec_data     (chan_bch_dec_data[lock_channel_q[d]]),
        .arb_dec_meta     (chan_bch_dec_meta[lock_channel_q[d]]),
        .dec_arb_ready    (dec_ready[d]),
        .dec_dma_valid    (bch_dma_valid[d]),
        .dec_dma_data     (bch_dma_data[d]),
        .dec_dma_last     (bch_dma_last[d]),
        .dec_dma_meta     (bch_dma_meta[d]),
        .dma_dec_ready    (dma_bch_ready[d]),
        .dec_status_valid (dec_status_valid[d]),
        .dec_status       (dec_status[d]),
        .status_dec_ready (status_dec_ready[d])
    );
  end

  // STATUS MERGE
  logic          [NUM_DECODERS-1:0] status_grant;
  logic          [       DEC_W-1:0] status_grant_index;
  logic                             status_grant_valid;
  logic                             status_load;
  logic                             status_valid_q;
  sm_cw_status_t                    status_q;
  sm_cw_status_t [  (1<<DEC_W)-1:0] status_slots;  // a power of two, so no index passes the end

  if (NUM_DECODERS > 1) begin : gen_status_arb
    sm_rr_arb #(
        .N(NUM_DECODERS)
    ) u_status_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (dec_status_valid),
        .advance    (status_load),
        .grant      (status_grant),
        .grant_index(status_grant_index),
        .grant_valid(status_grant_valid)
    );
  end else begin : gen_single_status
    assign status_grant       = dec_status_valid;
    assign status_grant_index = '0;
    assign status_grant_valid = dec_status_valid[0];
  end

  always_comb begin
    status_slots                   = '0;
    status_slots[NUM_DECODERS-1:0] = dec_status;
  end

  assign status_load      = status_grant_valid && (!status_valid_q || recover_bch_ready);
  assign status_dec_ready = status_load ? status_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= 1'b0;
    end else if (status_load) begin
      status_valid_q <= 1'b1;
    end else if (recover_bch_ready) begin
      status_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (status_load) begin
      status_q <= status_slots[status_grant_index];
    end
  end

  assign bch_recover_valid  = status_valid_q;
  assign bch_recover_status = status_q;

  // ENCODERS
  // Encoder e serves channels 8e to 8e + 7.
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : gen_encoder
    localparam int FIRST = e * CHANNELS_PER_ENCODER;
    localparam int PORTS = (NUM_CHANNELS - FIRST < CHANNELS_PER_ENCODER)
                           ? NUM_CHANNELS - FIRST : CHANNELS_PER_ENCODER;

    logic [63:0] enc_chan_data;
    logic        enc_chan_last;

    sm_bch_enc #(
        .NUM_PORTS(PORTS)
    ) u_enc (
        .clk                (clk),
        .rst_n              (rst_n),
        .chan_enc_valid     (chan_bch_enc_valid[FIRST+:PORTS]),
        .chan_enc_req       (chan_bch_enc_req[FIRST+:PORTS]),
        .enc_chan_ready     (bch_chan_enc_ready[FIRST+:PORTS]),
        .enc_wbuf_rd_valid  (bch_wbuf_rd_valid[e]),
        .enc_wbuf_rd_req    (bch_wbuf_rd_req[e]),
        .wbuf_enc_rd_ready  (wbuf_bch_rd_ready[e]),
        .wbuf_enc_data_valid(wbuf_bch_data_valid[e]),
        .wbuf_enc_data      (wbuf_bch_data[e]),
        .enc_wbuf_data_ready(bch_wbuf_data_ready[e]),
        .enc_chan_valid     (bch_chan_enc_valid[FIRST+:PORTS]),
        .enc_chan_data      (enc_chan_data),
        .enc_chan_last      (enc_chan_last),
        .chan_enc_ready     (chan_bch_enc_ready[FIRST+:PORTS])
    );

    for (genvar p = 0; p < PORTS; p++) begin : gen_port
      assign bch_chan_enc_data[FIRST+p] = enc_chan_data;
      assign bch_chan_enc_last[FIRST+p] = enc_chan_last;
    end
  end

endmodule
