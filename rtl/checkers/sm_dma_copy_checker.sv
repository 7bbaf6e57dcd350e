// Assertions on the copy writer: handshakes, codeword beats and the single cancel of a slot.
module sm_dma_copy_checker
  import sm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dest_valid,
    input sm_copy_dest_t                    dest,
    input logic                             dest_ready,
    input logic                             fail_valid,
    input sm_copy_fail_t                    fail,
    input logic                             fail_ready,
    input logic                             wr_valid,
    input sm_dram_wr_t                      wr_beat,
    input logic                             wr_ready,
    input logic                             dest_head_valid,
    input sm_copy_dest_t                    dest_head,
    input logic                             dest_head_ready,
    input logic                             fail_head_valid,
    input sm_copy_fail_t                    fail_head,
    input logic                             fail_head_ready,
    input logic                             beat_valid,
    input sm_dram_wr_t                      beat,
    input logic                             beat_ready,
    input logic                             unit_valid,
    input sm_xfer_done_t                    unit,
    input logic                             unit_ready,
    input logic          [NUM_DECODERS-1:0] cw_ready,
    input logic                             unit_in_ready,
    input logic                             stream_end,
    input logic                             row_rd_en,
    input logic                             row_wr_en
);

  sm_hs_checker #(
      .WIDTH($bits(sm_copy_dest_t)),
      .NAME ("copy destination")
  ) u_dest_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dest_valid),
      .ready  (dest_ready),
      .payload(dest)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_copy_fail_t)),
      .NAME ("copy source failure")
  ) u_fail_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fail_valid),
      .ready  (fail_ready),
      .payload(fail)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("copy codeword write")
  ) u_wr_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload(wr_beat)
  );

  // slice sides inside the writer
  sm_hs_checker #(
      .WIDTH($bits(sm_copy_dest_t)),
      .NAME ("copy destination slice")
  ) u_dest_head_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dest_head_valid),
      .ready  (dest_head_ready),
      .payload(dest_head)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_copy_fail_t)),
      .NAME ("copy source failure slice")
  ) u_fail_head_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fail_head_valid),
      .ready  (fail_head_ready),
      .payload(fail_head)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("copy write slice")
  ) u_beat_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (beat_valid),
      .ready  (beat_ready),
      .payload(beat)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_xfer_done_t)),
      .NAME ("copy unit report")
  ) u_unit_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (unit_valid),
      .ready  (unit_ready),
      .payload(unit)
  );

  // A codeword fills 64 beats of its slot in order, and only the beat that
  // ends the last codeword of a slot carries the last flag.
  logic [5:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= '0;
    end else if (wr_valid && wr_ready && !wr_beat.cancel) begin
      next_beat_q <= wr_beat.beat[5:0] + 1'b1;
    end
  end

  property codeword_beats_in_order;
    @(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_beat.cancel) |-> (wr_beat.beat[5:0] == next_beat_q);
  endproperty

  property last_ends_codeword;
    @(posedge clk) disable iff (!rst_n)
      (wr_valid && wr_beat.last && !wr_beat.cancel) |-> (wr_beat.beat[5:0] == 6'h3F);
  endproperty

  property cancel_is_last;
    @(posedge clk) disable iff (!rst_n) (wr_valid && wr_beat.cancel) |-> wr_beat.last;
  endproperty

  property one_decoder_served;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        cw_ready
    );
  endproperty

  property unit_report_has_room;
    @(posedge clk) disable iff (!rst_n) stream_end |-> unit_in_ready;
  endproperty

  // The rows are on one-port RAM.
  property rows_one_access;
    @(posedge clk) disable iff (!rst_n) !(row_rd_en && row_wr_en);
  endproperty

  assert property (rows_one_access)
  else $error("copy writer: row read and write in one cycle");
  assert property (codeword_beats_in_order)
  else $error("copy writer: codeword beat out of order");
  assert property (last_ends_codeword)
  else $error("copy writer: last flag inside a codeword");
  assert property (cancel_is_last)
  else $error("copy writer: cancel without the last flag");
  assert property (one_decoder_served)
  else $error("copy writer: two decoders served at once");
  assert property (unit_report_has_room)
  else $error("copy writer: unit report lost");

endmodule

bind sm_dma_copy sm_dma_copy_checker u_dma_copy_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .dest_valid     (dest_valid),
    .dest           (dest),
    .dest_ready     (dest_ready),
    .fail_valid     (fail_valid),
    .fail           (fail),
    .fail_ready     (fail_ready),
    .wr_valid       (wr_valid),
    .wr_beat        (wr_beat),
    .wr_ready       (wr_ready),
    .dest_head_valid(dest_head_valid),
    .dest_head      (dest_head),
    .dest_head_ready(dest_head_ready),
    .fail_head_valid(fail_head_valid),
    .fail_head      (fail_head),
    .fail_head_ready(fail_head_ready),
    .beat_valid     (beat_valid),
    .beat           (beat),
    .beat_ready     (beat_ready),
    .unit_valid     (unit_valid),
    .unit           (unit),
    .unit_ready     (unit_ready),
    .cw_ready       (cw_ready),
    .unit_in_ready  (unit_in_ready),
    .stream_end     (stream_end),
    .row_rd_en      (row_rd_en),
    .row_wr_en      (row_wr_en)
);
