// Assertions on slot copies: request handshake, whole destination fills and source drops.
module sm_wbuf_copy_checker
  import sm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       hold,
    input logic                       req_valid,
    input sm_slot_copy_t              req,
    input logic                       req_ready,
    input logic                       wr_valid,
    input sm_dram_wr_t                wr_beat,
    input logic                       wr_ready,
    input logic                       drop_valid,
    input logic          [SLOT_W-1:0] drop_slot,
    input logic                       drop_ready,
    input logic                       copy_pop,
    input logic                       drop_in_ready,
    input logic                       take_drop
);

  sm_hs_checker #(
      .WIDTH($bits(sm_slot_copy_t)),
      .NAME ("slot copy request")
  ) u_req_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload(req)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_dram_wr_t)),
      .NAME ("slot copy write")
  ) u_wr_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload(wr_beat)
  );

  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("slot copy source drop")
  ) u_drop_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (drop_valid),
      .ready  (drop_ready),
      .payload(drop_slot)
  );

  // DESTINATION FILLS
  // A copy writes beats 0 to 255 of its destination in order, the last one
  // marked, so its fill reference ends only after the whole slot.
  logic [7:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= '0;
    end else if (wr_valid && wr_ready && !wr_beat.cancel) begin
      next_beat_q <= wr_beat.beat + 1'b1;
    end
  end

  property beats_in_order;
    @(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_beat.cancel) |-> (wr_beat.beat == next_beat_q);
  endproperty

  property last_on_final_beat;
    @(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_beat.cancel) |-> (wr_beat.last == (wr_beat.beat == 8'hFF));
  endproperty

  property cancel_ends_fill;
    @(posedge clk) disable iff (!rst_n) (wr_valid && wr_beat.cancel) |-> wr_beat.last;
  endproperty

  // A request that starts a fill or a cancel waits for every reservation
  // before it, so the fill reference is counted before the fill can end.
  property no_fill_start_on_hold;
    @(posedge clk) disable iff (!rst_n)
      (req_valid && req_ready && (req.kind != SCOPY_DROP_SOURCE)) |-> !hold;
  endproperty

  property one_drop_a_cycle;
    @(posedge clk) disable iff (!rst_n)
      !(copy_pop && take_drop) && (!(copy_pop || take_drop) || drop_in_ready);
  endproperty

  assert property (beats_in_order)
  else $error("slot copy: destination beat out of order");
  assert property (last_on_final_beat)
  else $error("slot copy: last flag not on beat 255");
  assert property (cancel_ends_fill)
  else $error("slot copy: cancel without the last flag");
  assert property (no_fill_start_on_hold)
  else $error("slot copy: fill started ahead of a reservation");
  assert property (one_drop_a_cycle)
  else $error("slot copy: source drop lost");

endmodule

bind sm_wbuf_copy sm_wbuf_copy_checker u_wbuf_copy_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold         (hold),
    .req_valid    (req_valid),
    .req          (req),
    .req_ready    (req_ready),
    .wr_valid     (wr_valid),
    .wr_beat      (wr_beat),
    .wr_ready     (wr_ready),
    .drop_valid   (drop_valid),
    .drop_slot    (drop_slot),
    .drop_ready   (drop_ready),
    .copy_pop     (copy_pop),
    .drop_in_ready(drop_in_ready),
    .take_drop    (take_drop)
);
