// Checks of the encoder data source: handshakes and whole codewords in request order.
module sm_enc_source_checker
  import sm_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           rd_valid,
    input logic           rd_ready,
    input sm_enc_req_t    rd_req,
    input logic           wbuf_rd_valid,
    input sm_enc_source_e wbuf_rd_source,
    input logic           order_push,
    input logic           order_in_ready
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

  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_valid |-> (wbuf_rd_source == ENC_SRC_BUFFER))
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
    .wbuf_rd_source(wbuf_rd_req.source),
    .order_push    (take),
    .order_in_ready(order_in_ready)
);
