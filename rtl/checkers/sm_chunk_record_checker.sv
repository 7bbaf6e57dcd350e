// Checks of the offline record: its queues, its op handshake and the staged image.
module sm_chunk_record_checker
  import sm_pkg::*;
#(
    parameter int NUM_PU = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      op_valid,
    input logic                      op_ready,
    input sm_op_t                    op,
    input logic                      end_valid,
    input logic                      end_ready,
    input logic                      lookup_valid,
    input logic                      lookup_ready,
    input logic                      offline_valid,
    input logic                      offline_in_ready,
    input logic   [NUM_DECODERS-1:0] capture_push,
    input logic   [NUM_DECODERS-1:0] capture_in_ready,
    input logic                      waiting_end,
    input logic   [ RECORD_BITS-1:0] image,
    input logic   [RECORD_UNITS-1:0] image_retired,
    input logic                      op_retired,        // the op's unit is retired
    input logic                      scan_start,
    input logic   [      NUM_PU-1:0] new_retired,       // offline flags not yet retired
    input logic   [      NUM_PU-1:0] pending,
    input logic   [      NUM_PU-1:0] retired,
    input logic                      idle
);

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("record op")
  ) u_op_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (op_valid),
      .ready  (op_ready),
      .payload(op)
  );

  assert property (@(posedge clk) disable iff (!rst_n) (lookup_valid && !lookup_ready) |=> lookup_valid)
  else $error("record: lookup dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) offline_valid |-> offline_in_ready)
  else $error("record: offline notice queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (capture_push & ~capture_in_ready) == '0)
  else $error("record: decoded record queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid |-> (op.dest == DEST_MEDIA)
                             && (op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK)))
  else $error("record: op outside the record block");

  // The encoders read the image while the program is on its way.
  assert property (@(posedge clk) disable iff (!rst_n) (op_valid || waiting_end) |=> $stable(
      image
  ) && $stable(
      image_retired
  ))
  else $error("record: image changed under a record op");

  // A unit retired before its op was planned never gets the op.
  assert property (@(posedge clk) disable iff (!rst_n) $rose(op_valid) |-> !$past(op_retired))
  else $error("record: record op offered to a retired unit");

  assert property (@(posedge clk) disable iff (!rst_n) end_valid && end_ready |-> waiting_end)
  else $error("record: op end with no record op out");

  // A new retirement gives every unit still taking records a write, and the
  // unit is busy until it has.
  assert property (@(posedge clk) disable iff (!rst_n)
                   (new_retired != '0) && !scan_start |=> ((pending | retired) == '1))
  else $error("record: a unit not retired missed the write of a new retirement");

  assert property (@(posedge clk) disable iff (!rst_n) (new_retired != '0) |-> !idle)
  else $error("record: idle with a retirement not yet marked");

endmodule

bind sm_chunk_record sm_chunk_record_checker #(
    .NUM_PU(NUM_PU)
) u_record_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op              (op),
    .end_valid       (end_valid),
    .end_ready       (end_ready),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .offline_valid   (offline_valid),
    .offline_in_ready(off_in_ready),
    .capture_push    (cap_push),
    .capture_in_ready(cap_in_ready),
    .waiting_end     (w_state_q == W_WAIT),
    .image           (image),
    .image_retired   (image_retired),
    .op_retired      (retired_q[w_pu_q]),
    .scan_start      (scan_start),
    .new_retired     (die_offline & ~retired_q),
    .pending         (pending_q),
    .retired         (retired_q),
    .idle            (idle)
);
