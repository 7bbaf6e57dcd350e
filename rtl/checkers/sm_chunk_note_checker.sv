// Checks of the chunk notification ring: sequence numbers and read answers.
module sm_chunk_note_checker
  import sm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            note_valid,
    input sm_note_cause_e                  note_cause,
    input logic           [          63:0] note_seq,
    input logic                            read_valid,
    input logic           [NOTE_IDX_W-1:0] read_idx,
    input logic                            read_ready,
    input logic                            answer_valid,
    input sm_chunk_note_t                  answer
);

  logic [NOTE_IDX_W-1:0] asked_idx_q;
  logic                  read_taken_q;
  logic [          63:0] seq_expected_q;
  logic [          63:0] answer_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_taken_q   <= 1'b0;
      seq_expected_q <= '0;
    end else begin
      read_taken_q   <= read_valid && read_ready;
      seq_expected_q <= note_seq + 64'(note_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_ready) begin
      asked_idx_q <= read_idx;
    end
  end

  assign answer_age = note_seq - answer.seq;

  // SEQUENCE
  assert property (@(posedge clk) disable iff (!rst_n) note_seq == seq_expected_q)
  else $error("notes: sequence number moved by other than one per entry");

  assert property (@(posedge clk) disable iff (!rst_n) note_valid |-> (note_cause != NOTE_EMPTY))
  else $error("notes: entry without a cause");

  // READ PORT
  sm_hs_checker #(
      .WIDTH(NOTE_IDX_W),
      .NAME ("note read")
  ) u_read_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (read_valid),
      .ready  (read_ready),
      .payload(read_idx)
  );

  assert property (@(posedge clk) disable iff (!rst_n) answer_valid == read_taken_q)
  else $error("notes: answer not one cycle after its request");

  // An answer holds the newest entry of its slot as of the cycle of the
  // request, and note_seq then already counts the entry of that cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid |-> ((answer.seq == '0) == (note_seq <= 64'(asked_idx_q))))
  else $error("notes: slot read as written or empty against the sequence number");

  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid && (answer.seq != '0)
                   |-> (NOTE_IDX_W'(answer.seq - 64'd1) == asked_idx_q)
                       && (answer.seq <= note_seq) && (answer_age < 64'(NOTE_DEPTH)))
  else $error("notes: answer is not the newest entry of its slot");

  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid && (answer.seq == '0) |-> (answer == '0))
  else $error("notes: empty slot not read as zero");

  assert property (@(posedge clk) disable iff (!rst_n)
                   answer_valid && (answer.seq != '0)
                   |-> (answer.state == CHUNK_OFFLINE) && (answer.cause != NOTE_EMPTY))
  else $error("notes: written entry without offline state or cause");

endmodule

bind sm_chunk_note sm_chunk_note_checker u_note_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .note_valid  (note_valid),
    .note_cause  (note_cause),
    .note_seq    (note_seq),
    .read_valid  (read_valid),
    .read_idx    (read_idx),
    .read_ready  (read_ready),
    .answer_valid(answer_valid),
    .answer      (answer)
);
