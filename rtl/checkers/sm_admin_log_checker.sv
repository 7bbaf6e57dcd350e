// Protocol and bound checks on the log page stream and its ring reads.
module sm_admin_log_checker
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                               clk,
    input logic                               rst_n,
    input logic                               page_valid,
    input sm_log_page_req_t                   page,
    input logic                               page_ready,
    input logic                               beat_valid,
    input logic             [HOST_DATA_W-1:0] beat,
    input logic                               beat_ready,
    input logic                               note_rd_valid,
    input logic             [ NOTE_IDX_W-1:0] note_rd_idx,
    input logic                               note_rd_ready,
    input logic                               note_answer_valid,
    input logic                               local_push,
    input logic                               local_in_ready,
    input logic                               note_push,
    input logic                               note_in_ready,
    input logic             [           63:0] header_seq,
    input logic             [           63:0] mark,
    input logic             [           63:0] lost,
    input logic                               local_beat_valid,
    input logic             [ LOG_BEAT_W-1:0] local_beat_idx,
    input logic             [            7:0] lid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int READS_W = $clog2(LOG_BEAT_DEPTH + 2);

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_log_page_req_t)),
      .NAME ("log_page")
  ) u_hs_page (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (page_valid),
      .ready  (page_ready),
      .payload(page)
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W),
      .NAME ("log_beat")
  ) u_hs_beat (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (beat_valid),
      .ready  (beat_ready),
      .payload(beat)
  );

  sm_hs_checker #(
      .WIDTH(NOTE_IDX_W),
      .NAME ("log_note_rd")
  ) u_hs_note_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (note_rd_valid),
      .ready  (note_rd_ready),
      .payload(note_rd_idx)
  );

  // BEAT COUNT
  // Every page request is answered by exactly its number of beats, and the
  // next request is taken only after the last of them.
  logic [8:0] beats_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else if (page_valid && page_ready) begin
      beats_left_q <= page.beats;
    end else if (beat_valid && beat_ready) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   (page_valid && page_ready) |-> (beats_left_q == '0))
  else $error("sm_admin_log: page taken with %0d beats of the last one unsent", beats_left_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   page_valid |-> ((page.beats != '0) && (page.beats <= 9'd257)))
  else $error("sm_admin_log: page request of %0d beats", page.beats);

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> (beats_left_q != '0))
  else $error("sm_admin_log: beat past the requested count");

  // RING READS
  // Answers cannot be held back, so a read goes out only with room for its
  // answer, and no answer comes without a read.
  logic [READS_W-1:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + READS_W'(note_rd_valid && note_rd_ready) - READS_W'(note_answer_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) note_answer_valid |-> (reads_q != '0))
  else $error("sm_admin_log: ring answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= READS_W'(LOG_BEAT_DEPTH))
  else $error("sm_admin_log: %0d ring reads outstanding", reads_q);

  // ANSWER FIFOS
  assert property (@(posedge clk) disable iff (!rst_n) local_push |-> local_in_ready)
  else $error("sm_admin_log: local beat FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) note_push |-> note_in_ready)
  else $error("sm_admin_log: ring answer FIFO overflow");

  // READ MARK
  assert property (@(posedge clk) disable iff (!rst_n) mark <= header_seq)
  else $error("sm_admin_log: notification read mark above the header");

  // LOST ENTRIES
  // The header beat carries max(0, header - mark - 64), worked out in
  // slices while the page waits to start.
  logic [63:0] lost_expected;

  assign lost_expected = (header_seq - mark >= 64'(NOTE_DEPTH)) ? header_seq - mark - 64'(NOTE_DEPTH) : '0;

  assert property (@(posedge clk) disable iff (!rst_n)
                   local_beat_valid && (lid == LID_CHUNK_NOTE) && (local_beat_idx == '0)
                   |-> (lost == lost_expected))
  else $error("sm_admin_log: %0d lost entries in the header, expected %0d", lost, lost_expected);

endmodule

bind sm_admin_log_beats sm_admin_log_checker u_log_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .page_valid       (page_valid),
    .page             (page),
    .page_ready       (page_ready),
    .beat_valid       (beat_valid),
    .beat             (beat),
    .beat_ready       (beat_ready),
    .note_rd_valid    (note_rd_valid),
    .note_rd_idx      (note_rd_idx),
    .note_rd_ready    (note_rd_ready),
    .note_answer_valid(note_answer_valid),
    .local_push       (local2_valid_q),
    .local_in_ready   (local_in_ready),
    .note_push        (answer_valid_q),
    .note_in_ready    (note_in_ready),
    .header_seq       (header_seq_q),
    .mark             (mark_q),
    .lost             (lost_q),
    .local_beat_valid (local_beat_valid),
    .local_beat_idx   (local_beat_idx),
    .lid              (lid_q)
);
