// Checks of the media op routing: no media op reaches recover, no other op reaches the chunk table.
module sm_media_route_checker
  import sm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       recover_start_valid,
    input sm_dest_e   recover_start_dest,
    input logic       recover_end_valid,
    input sm_dest_e   recover_end_dest,
    input logic       media_end_valid,
    input logic       media_end_ready,
    input sm_op_end_t media_end
);

  assert property (@(posedge clk) disable iff (!rst_n) recover_start_valid |-> (recover_start_dest != DEST_MEDIA))
  else $error("route: media op start sent to recover");

  assert property (@(posedge clk) disable iff (!rst_n) recover_end_valid |-> (recover_end_dest != DEST_MEDIA))
  else $error("route: media op end sent to recover");

  assert property (@(posedge clk) disable iff (!rst_n) media_end_valid |-> (media_end.op.dest == DEST_MEDIA))
  else $error("route: other op end sent to the chunk table");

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

endmodule

bind sm_media_route sm_media_route_checker u_route_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .recover_start_valid(recover_start_valid),
    .recover_start_dest (recover_start.dest),
    .recover_end_valid  (recover_end_valid),
    .recover_end_dest   (recover_end.op.dest),
    .media_end_valid    (media_end_valid),
    .media_end_ready    (media_end_ready),
    .media_end          (media_end)
);
