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
  localparam int BEAT_W = $clog2(CW_BEATS64);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(CW_BEATS64 - 1);
  localparam int DEC_IN_W = 64 + $bits(sm_cw_meta_t);
  localparam int DEC_OUT_W = 64 + 1 + $bits(sm_cw_meta_t);
  localparam int CW_STATUS_W = $bits(sm_cw_status_t);
  localparam int REQ_W = $bits(sm_enc_req_t);

  // Codewords are framed by the beat count, so the last flags are only checked.
  logic unused_last;
  assign unused_last = ^{chan_bch_dec_last, wbuf_bch_data_last};

  // The decoders and the encoder are laid out as macros. Every signal into
  // them leaves a shell register and every signal out of them ends in one,
  // so no path crosses a macro pin and a second pin or port in one cycle.

  // UNIT RESET
  // The release of rst_n reaches the macros one cycle after the shell, from
  // a register, so its recovery check is timed like a data path.
  logic unit_rst_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_rst_n_q <= 1'b0;
    end else begin
      unit_rst_n_q <= 1'b1;
    end
  end

  // DECODER INPUT ARBITRATION
  // A free decoder takes the next channel with a full codeword. The channel
  // stays locked to it until the codeword's last beat is in the decoder's
  // input slice.
  logic [NUM_DECODERS-1:0]               dec_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_DECODERS-1:0]               dec_receiving;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_DECODERS-1:0]               dec_ready;
  logic [NUM_DECODERS-1:0]               dec_idle_q;
  logic [NUM_DECODERS-1:0]               dec_start;
  logic [NUM_DECODERS-1:0]               dec_start_q;
  logic [NUM_DECODERS-1:0]               dec_free;
  logic [NUM_DECODERS-1:0]               lock_held_q;
  logic [NUM_DECODERS-1:0][  BEAT_W-1:0] lock_beat_q;
  logic [NUM_DECODERS-1:0][    CH_W-1:0] lock_channel_q;
  logic [NUM_CHANNELS-1:0]               channel_locked;
  logic [NUM_CHANNELS-1:0]               channel_request;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHANNELS-1:0]               channel_grant;  // the index form is used
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        CH_W-1:0]               channel_grant_index;
  logic                                  channel_grant_valid;
  logic                                  free_valid;
  logic [       DEC_W-1:0]               free_index;
  logic                                  take_channel;

  // decoder input slices
  logic [NUM_DECODERS-1:0]               feed_valid;
  logic [NUM_DECODERS-1:0]               feed_ready;
  logic [NUM_DECODERS-1:0]               feed_take;
  logic [NUM_DECODERS-1:0][DEC_IN_W-1:0] feed_data;
  logic [NUM_DECODERS-1:0]               slice_dec_valid;
  logic [NUM_DECODERS-1:0][DEC_IN_W-1:0] slice_dec_data;

  // channel input slices
  logic [NUM_CHANNELS-1:0]               chan_valid;
  logic [NUM_CHANNELS-1:0]               chan_ready;
  logic [NUM_CHANNELS-1:0][DEC_IN_W-1:0] chan_data;

  // CHANNEL INPUT SLICES
  // Each channel's stream enters a slice of its own, so the channel's ready
  // is a flop and the arbitration and channel select start from registers.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    sm_skid #(
        .WIDTH(DEC_IN_W)
    ) u_chan_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (chan_bch_dec_valid[c]),
        .in_ready (bch_chan_dec_ready[c]),
        .in_data  ({chan_bch_dec_data[c], chan_bch_dec_meta[c]}),
        .out_valid(chan_valid[c]),
        .out_ready(chan_ready[c]),
        .out_data (chan_data[c])
    );
  end

  // The idle flag arrives a cycle late, so a decoder that was just started
  // counts as busy from its lock until its own flag drops.
  assign dec_free = dec_idle_q & ~lock_held_q;

  always_comb begin
    channel_locked = '0;
    chan_ready     = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      channel_locked[lock_channel_q[d]] |= lock_held_q[d];
      chan_ready[lock_channel_q[d]] |= lock_held_q[d] && feed_ready[d];
    end
  end

  assign channel_request = chan_valid & ~channel_locked;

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
      if (dec_free[d]) begin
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
      dec_idle_q  <= '0;
      dec_start_q <= '0;
    end else begin
      dec_idle_q  <= dec_idle;
      dec_start_q <= dec_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_channel_q <= '0;
    end else if (take_channel) begin
      lock_channel_q[free_index] <= channel_grant_index;
    end
  end

  // CHANNEL LOCKS
  // The lock is set with the start and counts the codeword's beats into the
  // slice. The first beat reaches the decoder a cycle after its start.
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_lock
    assign feed_valid[d] = lock_held_q[d] && chan_valid[lock_channel_q[d]];
    assign feed_data[d]  = chan_data[lock_channel_q[d]];
    assign feed_take[d]  = feed_valid[d] && feed_ready[d];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_held_q[d] <= 1'b0;
        lock_beat_q[d] <= '0;
      end else if (dec_start[d]) begin
        lock_held_q[d] <= 1'b1;
        lock_beat_q[d] <= '0;
      end else if (feed_take[d]) begin
        if (lock_beat_q[d] == LAST_BEAT) begin
          lock_held_q[d] <= 1'b0;
          lock_beat_q[d] <= '0;
        end else begin
          lock_beat_q[d] <= lock_beat_q[d] + 1'b1;
        end
      end
    end
  end

  // DECODERS
  logic          [NUM_DECODERS-1:0]                  dec_dma_valid;
  logic          [NUM_DECODERS-1:0][  DEC_OUT_W-1:0] dec_dma_data;
  logic          [NUM_DECODERS-1:0]                  dma_dec_ready;
  logic          [NUM_DECODERS-1:0][  DEC_OUT_W-1:0] slice_dma_data;
  logic          [NUM_DECODERS-1:0]                  dec_status_valid;
  sm_cw_status_t [NUM_DECODERS-1:0]                  dec_status;
  logic          [NUM_DECODERS-1:0]                  status_dec_ready;
  logic          [NUM_DECODERS-1:0]                  slice_status_valid;
  logic          [NUM_DECODERS-1:0][CW_STATUS_W-1:0] slice_status;
  logic          [NUM_DECODERS-1:0]                  slice_status_ready;

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_decoder
    sm_skid #(
        .WIDTH(DEC_IN_W)
    ) u_in_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (feed_valid[d]),
        .in_ready (feed_ready[d]),
        .in_data  (feed_data[d]),
        .out_valid(slice_dec_valid[d]),
        .out_ready(dec_ready[d]),
        .out_data (slice_dec_data[d])
    );

    sm_bch_dec u_dec (
        .clk              (clk),
        .rst_n            (unit_rst_n_q),
        .arb_dec_start    (dec_start_q[d]),
        .dec_arb_idle     (dec_idle[d]),
        .dec_arb_receiving(dec_receiving[d]),
        .arb_dec_valid    (slice_dec_valid[d]),
        .arb_dec_data     (slice_dec_data[d][DEC_IN_W-1-:64]),
        .arb_dec_meta     (slice_dec_data[d][$bits(sm_cw_meta_t)-1:0]),
        .dec_arb_ready    (dec_ready[d]),
        .dec_dma_valid    (dec_dma_valid[d]),
        .dec_dma_data     (dec_dma_data[d][DEC_OUT_W-1-:64]),
        .dec_dma_last     (dec_dma_data[d][$bits(sm_cw_meta_t)]),
        .dec_dma_meta     (dec_dma_data[d][$bits(sm_cw_meta_t)-1:0]),
        .dma_dec_ready    (dma_dec_ready[d]),
        .dec_status_valid (dec_status_valid[d]),
        .dec_status       (dec_status[d]),
        .status_dec_ready (status_dec_ready[d])
    );

    sm_skid #(
        .WIDTH(DEC_OUT_W)
    ) u_dma_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dec_dma_valid[d]),
        .in_ready (dma_dec_ready[d]),
        .in_data  (dec_dma_data[d]),
        .out_valid(bch_dma_valid[d]),
        .out_ready(dma_bch_ready[d]),
        .out_data (slice_dma_data[d])
    );

    assign bch_dma_data[d] = slice_dma_data[d][DEC_OUT_W-1-:64];
    assign bch_dma_last[d] = slice_dma_data[d][$bits(sm_cw_meta_t)];
    assign bch_dma_meta[d] = slice_dma_data[d][$bits(sm_cw_meta_t)-1:0];

    sm_skid #(
        .WIDTH(CW_STATUS_W)
    ) u_status_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dec_status_valid[d]),
        .in_ready (status_dec_ready[d]),
        .in_data  (dec_status[d]),
        .out_valid(slice_status_valid[d]),
        .out_ready(slice_status_ready[d]),
        .out_data (slice_status[d])
    );
  end

  // STATUS MERGE
  logic          [NUM_DECODERS-1:0] status_grant;
  logic          [       DEC_W-1:0] status_grant_index;
  logic                             status_grant_valid;
  logic                             status_load;
  logic                             recover_slice_ready;
  logic          [ CW_STATUS_W-1:0] recover_slice_data;
  sm_cw_status_t [  (1<<DEC_W)-1:0] status_slots;  // a power of two, so no index passes the end

  if (NUM_DECODERS > 1) begin : gen_status_arb
    sm_rr_arb #(
        .N(NUM_DECODERS)
    ) u_status_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (slice_status_valid),
        .advance    (status_load),
        .grant      (status_grant),
        .grant_index(status_grant_index),
        .grant_valid(status_grant_valid)
    );
  end else begin : gen_single_status
    assign status_grant       = slice_status_valid;
    assign status_grant_index = '0;
    assign status_grant_valid = slice_status_valid[0];
  end

  always_comb begin
    status_slots = '0;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      status_slots[d] = slice_status[d];
    end
  end

  // The merged status leaves through a slice, so recover_bch_ready reaches
  // only that slice and not the merge.
  assign status_load        = status_grant_valid && recover_slice_ready;
  assign slice_status_ready = status_load ? status_grant : '0;

  sm_skid #(
      .WIDTH(CW_STATUS_W)
  ) u_recover_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_grant_valid),
      .in_ready (recover_slice_ready),
      .in_data  (status_slots[status_grant_index]),
      .out_valid(bch_recover_valid),
      .out_ready(recover_bch_ready),
      .out_data (recover_slice_data)
  );

  assign bch_recover_status = recover_slice_data;

  // ENCODERS
  // Encoder e serves channels 8e to 8e + 7.
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : gen_encoder
    localparam int FIRST = e * CHANNELS_PER_ENCODER;
    localparam int PORTS = (NUM_CHANNELS - FIRST < CHANNELS_PER_ENCODER)
                           ? NUM_CHANNELS - FIRST : CHANNELS_PER_ENCODER;

    logic        [PORTS-1:0]            slice_req_valid;
    logic        [PORTS-1:0][REQ_W-1:0] slice_req;
    logic        [PORTS-1:0]            enc_req_ready;
    logic                               enc_rd_valid;
    sm_enc_req_t                        enc_rd_req;
    logic                               rd_enc_ready;
    logic        [REQ_W-1:0]            slice_rd_req;
    logic                               slice_data_valid;
    logic        [    127:0]            slice_data;
    logic                               enc_data_ready;
    logic        [PORTS-1:0]            enc_chan_valid;
    logic        [     63:0]            enc_chan_data;
    logic                               enc_chan_last;
    logic        [PORTS-1:0]            out_enc_ready;

    // encode requests, one slice a channel
    for (genvar p = 0; p < PORTS; p++) begin : gen_req
      sm_skid #(
          .WIDTH(REQ_W)
      ) u_req_slice (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (chan_bch_enc_valid[FIRST+p]),
          .in_ready (bch_chan_enc_ready[FIRST+p]),
          .in_data  (chan_bch_enc_req[FIRST+p]),
          .out_valid(slice_req_valid[p]),
          .out_ready(enc_req_ready[p]),
          .out_data (slice_req[p])
      );
    end

    sm_bch_enc #(
        .NUM_PORTS(PORTS)
    ) u_enc (
        .clk                (clk),
        .rst_n              (unit_rst_n_q),
        .chan_enc_valid     (slice_req_valid),
        .chan_enc_req       (slice_req),
        .enc_chan_ready     (enc_req_ready),
        .enc_wbuf_rd_valid  (enc_rd_valid),
        .enc_wbuf_rd_req    (enc_rd_req),
        .wbuf_enc_rd_ready  (rd_enc_ready),
        .wbuf_enc_data_valid(slice_data_valid),
        .wbuf_enc_data      (slice_data),
        .enc_wbuf_data_ready(enc_data_ready),
        .enc_chan_valid     (enc_chan_valid),
        .enc_chan_data      (enc_chan_data),
        .enc_chan_last      (enc_chan_last),
        .chan_enc_ready     (out_enc_ready)
    );

    // write buffer reads and data
    sm_skid #(
        .WIDTH(REQ_W)
    ) u_rd_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (enc_rd_valid),
        .in_ready (rd_enc_ready),
        .in_data  (enc_rd_req),
        .out_valid(bch_wbuf_rd_valid[e]),
        .out_ready(wbuf_bch_rd_ready[e]),
        .out_data (slice_rd_req)
    );

    assign bch_wbuf_rd_req[e] = slice_rd_req;

    sm_skid #(
        .WIDTH(128)
    ) u_data_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (wbuf_bch_data_valid[e]),
        .in_ready (bch_wbuf_data_ready[e]),
        .in_data  (wbuf_bch_data[e]),
        .out_valid(slice_data_valid),
        .out_ready(enc_data_ready),
        .out_data (slice_data)
    );

    // encoded beats, one slice a channel
    // Each port gets a slice of its own, so that its register can be placed
    // near that port's pins. A single slice drove all ports from one
    // register, across the whole die.
    for (genvar p = 0; p < PORTS; p++) begin : gen_port
      logic [64:0] slice_out;

      sm_skid #(
          .WIDTH(64 + 1)
      ) u_out_slice (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (enc_chan_valid[p]),
          .in_ready (out_enc_ready[p]),
          .in_data  ({enc_chan_data, enc_chan_last}),
          .out_valid(bch_chan_enc_valid[FIRST+p]),
          .out_ready(chan_bch_enc_ready[FIRST+p]),
          .out_data (slice_out)
      );

      assign bch_chan_enc_data[FIRST+p] = slice_out[64:1];
      assign bch_chan_enc_last[FIRST+p] = slice_out[0];
    end
  end

endmodule
