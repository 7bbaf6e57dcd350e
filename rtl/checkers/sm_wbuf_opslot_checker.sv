// Assertions on the op slot records: write gather order, port rule and read answers.
module sm_wbuf_opslot_checker
  import sm_pkg::*;
  import sm_wbuf_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     record_valid,
    input logic [OPSLOT_ADDR_W-1:0] record_addr,
    input logic [       SLOT_W-1:0] record_slot,
    input logic [              1:0] record_lane,
    input logic [OPSLOT_WORD_W-1:0] record_word,
    input logic [OPSLOT_WORD_W-1:0] gather_word_q,
    input logic [              1:0] gather_lanes_q,
    input logic                     write_now,
    input logic                     seq_valid,
    input logic [OPSLOT_ADDR_W-1:0] seq_addr,
    input logic                     seq_ready,
    input logic [       SLOT_W-1:0] seq_rd_data,
    input logic                     enc_valid,
    input logic [OPSLOT_ADDR_W-1:0] enc_addr,
    input logic                     enc_ready,
    input logic [       SLOT_W-1:0] enc_rd_data
);

  localparam int RECORDS = 1 << OPSLOT_ADDR_W;

  // SECTORS IN RANGE
  assert property (@(posedge clk) disable iff (!rst_n)
    record_valid |-> (record_addr[3:0] < 4'(SECTORS_PER_WL)))
  else $error("op slots: record of sector %0d", record_addr[3:0]);

  assert property (@(posedge clk) disable iff (!rst_n)
    seq_valid |-> (seq_addr[3:0] < 4'(SECTORS_PER_WL)))
  else $error("op slots: sequencer read of sector %0d", seq_addr[3:0]);

  assert property (@(posedge clk) disable iff (!rst_n)
    enc_valid |-> (enc_addr[3:0] < 4'(SECTORS_PER_WL)))
  else $error("op slots: encoder read of sector %0d", enc_addr[3:0]);

  // GATHER ORDER
  // A word is written whole, so its three records must arrive in lane
  // order with no record of another word between them.
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_valid && (record_lane == 2'd0)) |-> (gather_lanes_q == 2'b00))
  else
    $error(
        "op slots: word %0h started with lanes %b of word %0h still open",
        record_word,
        gather_lanes_q,
        gather_word_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    (record_valid && (record_lane == 2'd1)) |-> ((gather_lanes_q == 2'b01) && (gather_word_q == record_word)))
  else $error("op slots: lane 1 of word %0h out of order", record_word);

  assert property (@(posedge clk) disable iff (!rst_n)
    (record_valid && (record_lane == 2'd2)) |-> ((gather_lanes_q == 2'b11) && (gather_word_q == record_word)))
  else $error("op slots: lane 2 of word %0h out of order", record_word);

  // PORT RULE
  assert property (@(posedge clk) disable iff (!rst_n) write_now |=> !write_now [* 2])
  else $error("op slots: two writes within three cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_valid && !seq_ready) |=> !(seq_valid && !seq_ready))
  else $error("op slots: sequencer read waited two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
    ((enc_valid && !enc_ready) ##1 (enc_valid && !enc_ready)) |=> !(enc_valid && !enc_ready))
  else $error("op slots: encoder read waited three cycles");

  // READ ANSWERS
  // A shadow of every record written so far. A read returns the record as
  // it stood before its own cycle. The RAM keeps its words through a reset,
  // and so does the shadow.
  logic [SLOT_W-1:0] shadow_q     [RECORDS];
  logic              written_q    [RECORDS];
  logic              seq_check_q;
  logic [SLOT_W-1:0] seq_expect_q;
  logic              enc_check_q;
  logic [SLOT_W-1:0] enc_expect_q;

  // The written marks start clear once and are never reset, so they are
  // kept by a plain always block beside the initial one.
  initial begin
    for (int record = 0; record < RECORDS; record++) begin
      written_q[record] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (record_valid) begin
      written_q[record_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid) begin
      shadow_q[record_addr] <= record_slot;
    end
    seq_check_q  <= rst_n && seq_valid && seq_ready && written_q[seq_addr];
    seq_expect_q <= shadow_q[seq_addr];
    enc_check_q  <= rst_n && enc_valid && enc_ready && written_q[enc_addr];
    enc_expect_q <= shadow_q[enc_addr];
  end

  assert property (@(posedge clk) disable iff (!rst_n) seq_check_q |-> (seq_rd_data == seq_expect_q))
  else $error("op slots: sequencer read %0h, expected %0h", seq_rd_data, seq_expect_q);

  assert property (@(posedge clk) disable iff (!rst_n) enc_check_q |-> (enc_rd_data == enc_expect_q))
  else $error("op slots: encoder read %0h, expected %0h", enc_rd_data, enc_expect_q);

endmodule

bind sm_wbuf_opslot sm_wbuf_opslot_checker u_opslot_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .record_valid  (record_valid),
    .record_addr   (record_addr),
    .record_slot   (record_slot),
    .record_lane   (record_lane),
    .record_word   (record_word),
    .gather_word_q (gather_word_q),
    .gather_lanes_q(gather_lanes_q),
    .write_now     (write_now),
    .seq_valid     (seq_valid),
    .seq_addr      (seq_addr),
    .seq_ready     (seq_ready),
    .seq_rd_data   (seq_rd_data),
    .enc_valid     (enc_valid),
    .enc_addr      (enc_addr),
    .enc_ready     (enc_ready),
    .enc_rd_data   (enc_rd_data)
);
