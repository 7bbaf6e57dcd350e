// Checks of the shutdown padding: its queues, its op handshake and the ops in flight.
module sm_chunk_pad_checker
  import sm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             op_valid,
    input logic                             op_ready,
    input sm_op_t                           op,
    input logic                             end_taken,
    input logic   [$clog2(MEDIA_OPS+1)-1:0] in_flight,
    input logic                             pad_valid,
    input logic                             request_in_ready,
    input logic                             walk_valid,
    input logic                             walk_ready,
    input logic   [        CHUNK_IDX_W-1:0] walk_chunk
);

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("padding op")
  ) u_op_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (op_valid),
      .ready  (op_ready),
      .payload(op)
  );

  sm_hs_checker #(
      .WIDTH(CHUNK_IDX_W),
      .NAME ("padding walk")
  ) u_walk_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (walk_valid),
      .ready  (walk_ready),
      .payload(walk_chunk)
  );

  assert property (@(posedge clk) disable iff (!rst_n) pad_valid |-> request_in_ready)
  else $error("padding: request queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) in_flight < $bits(in_flight)'(MEDIA_OPS))
  else $error("padding: more ops in flight than the ids kept for them");

  assert property (@(posedge clk) disable iff (!rst_n) end_taken |-> (in_flight != '0))
  else $error("padding: op end with no padding op in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid |-> (op.kind == OPK_PROGRAM) && (op.dest == DEST_MEDIA)
                             && (op.chunk[CHUNK_W-1:1] != (CHUNK_W - 1)'(RECORD_BLOCK)))
  else $error("padding: op is not a program of a data chunk");

endmodule

bind sm_chunk_pad sm_chunk_pad_checker u_pad_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op              (op),
    .end_taken       (op_end_taken),
    .in_flight       (in_flight_q),
    .pad_valid       (pad_valid),
    .request_in_ready(req_in_ready),
    .walk_valid      (walk_valid),
    .walk_ready      (walk_ready),
    .walk_chunk      (walk_chunk)
);
