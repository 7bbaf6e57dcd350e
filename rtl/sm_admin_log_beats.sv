// Log page beat stream, with the chunk notification header and ring reads.
module sm_admin_log_beats
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PAGE REQUEST AND BEATS
    input  logic                               page_valid,
    input  sm_log_page_req_t                   page,
    output logic                               page_ready,
    output logic                               beat_valid,
    output logic             [HOST_DATA_W-1:0] beat,
    input  logic                               beat_ready,
    input  logic                               read_done_valid,
    input  logic             [            7:0] read_done_lid,

    // LOCAL PAGE SOURCES
    output logic                   error_snap,
    output logic                   local_beat_valid,
    output logic [ LOG_BEAT_W-1:0] local_beat_idx,
    input  logic [HOST_DATA_W-1:0] error_beat_data,
    input  logic [HOST_DATA_W-1:0] smart_beat_data,

    // CHUNK NOTIFICATION RING
    input  logic           [          63:0] note_seq,
    output logic                            note_rd_valid,
    output logic           [NOTE_IDX_W-1:0] note_rd_idx,
    input  logic                            note_rd_ready,
    input  logic                            note_answer_valid,
    input  sm_chunk_note_t                  note_answer,
    output logic                            note_behind         // a read ended behind the ring
);

  // The lost count needs six cycles after the header is taken.
  localparam int PREP_CYCLES = 8;
  localparam int PREP_W = $clog2(PREP_CYCLES + 1);
  localparam int COUNT_W = $clog2(LOG_BEAT_DEPTH + 1);
  localparam logic [31:0] NOTE_NSID = 32'd1;

  typedef struct packed {
    logic note;     // entry beat, data from the ring answer
    logic half;     // second 16 bytes of the entry
    logic last;     // last beat of this entry in the stream: drop the answer
    logic written;  // slot held an entry when the read was issued
  } beat_desc_t;

  typedef struct packed {
    logic           never_written;  // sequence number 0
    sm_chunk_note_t note;
  } note_answer_t;

  // PAGE STATE
  logic                  accept;
  logic                  active_q;
  logic [    PREP_W-1:0] prep_q;
  logic [           7:0] lid_q;
  logic [LOG_BEAT_W-1:0] index_q;
  logic [LOG_BEAT_W-1:0] first_index_q;
  logic [           8:0] left_q;
  logic                  running;
  logic                  issue;
  logic [   COUNT_W-1:0] desc_count;
  logic                  beat_valid_q;

  assign page_ready = !active_q && (desc_count == '0) && !beat_valid_q;
  assign accept     = page_valid && page_ready;
  assign running    = active_q && (prep_q == '0) && (left_q != '0);
  assign error_snap = accept && (page.lid == LID_ERROR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      prep_q        <= '0;
      lid_q         <= '0;
      index_q       <= '0;
      first_index_q <= '0;
      left_q        <= '0;
    end else if (accept) begin
      active_q      <= 1'b1;
      prep_q        <= PREP_W'(PREP_CYCLES);
      lid_q         <= page.lid;
      index_q       <= LOG_BEAT_W'(page.first_beat);
      first_index_q <= LOG_BEAT_W'(page.first_beat);
      left_q        <= page.beats;
    end else if (active_q) begin
      if (prep_q != '0) begin
        prep_q <= prep_q - 1'b1;
      end else if (left_q == '0) begin
        active_q <= 1'b0;
      end else if (issue) begin
        index_q <= index_q + 1'b1;
        left_q  <= left_q - 1'b1;
      end
    end
  end

  // NOTIFICATION HEADER
  logic [63:0] seq_q;
  logic [ 6:0] note_fill_q;  // slots written so far, at most 64
  logic [63:0] header_seq_q;
  logic [63:0] mark_q;
  logic        behind_q;

  // An entry added after a read took its header raises no event while the
  // read keeps the type masked, so the end of such a read raises one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q        <= '0;
      note_fill_q  <= '0;
      header_seq_q <= '0;
      mark_q       <= '0;
      behind_q     <= 1'b0;
    end else begin
      seq_q       <= note_seq;
      note_fill_q <= (seq_q[63:NOTE_IDX_W] != '0) ? 7'(NOTE_DEPTH) : 7'(seq_q[NOTE_IDX_W-1:0]);
      if (accept && (page.lid == LID_CHUNK_NOTE)) begin
        header_seq_q <= seq_q;
      end
      if (read_done_valid && (read_done_lid == LID_CHUNK_NOTE)) begin
        mark_q <= header_seq_q;
      end
      behind_q <= read_done_valid && (read_done_lid == LID_CHUNK_NOTE) && (seq_q != header_seq_q);
    end
  end

  assign note_behind = behind_q;

  // Lost entries, max(0, header - mark - 64), in 16-bit slices. Each slice
  // takes the borrow that the slice below registered a cycle earlier, so the
  // result settles six cycles after its operands, which stay still while the
  // stream waits out its start. The mark never passes the header, because
  // both take values of one rising sequence number.
  localparam int SLICE_W = 16;
  localparam int SLICES = 64 / SLICE_W;

  logic [      63:0] diff_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLICES-1:0] diff_borrow_q;  // the top borrow stays clear
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      63:0] less_q;
  logic [SLICES-1:0] less_borrow_q;
  logic [      63:0] lost_q;
  logic [ SLICE_W:0] diff_slice                                   [SLICES];
  logic [ SLICE_W:0] less_slice                                   [SLICES];

  logic [SLICES-1:0] diff_borrow_in;
  logic [SLICES-1:0] less_borrow_in;

  assign diff_borrow_in = {diff_borrow_q[SLICES-2:0], 1'b0};
  assign less_borrow_in = {less_borrow_q[SLICES-2:0], 1'b0};

  always_comb begin
    for (int k = 0; k < SLICES; k++) begin
      diff_slice[k] = {1'b0, header_seq_q[k*SLICE_W+:SLICE_W]} - {1'b0, mark_q[k*SLICE_W+:SLICE_W]}
                      - (SLICE_W + 1)'(diff_borrow_in[k]);
      less_slice[k] = {1'b0, diff_q[k*SLICE_W+:SLICE_W]} - (SLICE_W + 1)'(less_borrow_in[k])
                      - ((k == 0) ? (SLICE_W + 1)'(NOTE_DEPTH) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q        <= '0;
      diff_borrow_q <= '0;
      less_q        <= '0;
      less_borrow_q <= '0;
      lost_q        <= '0;
    end else begin
      for (int k = 0; k < SLICES; k++) begin
        diff_q[k*SLICE_W+:SLICE_W] <= diff_slice[k][SLICE_W-1:0];
        diff_borrow_q[k]           <= diff_slice[k][SLICE_W];
        less_q[k*SLICE_W+:SLICE_W] <= less_slice[k][SLICE_W-1:0];
        less_borrow_q[k]           <= less_slice[k][SLICE_W];
      end
      lost_q <= less_borrow_q[SLICES-1] ? '0 : less_q;
    end
  end

  // BEAT ISSUE
  logic       [LOG_BEAT_W-1:0] page_beats;
  logic                        past_end;
  logic                        is_note;
  logic                        entry_first;
  logic       [NOTE_IDX_W-1:0] slot;
  logic                        needs_read;
  logic                        desc_in_ready;
  beat_desc_t                  desc_in;

  always_comb begin
    case (lid_q)
      LID_ERROR:      page_beats = LOG_BEAT_W'(ERROR_PAGE_BEATS);
      LID_SMART:      page_beats = LOG_BEAT_W'(SMART_PAGE_BEATS);
      LID_CHUNK_NOTE: page_beats = LOG_BEAT_W'(NOTE_PAGE_BEATS);
      default:        page_beats = '0;
    endcase
  end

  assign past_end = index_q >= page_beats;
  assign is_note     = (lid_q == LID_CHUNK_NOTE) && !past_end
                       && (index_q >= LOG_BEAT_W'(NOTE_HEADER_BEATS));
  assign entry_first = !index_q[0] || (index_q == first_index_q);
  assign slot = index_q[NOTE_IDX_W:1] - 1'b1;  // beats 2 and 3 hold slot 0
  assign needs_read = is_note && entry_first;

  assign desc_in = '{
          note: is_note,
          half: index_q[0],
          last: index_q[0] || (left_q == 9'd1),
          written: 7'(slot) < note_fill_q
      };

  assign note_rd_valid = running && needs_read && desc_in_ready;
  assign note_rd_idx = slot;
  assign issue = running && desc_in_ready && (!needs_read || note_rd_ready);

  assign local_beat_valid = issue && !is_note;
  assign local_beat_idx = index_q;

  // LOCAL BEATS
  logic                   local1_valid_q;
  logic [            7:0] local1_lid_q;
  logic                   local1_past_q;
  logic [HOST_DATA_W-1:0] local1_header_q;
  logic                   local2_valid_q;
  logic [            7:0] local2_lid_q;
  logic                   local2_past_q;
  logic [HOST_DATA_W-1:0] local2_header_q;
  logic [HOST_DATA_W-1:0] local2_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local1_valid_q <= 1'b0;
      local2_valid_q <= 1'b0;
    end else begin
      local1_valid_q <= local_beat_valid;
      local2_valid_q <= local1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (local_beat_valid) begin
      local1_lid_q    <= lid_q;
      local1_past_q   <= past_end;
      local1_header_q <= (index_q == '0) ? {lost_q, header_seq_q} : '0;
    end
    if (local1_valid_q) begin
      local2_lid_q    <= local1_lid_q;
      local2_past_q   <= local1_past_q;
      local2_header_q <= local1_header_q;
    end
  end

  always_comb begin
    local2_data = '0;
    if (!local2_past_q) begin
      case (local2_lid_q)
        LID_ERROR:      local2_data = error_beat_data;
        LID_SMART:      local2_data = smart_beat_data;
        LID_CHUNK_NOTE: local2_data = local2_header_q;
        default:        local2_data = '0;
      endcase
    end
  end

  // IN-FLIGHT QUEUES
  // A descriptor is queued at issue and every answer belongs to one still
  // queued, so the answer FIFOs never hold more than the descriptor FIFO
  // and never refuse a push.
  logic                           desc_out_valid;
  beat_desc_t                     desc_out;
  logic                           advance;
  logic                           local_out_valid;
  logic         [HOST_DATA_W-1:0] local_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic                           local_in_ready;
  logic         [    COUNT_W-1:0] local_count;
  logic                           note_in_ready;
  logic         [    COUNT_W-1:0] note_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           answer_valid_q;
  note_answer_t                   answer_q;
  logic                           note_out_valid;
  note_answer_t                   note_out_data;

  sm_fifo #(
      .WIDTH($bits(beat_desc_t)),
      .DEPTH(LOG_BEAT_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_out_valid),
      .out_ready(advance),
      .out_data (desc_out),
      .count    (desc_count)
  );

  sm_fifo #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(LOG_BEAT_DEPTH)
  ) u_local_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (local2_valid_q),
      .in_ready (local_in_ready),
      .in_data  (local2_data),
      .out_valid(local_out_valid),
      .out_ready(advance && !desc_out.note),
      .out_data (local_out_data),
      .count    (local_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= note_answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (note_answer_valid) begin
      answer_q <= '{never_written: note_answer.seq == '0, note: note_answer};
    end
  end

  sm_fifo #(
      .WIDTH($bits(note_answer_t)),
      .DEPTH(LOG_BEAT_DEPTH)
  ) u_note_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (answer_valid_q),
      .in_ready (note_in_ready),
      .in_data  (answer_q),
      .out_valid(note_out_valid),
      .out_ready(advance && desc_out.note && desc_out.last),
      .out_data (note_out_data),
      .count    (note_count)
  );

  // OUTPUT
  logic                   source_ready;
  logic                   entry_empty;
  logic [            7:0] entry_state;
  logic [HOST_DATA_W-1:0] entry_data;
  logic [HOST_DATA_W-1:0] out_data_q;

  assign source_ready = desc_out.note ? note_out_valid : local_out_valid;
  assign advance      = desc_out_valid && source_ready && (!beat_valid_q || beat_ready);
  assign entry_empty  = !desc_out.written || note_out_data.never_written;

  always_comb begin
    case (note_out_data.note.state)
      CHUNK_FREE:   entry_state = 8'h01;
      CHUNK_CLOSED: entry_state = 8'h02;
      CHUNK_OPEN:   entry_state = 8'h04;
      default:      entry_state = 8'h08;
    endcase
  end

  always_comb begin
    entry_data = '0;
    if (!entry_empty) begin
      if (!desc_out.half) begin
        entry_data[63:0]   = note_out_data.note.seq;
        entry_data[127:64] = 64'({note_out_data.note.chunk, SECTOR_W'(0)});
      end else begin
        entry_data[7:0]   = entry_state;
        entry_data[15:8]  = 8'(note_out_data.note.cause);
        entry_data[95:64] = NOTE_NSID;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (advance) begin
      beat_valid_q <= 1'b1;
    end else if (beat_ready) begin
      beat_valid_q <= 1'b0;
    end
  end

  // The data register loads whenever it is free, so its enable does not
  // wait for the FIFO heads. A load without a beat is never shown.
  always_ff @(posedge clk) begin
    if (!beat_valid_q || beat_ready) begin
      out_data_q <= desc_out.note ? entry_data : local_out_data;
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat       = out_data_q;

endmodule
