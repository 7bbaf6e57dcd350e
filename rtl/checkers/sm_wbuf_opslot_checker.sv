// Assertions on the op slot records: write gather, port rule and read answers.
module sm_wbuf_opslot_checker
  import sm_pkg::*;
  import sm_wbuf_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      record_valid,
    input logic [ OPSLOT_ADDR_W-1:0] record_addr,
    input logic [        SLOT_W-1:0] record_slot,
    input logic [          OP_W-1:0] gather_op_q,
    input logic [SECTORS_PER_WL-1:0] gather_held_q,
    input logic                      seq_valid,
    input logic [ OPSLOT_ADDR_W-1:0] seq_addr,
    input logic                      seq_ready,
    input logic [        SLOT_W-1:0] seq_rd_data,
    input logic                      enc_valid,
    input logic [ OPSLOT_ADDR_W-1:0] enc_addr,
    input logic                      enc_ready,
    input logic [        SLOT_W-1:0] enc_rd_data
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

  // GATHER
  // Words are written whole, so an op's records must all arrive before a
  // record of another op.
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_valid && (gather_held_q != '0)) |-> (record_addr[OPSLOT_ADDR_W-1:4] == gather_op_q))
  else
    $error(
        "op slots: record of op %0h with sectors %b of op %0h still held",
        record_addr[OPSLOT_ADDR_W-1:4],
        gather_held_q,
        gather_op_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    record_valid |-> !gather_held_q[record_addr[3:0]] || (record_addr[OPSLOT_ADDR_W-1:4] != gather_op_q))
  else $error("op slots: sector %0d of op %0h recorded twice", record_addr[3:0], gather_op_q);

  // PORT RULE
  // An op's last four words can complete on four records in a row. A
  // sequencer read waits out at most those writes, and an encoder read
  // also the sequencer read behind them.
  localparam int SEQ_WAIT_MAX = 4;
  localparam int ENC_WAIT_MAX = 5;

  logic [2:0] seq_wait_q;
  logic [2:0] enc_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wait_q <= '0;
      enc_wait_q <= '0;
    end else begin
      seq_wait_q <= (seq_valid && !seq_ready) ? seq_wait_q + 1'b1 : '0;
      enc_wait_q <= (enc_valid && !enc_ready) ? enc_wait_q + 1'b1 : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(seq_wait_q) <= SEQ_WAIT_MAX)
  else $error("op slots: sequencer read waited %0d cycles", seq_wait_q);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(enc_wait_q) <= ENC_WAIT_MAX)
  else $error("op slots: encoder read waited %0d cycles", enc_wait_q);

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
    .clk          (clk),
    .rst_n        (rst_n),
    .record_valid (record_valid),
    .record_addr  (record_addr),
    .record_slot  (record_slot),
    .gather_op_q  (gather_op_q),
    .gather_held_q(gather_held_q),
    .seq_valid    (seq_valid),
    .seq_addr     (seq_addr),
    .seq_ready    (seq_ready),
    .seq_rd_data  (seq_rd_data),
    .enc_valid    (enc_valid),
    .enc_addr     (enc_addr),
    .enc_ready    (enc_ready),
    .enc_rd_data  (enc_rd_data)
);
