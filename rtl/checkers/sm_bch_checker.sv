// Handshake and framing checks on the ports of sm_bch.
module sm_bch_checker
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [NUM_CHANNELS-1:0]       chan_bch_dec_valid,
    input logic        [NUM_CHANNELS-1:0][63:0] chan_bch_dec_data,
    input logic        [NUM_CHANNELS-1:0]       chan_bch_dec_last,
    input sm_cw_meta_t [NUM_CHANNELS-1:0]       chan_bch_dec_meta,
    input logic        [NUM_CHANNELS-1:0]       bch_chan_dec_ready,

    input logic        [NUM_DECODERS-1:0]       bch_dma_valid,
    input logic        [NUM_DECODERS-1:0][63:0] bch_dma_data,
    input logic        [NUM_DECODERS-1:0]       bch_dma_last,
    input sm_cw_meta_t [NUM_DECODERS-1:0]       bch_dma_meta,
    input logic        [NUM_DECODERS-1:0]       dma_bch_ready,

    input logic          bch_recover_valid,
    input sm_cw_status_t bch_recover_status,
    input logic          recover_bch_ready,

    input logic        [NUM_CHANNELS-1:0] chan_bch_enc_valid,
    input sm_enc_req_t [NUM_CHANNELS-1:0] chan_bch_enc_req,
    input logic        [NUM_CHANNELS-1:0] bch_chan_enc_ready,

    input logic        [NUM_ENCODERS-1:0]        bch_wbuf_rd_valid,
    input sm_enc_req_t [NUM_ENCODERS-1:0]        bch_wbuf_rd_req,
    input logic        [NUM_ENCODERS-1:0]        wbuf_bch_rd_ready,
    input logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_valid,
    input logic        [NUM_ENCODERS-1:0][127:0] wbuf_bch_data,
    input logic        [NUM_ENCODERS-1:0]        wbuf_bch_data_last,
    input logic        [NUM_ENCODERS-1:0]        bch_wbuf_data_ready,

    input logic [NUM_CHANNELS-1:0]       bch_chan_enc_valid,
    input logic [NUM_CHANNELS-1:0][63:0] bch_chan_enc_data,
    input logic [NUM_CHANNELS-1:0]       bch_chan_enc_last,
    input logic [NUM_CHANNELS-1:0]       chan_bch_enc_ready,

    // decoder locks and intake
    input logic [NUM_DECODERS-1:0]           lock_held_q,
    input logic [NUM_DECODERS-1:0][CH_W-1:0] lock_channel_q,
    input logic [NUM_DECODERS-1:0]           dec_start_q,
    input logic [NUM_DECODERS-1:0]           dec_idle,
    input logic [NUM_DECODERS-1:0]           dec_receiving,
    input logic [NUM_DECODERS-1:0]           slice_dec_valid
);

  localparam int CW_BEATS = CW_BEATS64;
  localparam int DATA_BEATS = CW_DATA_BYTES / 8;
  localparam int DRAM_BEATS = CW_DATA_BYTES / 16;
  localparam int BEAT_W = $clog2(CW_BEATS);
  localparam int STATUS_BITS = $bits(sm_cw_status_t);

  // RECOVER STATUS
  sm_hs_checker #(
      .WIDTH(STATUS_BITS),
      .NAME ("bch_recover")
  ) u_recover_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bch_recover_valid),
      .ready  (recover_bch_ready),
      .payload(bch_recover_status)
  );

  assert property (@(posedge clk) disable iff (!rst_n)
                   bch_recover_valid |-> (bch_recover_status.uncorrectable
                                          ? (bch_recover_status.corrected == '0)
                                          : (bch_recover_status.corrected <= 6'd40)))
  else $error("bch_recover: corrected count %0d out of range", bch_recover_status.corrected);

  // DECODER LOCKS
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_lock
    for (genvar other = d + 1; other < NUM_DECODERS; other++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
                       (lock_held_q[d] && lock_held_q[other])
                       |-> (lock_channel_q[d] != lock_channel_q[other]))
      else $error("decoders %0d and %0d locked to channel %0d", d, other, lock_channel_q[d]);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     lock_held_q[d] |-> (int'(lock_channel_q[d]) < NUM_CHANNELS))
    else $error("decoder %0d locked to channel %0d", d, lock_channel_q[d]);

    // The shell starts a decoder on an idle flag a cycle old, so these
    // check that its lock covers the lag.
    assert property (@(posedge clk) disable iff (!rst_n) dec_start_q[d] |-> dec_idle[d])
    else $error("decoder %0d started while not idle", d);

    assert property (@(posedge clk) disable iff (!rst_n) slice_dec_valid[d] |-> dec_receiving[d])
    else $error("decoder %0d offered a beat outside a codeword", d);
  end

  // DECODER INTERNALS
  // Verdicts and output beats are pushed without a ready, on the strength of
  // the mask slots and the read credits.
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_internal
    assert property (@(posedge clk) disable iff (!rst_n)
                     gen_decoder[d].u_dec.chien_res_valid |-> gen_decoder[d].u_dec.res_chien_ready)
    else $error("decoder %0d: verdict FIFO full", d);

    assert property (@(posedge clk) disable iff (!rst_n)
                     gen_decoder[d].u_dec.u_out.inflight_q |-> gen_decoder[d].u_dec.u_out.stream_in_ready)
    else $error("decoder %0d: output FIFO full", d);

    // The intake ready is a flop loaded with the next cycle's value.
    assert property (@(posedge clk) disable iff (!rst_n)
                     gen_decoder[d].u_dec.u_syndrome.ready_q
                     == (gen_decoder[d].u_dec.u_syndrome.receiving_q
                         && gen_decoder[d].u_dec.u_syndrome.advance))
    else $error("decoder %0d: registered intake ready differs", d);
  end

  // CHANNEL PORTS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel
    logic        [BEAT_W-1:0] dec_beat_q;
    logic        [BEAT_W-1:0] enc_beat_q;
    sm_cw_meta_t              dec_meta_q;

    sm_hs_checker #(
        .WIDTH(64 + 1 + $bits(sm_cw_meta_t)),
        .NAME ("chan_bch_dec")
    ) u_dec_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (chan_bch_dec_valid[c]),
        .ready  (bch_chan_dec_ready[c]),
        .payload({chan_bch_dec_data[c], chan_bch_dec_last[c], chan_bch_dec_meta[c]})
    );

    // the channel's input slice toward the decoder locks
    sm_hs_checker #(
        .WIDTH(64 + $bits(sm_cw_meta_t)),
        .NAME ("chan_slice")
    ) u_slice_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (sm_bch.chan_valid[c]),
        .ready  (sm_bch.chan_ready[c]),
        .payload(sm_bch.chan_data[c])
    );

    sm_hs_checker #(
        .WIDTH($bits(sm_enc_req_t)),
        .NAME ("chan_bch_enc")
    ) u_enc_req_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (chan_bch_enc_valid[c]),
        .ready  (bch_chan_enc_ready[c]),
        .payload(chan_bch_enc_req[c])
    );

    sm_hs_checker #(
        .WIDTH(64 + 1),
        .NAME ("bch_chan_enc")
    ) u_enc_out_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bch_chan_enc_valid[c]),
        .ready  (chan_bch_enc_ready[c]),
        .payload({bch_chan_enc_data[c], bch_chan_enc_last[c]})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_beat_q <= '0;
        enc_beat_q <= '0;
      end else begin
        if (chan_bch_dec_valid[c] && bch_chan_dec_ready[c]) begin
          dec_beat_q <= chan_bch_dec_last[c] ? '0 : dec_beat_q + 1'b1;
        end
        if (bch_chan_enc_valid[c] && chan_bch_enc_ready[c]) begin
          enc_beat_q <= bch_chan_enc_last[c] ? '0 : enc_beat_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (chan_bch_dec_valid[c] && bch_chan_dec_ready[c] && (dec_beat_q == '0)) begin
        dec_meta_q <= chan_bch_dec_meta[c];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (chan_bch_dec_valid[c] && bch_chan_dec_ready[c])
                     |-> (chan_bch_dec_last[c] == (dec_beat_q == BEAT_W'(CW_BEATS - 1))))
    else $error("chan_bch_dec[%0d]: last not on beat %0d", c, CW_BEATS - 1);

    assert property (@(posedge clk) disable iff (!rst_n)
                     (chan_bch_dec_valid[c] && bch_chan_dec_ready[c] && (dec_beat_q != '0))
                     |-> (chan_bch_dec_meta[c] == dec_meta_q))
    else $error("chan_bch_dec[%0d]: meta changed within a codeword", c);

    // A channel offers a codeword only when it holds all of it.
    assert property (@(posedge clk) disable iff (!rst_n)
                     (dec_beat_q != '0) |-> chan_bch_dec_valid[c])
    else $error("chan_bch_dec[%0d]: valid dropped within a codeword", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     (bch_chan_enc_valid[c] && chan_bch_enc_ready[c])
                     |-> (bch_chan_enc_last[c] == (enc_beat_q == BEAT_W'(CW_BEATS - 1))))
    else $error("bch_chan_enc[%0d]: last not on beat %0d", c, CW_BEATS - 1);
  end

  // DECODER OUTPUTS
  for (genvar d = 0; d < NUM_DECODERS; d++) begin : gen_dma
    logic        [BEAT_W-1:0] beat_q;
    sm_cw_meta_t              meta_q;

    sm_hs_checker #(
        .WIDTH(64 + 1 + $bits(sm_cw_meta_t)),
        .NAME ("bch_dma")
    ) u_dma_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bch_dma_valid[d]),
        .ready  (dma_bch_ready[d]),
        .payload({bch_dma_data[d], bch_dma_last[d], bch_dma_meta[d]})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (bch_dma_valid[d] && dma_bch_ready[d]) begin
        beat_q <= bch_dma_last[d] ? '0 : beat_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (bch_dma_valid[d] && dma_bch_ready[d] && (beat_q == '0)) begin
        meta_q <= bch_dma_meta[d];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (bch_dma_valid[d] && dma_bch_ready[d])
                     |-> (bch_dma_last[d] == (beat_q == BEAT_W'(DATA_BEATS - 1))))
    else $error("bch_dma[%0d]: last not on beat %0d", d, DATA_BEATS - 1);

    assert property (@(posedge clk) disable iff (!rst_n)
                     (bch_dma_valid[d] && (beat_q != '0)) |-> (bch_dma_meta[d] == meta_q))
    else $error("bch_dma[%0d]: meta changed within a codeword", d);
  end

  // ENCODER READS
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : gen_encoder
    localparam int FIRST = e * 8;
    localparam int PORTS = (NUM_CHANNELS - FIRST < 8) ? NUM_CHANNELS - FIRST : 8;
    logic [BEAT_W-1:0] beat_q;

    // The encoder raises a request's ready a cycle after the request wins,
    // so each request slice must hold its request until it is taken.
    for (genvar p = 0; p < PORTS; p++) begin : gen_req
      sm_hs_checker #(
          .WIDTH($bits(sm_enc_req_t)),
          .NAME ("enc_req")
      ) u_req_hs (
          .clk    (clk),
          .rst_n  (rst_n),
          .valid  (sm_bch.gen_encoder[e].slice_req_valid[p]),
          .ready  (sm_bch.gen_encoder[e].enc_req_ready[p]),
          .payload(sm_bch.gen_encoder[e].slice_req[p])
      );
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        sm_bch.gen_encoder[e].enc_req_ready
    ))
    else $error("encoder %0d: ready offered to more than one port", e);

    sm_hs_checker #(
        .WIDTH($bits(sm_enc_req_t)),
        .NAME ("bch_wbuf_rd")
    ) u_rd_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (bch_wbuf_rd_valid[e]),
        .ready  (wbuf_bch_rd_ready[e]),
        .payload(bch_wbuf_rd_req[e])
    );

    sm_hs_checker #(
        .WIDTH(128 + 1),
        .NAME ("wbuf_bch_data")
    ) u_data_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (wbuf_bch_data_valid[e]),
        .ready  (bch_wbuf_data_ready[e]),
        .payload({wbuf_bch_data[e], wbuf_bch_data_last[e]})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (wbuf_bch_data_valid[e] && bch_wbuf_data_ready[e]) begin
        beat_q <= wbuf_bch_data_last[e] ? '0 : beat_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (wbuf_bch_data_valid[e] && bch_wbuf_data_ready[e])
                     |-> (wbuf_bch_data_last[e] == (beat_q == BEAT_W'(DRAM_BEATS - 1))))
    else $error("wbuf_bch_data[%0d]: last not on beat %0d", e, DRAM_BEATS - 1);
  end

endmodule

bind sm_bch sm_bch_checker u_bch_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .chan_bch_dec_valid (chan_bch_dec_valid),
    .chan_bch_dec_data  (chan_bch_dec_data),
    .chan_bch_dec_last  (chan_bch_dec_last),
    .chan_bch_dec_meta  (chan_bch_dec_meta),
    .bch_chan_dec_ready (bch_chan_dec_ready),
    .bch_dma_valid      (bch_dma_valid),
    .bch_dma_data       (bch_dma_data),
    .bch_dma_last       (bch_dma_last),
    .bch_dma_meta       (bch_dma_meta),
    .dma_bch_ready      (dma_bch_ready),
    .bch_recover_valid  (bch_recover_valid),
    .bch_recover_status (bch_recover_status),
    .recover_bch_ready  (recover_bch_ready),
    .chan_bch_enc_valid (chan_bch_enc_valid),
    .chan_bch_enc_req   (chan_bch_enc_req),
    .bch_chan_enc_ready (bch_chan_enc_ready),
    .bch_wbuf_rd_valid  (bch_wbuf_rd_valid),
    .bch_wbuf_rd_req    (bch_wbuf_rd_req),
    .wbuf_bch_rd_ready  (wbuf_bch_rd_ready),
    .wbuf_bch_data_valid(wbuf_bch_data_valid),
    .wbuf_bch_data      (wbuf_bch_data),
    .wbuf_bch_data_last (wbuf_bch_data_last),
    .bch_wbuf_data_ready(bch_wbuf_data_ready),
    .bch_chan_enc_valid (bch_chan_enc_valid),
    .bch_chan_enc_data  (bch_chan_enc_data),
    .bch_chan_enc_last  (bch_chan_enc_last),
    .chan_bch_enc_ready (chan_bch_enc_ready),
    .lock_held_q        (lock_held_q),
    .lock_channel_q     (lock_channel_q),
    .dec_start_q        (dec_start_q),
    .dec_idle           (dec_idle),
    .dec_receiving      (dec_receiving),
    .slice_dec_valid    (slice_dec_valid)
);
