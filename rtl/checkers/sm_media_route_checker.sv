// Checks of the media op routing: no media op reaches recover, no other op reaches the chunk table.
module sm_media_route_checker
  import sm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  recover_start_valid,
    input logic                  recover_start_ready,
    input sm_op_t                recover_start,
    input logic                  recover_end_valid,
    input logic                  recover_end_ready,
    input sm_op_end_t            recover_end,
    input logic                  media_end_valid,
    input logic                  media_end_ready,
    input sm_op_end_t            media_end,
    input logic                  sched_free_valid,
    input logic                  sched_free_ready,
    input logic       [OP_W-1:0] sched_free,
    input logic                  media_take,
    input logic                  free_in_ready
);

  assert property (@(posedge clk) disable iff (!rst_n) recover_start_valid |-> (recover_start.dest != DEST_MEDIA))
  else $error("route: media op start sent to recover");

  assert property (@(posedge clk) disable iff (!rst_n) recover_end_valid |-> (recover_end.op.dest != DEST_MEDIA))
  else $error("route: media op end sent to recover");

  assert property (@(posedge clk) disable iff (!rst_n) media_end_valid |-> (media_end.op.dest == DEST_MEDIA))
  else $error("route: other op end sent to the chunk table");

  assert property (@(posedge clk) disable iff (!rst_n) media_take |-> free_in_ready)
  else $error("route: media op id pushed into a full free queue");

  // OUTPUT HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("recover op start")
  ) u_start_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_start_valid),
      .ready  (recover_start_ready),
      .payload(recover_start)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("recover op end")
  ) u_recover_end_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_end_valid),
      .ready  (recover_end_ready),
      .payload(recover_end)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_op_end_t)),
      .NAME ("media op end")
  ) u_end_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (media_end_valid),
      .ready  (media_end_ready),
      .payload(media_end)
  );

  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("op free")
  ) u_free_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sched_free_valid),
      .ready  (sched_free_ready),
      .payload(sched_free)
  );

endmodule

bind sm_media_route sm_media_route_checker u_route_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .recover_start_valid(recover_start_valid),
    .recover_start_ready(recover_start_ready),
    .recover_start      (recover_start),
    .recover_end_valid  (recover_end_valid),
    .recover_end_ready  (recover_end_ready),
    .recover_end        (recover_end),
    .media_end_valid    (media_end_valid),
    .media_end_ready    (media_end_ready),
    .media_end          (media_end),
    .sched_free_valid   (sched_free_valid),
    .sched_free_ready   (sched_free_ready),
    .sched_free         (sched_free),
    .media_take         (media_take),
    .free_in_ready      (free_in_ready)
);
