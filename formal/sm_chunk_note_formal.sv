// Proof harness of the notification ring: sequence numbers, slots and read answers.
module sm_chunk_note_formal
  import sm_pkg::*;
#(
    parameter bit FREE_START = 1'b0  // start from any state the helpers allow
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                             live,
    input logic                             note_valid,
    input logic           [CHUNK_IDX_W-1:0] note_chunk,
    input sm_note_cause_e                   note_cause,
    input logic                             read_valid,
    input logic           [ NOTE_IDX_W-1:0] read_idx
);

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = FREE_START || !first_q;

  // CONTRACT
  // A chunk goes offline at most once between two resets, so the count
  // never comes near 2^64 and the number never wraps.
  logic [63:0] notes_q;

  always_comb begin
    if (note_valid) begin
      assume (notes_q != '1);
      assume (note_cause != NOTE_EMPTY);
    end
  end

  // UNIT
  logic           [63:0] note_seq;
  logic                  read_ready;
  logic                  answer_valid;
  sm_chunk_note_t        answer;

  sm_chunk_note u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .note_valid  (note_valid),
      .note_chunk  (note_chunk),
      .note_cause  (note_cause),
      .note_seq    (note_seq),
      .read_valid  (read_valid),
      .read_idx    (read_idx),
      .read_ready  (read_ready),
      .answer_valid(answer_valid),
      .answer      (answer)
  );

  // SPECIFICATION COUNT
  // Entry n sits in slot (n - 1) mod 64, so the newest entry of slot i
  // is the highest n up to the count with that slot, if any.
  logic [63:0] notes_next;

  assign notes_next = notes_q + 64'(note_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notes_q <= '0;
    end else begin
      notes_q <= notes_next;
    end
  end

  function automatic logic [63:0] newest_in_slot(input logic [63:0] count,
                                                 input logic [NOTE_IDX_W-1:0] slot);
    logic [NOTE_IDX_W-1:0] back;
    back = NOTE_IDX_W'(count) - 1'b1 - slot;
    return (count > 64'(slot)) ? count - 64'(back) : '0;
  endfunction

  logic                  asked_q;
  logic [          63:0] asked_seq_q;
  logic [NOTE_IDX_W-1:0] asked_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
    end else begin
      asked_q <= read_valid && read_ready;
    end
  end

  always_ff @(posedge clk) begin
    asked_seq_q <= newest_in_slot(notes_next, read_idx);
    asked_idx_q <= read_idx;
  end

  // HELPERS
  // One slot, chosen freely, is watched. It holds its newest entry, and it
  // is marked written exactly when an entry has reached it. Every slot is
  // some watched slot, so the answers of all slots follow.
  localparam int WORD_W = 64 + CHUNK_IDX_W + $bits(sm_note_cause_e);

  logic [NOTE_IDX_W-1:0] watch;  // no initial value, so any slot
  logic [          63:0] watch_seq;

  assign watch_seq = u_dut.u_ring.g_model.mem[watch][WORD_W-1-:64];

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  localparam int HELPERS = 5;

  logic [HELPERS-1:0] helpers;

  assign helpers = {
    u_dut.low_full_q == (u_dut.seq_low_q == '1),
    u_dut.written_q[watch] == (notes_q > 64'(watch)),
    (notes_q <= 64'(watch)) || (watch_seq == newest_in_slot(notes_q, watch)),
    !asked_q || (asked_idx_q != watch) || (u_dut.answer_written_q == (asked_seq_q != '0)),
    !asked_q || !u_dut.answer_forward_q || (u_dut.forward_word_q.seq == asked_seq_q)
  };

  always_comb begin
    if (rst_n) begin
      if (FREE_START && first_q) begin
        assume (&helpers);
        assume (note_seq == notes_q);
      end else begin
        for (int k = 0; k < HELPERS; k++) begin
          assert (helpers[k]);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !(FREE_START && first_q)) begin
      assert (note_seq == notes_q);
      if (note_valid) begin
        assert (u_dut.write_slot == NOTE_IDX_W'(notes_q));
        assert (u_dut.write_word.seq == notes_q + 64'd1);
      end
      assert (answer_valid == asked_q);
      if (answer_valid && (asked_idx_q == watch)) begin
        assert (answer.seq == asked_seq_q);
        if (asked_seq_q == '0) begin
          assert (answer == '0);
        end else begin
          assert (answer.state == CHUNK_OFFLINE);
        end
      end
    end
  end

  // COVERS
  // From a free start: entries 65,536 and 2^32 are added and then read
  // back from their slots.
  logic wrote_16_q = 1'b0;
  logic wrote_32_q = 1'b0;

  always_ff @(posedge clk) begin
    if (note_valid && (notes_q == 64'h0000_0000_0000_FFFF)) begin
      wrote_16_q <= 1'b1;
    end
    if (note_valid && (notes_q == 64'h0000_0000_FFFF_FFFF)) begin
      wrote_32_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      cover (wrote_16_q && answer_valid && (answer.seq == 64'h0000_0000_0001_0000));
      cover (wrote_32_q && answer_valid && (answer.seq == 64'h0000_0001_0000_0000));
    end
  end

endmodule
