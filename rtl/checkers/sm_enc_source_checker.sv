// Checks of the encoder data source: handshakes and whole codewords in request order.
module sm_enc_source_checker
  import sm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                rd_valid,
    input logic                rd_ready,
    input sm_enc_req_t         rd_req,
    input logic                wbuf_rd_valid,
    input logic                wbuf_rd_ready,
    input sm_enc_req_t         wbuf_rd_req,
    input logic                data_valid,
    input logic                data_ready,
    input logic        [128:0] data_beat,
    input logic                order_push,
    input logic                order_in_ready
);

  sm_hs_checker #(
      .WIDTH($bits(sm_enc_req_t)),
      .NAME ("encoder read")
  ) u_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rd_valid),
      .ready  (rd_ready),
      .payload(rd_req)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_enc_req_t)),
      .NAME ("encoder buffer read")
  ) u_wbuf_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wbuf_rd_valid),
      .ready  (wbuf_rd_ready),
      .payload(wbuf_rd_req)
  );

  sm_hs_checker #(
      .WIDTH(129),
      .NAME ("encoder data")
  ) u_data_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (data_valid),
      .ready  (data_ready),
      .payload(data_beat)
  );

  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_valid |-> (wbuf_rd_req.source == ENC_SRC_BUFFER))
  else $error("encoder source: media codeword sent to the write buffer");

  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_in_ready)
  else $error("encoder source: answer order queue overflow");

endmodule

bind sm_enc_source sm_enc_source_checker u_source_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_valid      (rd_valid),
    .rd_ready      (rd_ready),
    .rd_req        (rd_req),
    .wbuf_rd_valid (wbuf_rd_valid),
    .wbuf_rd_ready (wbuf_rd_ready),
    .wbuf_rd_req   (wbuf_rd_req),
    .data_valid    (data_valid),
    .data_ready    (data_ready),
    .data_beat     ({data_last, data}),
    .order_push    (order_push),
    .order_in_ready(order_in_ready)
);
