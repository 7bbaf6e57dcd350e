// Ring of the last chunks taken offline without a host request.
module sm_chunk_note
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,

    input logic                             note_valid,
    input logic           [CHUNK_IDX_W-1:0] note_chunk,
    input sm_note_cause_e                   note_cause,

    output logic [63:0] note_seq,  // newest entry, 0 for none

    input  logic                  read_valid,
    input  logic [NOTE_IDX_W-1:0] read_idx,
    output logic                  read_ready,

    output logic           answer_valid,  // one cycle after the request
    output sm_chunk_note_t answer
);

  typedef struct packed {
    logic [63:0]            seq;
    logic [CHUNK_IDX_W-1:0] chunk;
    sm_note_cause_e         cause;
  } note_word_t;

  localparam int NOTE_WORD_W = $bits(note_word_t);

  logic       [          31:0] seq_low_q;
  logic       [          31:0] seq_high_q;
  logic                        low_full_q;  // low half of the newest number all ones
  logic       [NOTE_DEPTH-1:0] written_q;
  logic                        read_take;
  logic       [NOTE_IDX_W-1:0] write_slot;
  note_word_t                  write_word;
  note_word_t                  ram_word;
  logic                        answer_valid_q;
  logic                        answer_written_q;
  logic                        answer_forward_q;
  note_word_t                  forward_word_q;
  note_word_t                  answer_word;

  // RING WRITE
  // The entry with sequence number n sits in slot (n - 1) mod 64, so the
  // slot of the next entry is the low bits of the newest number. The number
  // counts in two halves with the carry between them kept in a flop, because
  // one 64-bit increment missed the cycle.
  assign write_slot       = seq_low_q[NOTE_IDX_W-1:0];
  assign write_word.seq   = {seq_high_q + 32'(low_full_q), seq_low_q + 32'd1};
  assign write_word.chunk = note_chunk;
  assign write_word.cause = note_cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_low_q  <= '0;
      seq_high_q <= '0;
      low_full_q <= 1'b0;
      written_q  <= '0;
    end else if (note_valid) begin
      seq_low_q             <= write_word.seq[31:0];
      seq_high_q            <= write_word.seq[63:32];
      low_full_q            <= (seq_low_q == 32'hFFFF_FFFE);
      written_q[write_slot] <= 1'b1;
    end
  end

  assign note_seq = {seq_high_q, seq_low_q};

  sm_ram_1r1w #(
      .DEPTH(NOTE_DEPTH),
      .WIDTH(NOTE_WORD_W)
  ) u_ring (
      .clk    (clk),
      .rd_en  (read_take),
      .rd_addr(read_idx),
      .rd_data(ram_word),
      .wr_en  (note_valid),
      .wr_addr(write_slot),
      .wr_data(write_word)
  );

  // READ PORT
  // An answer holds every entry written up to the cycle of its request. The
  // RAM returns the old word when the same slot is written in that cycle,
  // so the new word is forwarded.
  assign read_ready = live;
  assign read_take  = read_valid && live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= read_take;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      answer_written_q <= written_q[read_idx] || (note_valid && (write_slot == read_idx));
      answer_forward_q <= note_valid && (write_slot == read_idx);
      forward_word_q   <= write_word;
    end
  end

  assign answer_word  = answer_forward_q ? forward_word_q : ram_word;
  assign answer_valid = answer_valid_q;

  always_comb begin
    answer = '0;
    if (answer_written_q) begin
      answer.seq   = answer_word.seq;
      answer.chunk = answer_word.chunk;
      answer.state = CHUNK_OFFLINE;
      answer.cause = answer_word.cause;
    end
  end

endmodule
