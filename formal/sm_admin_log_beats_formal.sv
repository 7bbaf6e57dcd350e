// Proof harness of the notification page header: newest number, read mark and lost entries.
module sm_admin_log_beats_formal
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input logic                               page_valid,
    input sm_log_page_req_t                   page,
    input logic                               beat_ready,
    input logic                               read_done_valid,
    input logic             [            7:0] read_done_lid,
    input logic             [HOST_DATA_W-1:0] error_beat_data,
    input logic             [HOST_DATA_W-1:0] smart_beat_data,
    input logic             [           63:0] note_seq,
    input logic                               note_rd_ready,
    input sm_chunk_note_t                     note_answer
);

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // CONTRACT
  // The newest number never falls, though it may jump by more than one
  // here. A read is done only after its page has left the stream, and the
  // ring answers each read in the next cycle.
  logic [63:0] note_seq_q;
  logic        note_answer_valid;
  logic        note_rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_seq_q        <= '0;
      note_answer_valid <= 1'b0;
    end else begin
      note_seq_q        <= note_seq;
      note_answer_valid <= note_rd_valid && note_rd_ready;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (note_seq >= note_seq_q);
      if (read_done_valid) begin
        assume (!u_dut.active_q);
      end
      if (page_valid) begin
        assume ((page.beats != '0) && (page.beats <= 9'd257));
      end
    end
  end

  // UNIT
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   page_ready;
  logic                   beat_valid;
  logic [HOST_DATA_W-1:0] beat;
  logic                   error_snap;
  logic                   local_beat_valid;
  logic [ LOG_BEAT_W-1:0] local_beat_idx;
  logic [ NOTE_IDX_W-1:0] note_rd_idx;
  logic                   note_behind;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_admin_log_beats u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .page_valid       (page_valid),
      .page             (page),
      .page_ready       (page_ready),
      .beat_valid       (beat_valid),
      .beat             (beat),
      .beat_ready       (beat_ready),
      .read_done_valid  (read_done_valid),
      .read_done_lid    (read_done_lid),
      .error_snap       (error_snap),
      .local_beat_valid (local_beat_valid),
      .local_beat_idx   (local_beat_idx),
      .error_beat_data  (error_beat_data),
      .smart_beat_data  (smart_beat_data),
      .note_seq         (note_seq),
      .note_rd_valid    (note_rd_valid),
      .note_rd_idx      (note_rd_idx),
      .note_rd_ready    (note_rd_ready),
      .note_answer_valid(note_answer_valid),
      .note_answer      (note_answer),
      .note_behind      (note_behind)
  );

  // SPECIFICATION HEADER
  // The header takes the newest number as the page starts, and the mark
  // takes the header of the last notification page read to the end.
  logic        page_take;
  logic [63:0] header_q;
  logic [63:0] mark_q;
  logic [63:0] lost;

  assign page_take = page_valid && page_ready;
  assign lost = (header_q - mark_q >= 64'(NOTE_DEPTH)) ? header_q - mark_q - 64'(NOTE_DEPTH) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      mark_q   <= '0;
    end else begin
      if (page_take && (page.lid == LID_CHUNK_NOTE)) begin
        header_q <= note_seq_q;
      end
      if (read_done_valid && (read_done_lid == LID_CHUNK_NOTE)) begin
        mark_q <= header_q;
      end
    end
  end

  // The header beat is the first beat of the page
  logic        header_issue;
  logic        header_issued_q;
  logic [63:0] header_lost_q;
  logic [63:0] header_seq_q;

  assign header_issue = local_beat_valid && (u_dut.lid_q == LID_CHUNK_NOTE) && (local_beat_idx == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_issued_q <= 1'b0;
    end else begin
      header_issued_q <= header_issue;
    end
  end

  always_ff @(posedge clk) begin
    header_lost_q <= lost;
    header_seq_q  <= header_q;
  end

  // An entry beat counts its slot as written when the newest number, two
  // cycles old, has reached it.
  logic [NOTE_IDX_W:0] entry_slot;
  logic [        63:0] note_seq_older_q;

  assign entry_slot = (NOTE_IDX_W + 1)'(u_dut.index_q[LOG_BEAT_W-1:1]) - 1'b1;

  always_ff @(posedge clk) begin
    note_seq_older_q <= note_seq_q;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (u_dut.header_seq_q == header_q);
      assert (u_dut.mark_q == mark_q);
      assert (mark_q <= header_q);
      assert (header_q <= note_seq_q);
      if (header_issued_q) begin
        assert (u_dut.local1_header_q == {header_lost_q, header_seq_q});
      end
      if (u_dut.issue && u_dut.is_note && !first_q) begin
        assert (u_dut.slot == NOTE_IDX_W'(entry_slot));
        assert (u_dut.desc_in.written == (note_seq_older_q > 64'(entry_slot)));
      end
    end
  end

  // COVERS
  always_comb begin
    if (rst_n && header_issued_q) begin
      cover ((header_seq_q == 64'h0000_0000_0001_0020) && (header_lost_q == 64'h0000_0000_0000_FFE0));
      cover ((header_seq_q == 64'h0000_0001_0000_0010) && (mark_q == 64'h0000_0000_FFFF_FFF0)
             && (header_lost_q == '0));
    end
  end

endmodule
