// Two read codeword buffers: bus words in, erased check, whole codewords to the decoder.
module sm_chan_rdbuf
  import sm_pkg::*;
  import sm_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [7:0] erased_limit,

    // FROM THE BUS SEQUENCER
    input  logic                       xfer_start,
    input  sm_cw_meta_t                xfer_meta,
    input  logic        [CW_CNT_W-1:0] xfer_ncw,
    input  logic                       word_valid,
    input  logic        [        15:0] word,
    output logic        [  FREE_W-1:0] free,
    output logic                       cw_room,     // a whole codeword fits, a cycle late

    // TO THE DECODER
    output logic               dec_valid,
    output logic        [63:0] dec_data,
    output logic               dec_last,
    output sm_cw_meta_t        dec_meta,
    input  logic               dec_ready,

    output logic empty
);

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_FILL,
    BUF_FULL,
    BUF_DRAIN
  } buf_state_e;

  localparam int ZERO_W = $clog2(CW_BYTES * 8 + 1);
  localparam int OUT_W = 65;
  localparam int OUT_DEPTH = 3;
  localparam logic [CW_WORD_W-1:0] LAST_WORD = CW_WORD_W'(CW_WORDS - 1);
  localparam logic [CW_BEAT_W:0] BEATS = (CW_BEAT_W + 1)'(CW_BEATS64);

  buf_state_e  [           1:0] state_q;
  sm_cw_meta_t [           1:0] meta_q;

  // WRITE SIDE
  logic                         wr_buf_q;
  logic        [ CW_WORD_W-1:0] word_idx_q;
  logic        [  CW_CNT_W-1:0] cw_idx_q;
  logic        [          47:0] beat_q;  // first three words of the beat
  sm_cw_meta_t                  base_q;
  logic        [  CW_CNT_W-1:0] ncw_q;
  logic        [          63:0] wr_beat;
  logic                         wr_en;
  logic        [BUF_ADDR_W-1:0] wr_addr;
  logic                         cw_first;
  logic                         cw_last;
  logic        [           1:0] word_pos;

  assign word_pos = word_idx_q[1:0];
  assign cw_first = word_valid && (word_idx_q == '0);
  assign cw_last  = word_valid && (word_idx_q == LAST_WORD);

  always_comb begin
    wr_beat = {16'h0, beat_q};
    case (word_pos)
      2'd0:    wr_beat = {48'h0, word};
      2'd1:    wr_beat = {32'h0, word, beat_q[15:0]};
      2'd2:    wr_beat = {16'h0, word, beat_q[31:0]};
      default: wr_beat = {word, beat_q};
    endcase
  end

  assign wr_en   = word_valid && ((word_pos == 2'd3) || cw_last);
  assign wr_addr = buffer_base(wr_buf_q) + BUF_ADDR_W'(word_idx_q[CW_WORD_W-1:2]);

  function automatic logic [BUF_ADDR_W-1:0] buffer_base(input logic which);
    return which ? BUF_ADDR_W'(CW_BEATS64) : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_buf_q   <= 1'b0;
      word_idx_q <= '0;
      cw_idx_q   <= '0;
    end else begin
      if (xfer_start) begin
        cw_idx_q <= '0;
      end
      if (word_valid) begin
        if (cw_last) begin
          word_idx_q <= '0;
          wr_buf_q   <= !wr_buf_q;
          cw_idx_q   <= cw_idx_q + 1'b1;
        end else begin
          word_idx_q <= word_idx_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xfer_start) begin
      base_q <= xfer_meta;
      ncw_q  <= xfer_ncw;
    end
    if (word_valid) begin
      beat_q <= wr_beat[47:0];
    end
  end

  // ERASED CHECK
  // Zero bits are counted 16 a cycle as the words arrive, then summed in a
  // second stage, so the codeword is known erased two cycles after its end.
  logic              count_valid_q;
  logic              count_first_q;
  logic              count_last_q;
  logic              count_buf_q;
  logic [       4:0] count_zeros_q;
  logic [ZERO_W-1:0] zeros_q;
  logic [ZERO_W-1:0] zeros_sum;
  logic              total_valid_q;
  logic              total_buf_q;
  logic [ZERO_W-1:0] total_q;
  logic [       4:0] word_zeros;

  always_comb begin
    word_zeros = '0;
    for (int i = 0; i < 16; i++) begin
      word_zeros = word_zeros + 5'(!word[i]);
    end
  end

  assign zeros_sum = (count_first_q ? '0 : zeros_q) + ZERO_W'(count_zeros_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      count_valid_q <= word_valid;
      total_valid_q <= count_valid_q && count_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      count_zeros_q <= word_zeros;
      count_first_q <= cw_first;
      count_last_q  <= cw_last;
      count_buf_q   <= wr_buf_q;
    end
    if (count_valid_q) begin
      zeros_q <= zeros_sum;
    end
    if (count_valid_q && count_last_q) begin
      total_q     <= zeros_sum;
      total_buf_q <= count_buf_q;
    end
  end

  // BUFFER STATE AND METADATA
  logic               rd_buf_q;
  logic               out_pop;
  logic               out_last;
  logic [ENTRY_W-1:0] cw_entry;

  assign cw_entry = base_q.entry + ENTRY_W'(cw_idx_q[CW_CNT_W-1:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {BUF_EMPTY, BUF_EMPTY};
    end else begin
      if (cw_first) begin
        state_q[wr_buf_q] <= BUF_FILL;
      end
      if (total_valid_q) begin
        state_q[total_buf_q] <= BUF_FULL;
      end
      if (state_q[rd_buf_q] == BUF_FULL) begin
        state_q[rd_buf_q] <= BUF_DRAIN;
      end
      if (out_pop && out_last) begin
        state_q[rd_buf_q] <= BUF_EMPTY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cw_first) begin
      meta_q[wr_buf_q]        <= base_q;
      meta_q[wr_buf_q].entry  <= cw_entry;
      meta_q[wr_buf_q].cw     <= cw_idx_q[1:0];
      meta_q[wr_buf_q].last   <= (cw_idx_q == ncw_q - 1'b1);
      meta_q[wr_buf_q].erased <= 1'b0;
    end
    if (total_valid_q) begin
      meta_q[total_buf_q].erased <= (total_q <= ZERO_W'(erased_limit));
    end
  end

  // ROOM FOR THE BUS
  logic [FREE_W-1:0] current_room;

  always_comb begin
    if (word_idx_q == '0) begin
      current_room = (state_q[wr_buf_q] == BUF_EMPTY) ? FREE_W'(CW_WORDS) : '0;
    end else begin
      current_room = FREE_W'(CW_WORDS) - FREE_W'(word_idx_q);
    end
  end

  assign free = current_room
              + (((current_room != '0) && (state_q[!wr_buf_q] == BUF_EMPTY)) ? FREE_W'(CW_WORDS) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_room <= 1'b0;
    end else begin
      cw_room <= (free >= FREE_W'(CW_WORDS));
    end
  end

  // DRAIN TO THE DECODER
  // Beats are read one cycle ahead into a three-entry output queue, so a
  // codeword streams back to back whenever the decoder is ready.
  logic [   CW_BEAT_W:0] rd_beat_q;
  logic                  rd_pending_q;
  logic                  rd_last_q;
  logic                  rd_en;
  logic [BUF_ADDR_W-1:0] rd_addr;
  logic [          63:0] rd_data;
  logic [           1:0] out_count;
  logic                  out_valid;
  logic [     OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  out_in_ready;  // room is checked before each read
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_en   = (state_q[rd_buf_q] == BUF_DRAIN) && (rd_beat_q != BEATS)
                && ((3'(out_count) + 3'(rd_pending_q)) < 3'(OUT_DEPTH));
  assign rd_addr = buffer_base(rd_buf_q) + BUF_ADDR_W'(rd_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_q     <= 1'b0;
      rd_beat_q    <= '0;
      rd_pending_q <= 1'b0;
      rd_last_q    <= 1'b0;
    end else begin
      rd_pending_q <= rd_en;
      rd_last_q    <= rd_en && (rd_beat_q == BEATS - 1'b1);
      if (rd_en) begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
      if (out_pop && out_last) begin
        rd_buf_q  <= !rd_buf_q;
        rd_beat_q <= '0;
      end
    end
  end

  sm_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(64)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_beat)
  );

  sm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_pending_q),
      .in_ready (out_in_ready),
      .in_data  ({rd_last_q, rd_data}),
      .out_valid(out_valid),
      .out_ready(dec_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_pop   = out_valid && dec_ready;
  assign out_last  = out_data[64];
  assign dec_valid = out_valid;
  assign dec_data  = out_data[63:0];
  assign dec_last  = out_last;
  assign dec_meta  = meta_q[rd_buf_q];
  assign empty     = (state_q == {BUF_EMPTY, BUF_EMPTY}) && (word_idx_q == '0);

endmodule
