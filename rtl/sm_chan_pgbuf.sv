// Two program codeword buffers: encode requests ahead of the bus, words out to the data phase.
module sm_chan_pgbuf
  import sm_pkg::*;
  import sm_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PROGRAM STREAM OWNERSHIP
    input logic [DIES_PER_CHANNEL-1:0] stream_req,
    input sm_op_t [DIES_PER_CHANNEL-1:0] die_op,
    input sm_op_pair_t [DIES_PER_CHANNEL-1:0] die_pair,
    output logic [DIES_PER_CHANNEL-1:0] stream_grant,

    // ENCODER
    output logic               enc_valid,
    output sm_enc_req_t        enc_req,
    input  logic               enc_ready,
    input  logic               enc_data_valid,
    input  logic        [63:0] enc_data,
    input  logic               enc_data_last,
    output logic               enc_data_ready,

    // TO THE BUS SEQUENCER
    output logic             head_ready,
    output logic [LUN_W-1:0] head_lun,
    output logic             word_valid,
    output logic [     15:0] word,
    input  logic             word_take,

    output logic empty
);

  localparam int D = DIES_PER_CHANNEL;
  localparam int CW_PER_WL = PAGES_PER_WL * SECTORS_PER_PAGE * CW_PER_SECTOR;  // 48
  localparam int REQ_W = $clog2(2 * CW_PER_WL);
  localparam int OUT_W = 65;
  localparam int OUT_DEPTH = 3;
  localparam logic [CW_BEAT_W:0] BEATS = (CW_BEAT_W + 1)'(CW_BEATS64);

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_WAIT,   // requested from the encoder
    BUF_FULL,
    BUF_DRAIN
  } buf_state_e;

  buf_state_e [1:0]            state_q;
  logic       [1:0][LUN_W-1:0] lun_q;

  function automatic logic [BUF_ADDR_W-1:0] buffer_base(input logic which);
    return which ? BUF_ADDR_W'(CW_BEATS64) : '0;
  endfunction

  // STREAM OWNER
  // One program op at a time has its 48 codewords requested, in bus order.
  // A pair has 96, its two ops taking turns every 16 codewords (one page).
  // A record op has three, the first codeword of each page.
  logic                       owner_valid_q;
  logic           [LUN_W-1:0] owner_lun_q;
  logic           [ OP_W-1:0] owner_op_q;
  logic                       owner_pair_q;
  logic                       owner_record_q;
  logic           [ OP_W-1:0] owner_partner_q;
  logic           [REQ_W-1:0] owner_last;
  sm_enc_source_e             owner_source_q;
  logic           [REQ_W-1:0] req_count_q;
  logic                       alloc_q;
  logic                       claim;
  logic           [LUN_W-1:0] claim_lun;
  logic                       claim_record;
  logic                       enc_take;

  always_comb begin
    claim     = 1'b0;
    claim_lun = '0;
    for (int d = D - 1; d >= 0; d--) begin
      if (stream_req[d]) begin
        claim     = !owner_valid_q;
        claim_lun = LUN_W'(d);
      end
    end
  end

  // The selects read copies padded to a power of two, so that no index can
  // pass the end of a one-die channel's tables.
  sm_op_t      [(1<<LUN_W)-1:0] op_slots;
  sm_op_pair_t [(1<<LUN_W)-1:0] pair_slots;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_op_t                       claim_op;  // its id, destination and chunk are read
  /* verilator lint_on UNUSEDSIGNAL */
  sm_op_pair_t                  claim_pair;

  always_comb begin
    op_slots          = '0;
    pair_slots        = '0;
    op_slots[D-1:0]   = die_op;
    pair_slots[D-1:0] = die_pair;
  end

  assign claim_op = op_slots[claim_lun];
  assign claim_pair = pair_slots[claim_lun];
  assign claim_record = (claim_op.dest == DEST_MEDIA)
                     && (claim_op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));

  always_comb begin
    stream_grant = '0;
    if (claim) begin
      stream_grant[claim_lun] = 1'b1;
    end
  end

  assign enc_valid      = owner_valid_q && (state_q[alloc_q] == BUF_EMPTY);
  assign enc_req.source = owner_source_q;

  always_comb begin
    if (owner_pair_q) begin
      owner_last = REQ_W'(2 * CW_PER_WL - 1);
    end else if (owner_record_q) begin
      owner_last = REQ_W'(PAGES_PER_WL - 1);
    end else begin
      owner_last = REQ_W'(CW_PER_WL - 1);
    end
  end

  // Media programs are never paired, so the source holds for both ops.
  always_comb begin
    enc_req.op    = owner_op_q;
    enc_req.index = req_count_q[5:2];
    enc_req.cw    = req_count_q[1:0];
    if (owner_pair_q) begin
      enc_req.op    = req_count_q[4] ? owner_partner_q : owner_op_q;
      enc_req.index = {req_count_q[6:5], req_count_q[3:2]};
    end else if (owner_record_q) begin
      enc_req.index = {req_count_q[1:0], 2'b00};
      enc_req.cw    = '0;
    end
  end

  assign enc_take = enc_valid && enc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q  <= 1'b0;
      owner_pair_q   <= 1'b0;
      owner_record_q <= 1'b0;
      owner_lun_q    <= '0;
      req_count_q    <= '0;
      alloc_q        <= 1'b0;
    end else begin
      if (claim) begin
        owner_valid_q  <= 1'b1;
        owner_pair_q   <= claim_pair.valid;
        owner_record_q <= claim_record;
        owner_lun_q    <= claim_lun;
        req_count_q    <= '0;
      end else if (enc_take) begin
        alloc_q     <= !alloc_q;
        req_count_q <= req_count_q + 1'b1;
        if (req_count_q == owner_last) begin
          owner_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      owner_op_q      <= claim_op.id;
      owner_partner_q <= claim_pair.id;
      if (claim_op.dest != DEST_MEDIA) begin
        owner_source_q <= ENC_SRC_BUFFER;
      end else if (claim_record) begin
        owner_source_q <= ENC_SRC_RECORD;
      end else begin
        owner_source_q <= ENC_SRC_ZERO;
      end
    end
  end

  // FILL FROM THE ENCODER
  // A request is made only into an empty buffer, so data is always taken.
  logic                  fill_q;
  logic [ CW_BEAT_W-1:0] fill_beat_q;
  logic                  fill_end;
  logic [BUF_ADDR_W-1:0] wr_addr;

  assign enc_data_ready = 1'b1;
  assign fill_end       = enc_data_valid && (enc_data_last || (fill_beat_q == CW_BEAT_W'(CW_BEATS64 - 1)));
  assign wr_addr = buffer_base(fill_q) + BUF_ADDR_W'(fill_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 1'b0;
      fill_beat_q <= '0;
    end else if (enc_data_valid) begin
      if (fill_end) begin
        fill_q      <= !fill_q;
        fill_beat_q <= '0;
      end else begin
        fill_beat_q <= fill_beat_q + 1'b1;
      end
    end
  end

  // BEAT READER
  logic                  read_buf_q;
  logic [   CW_BEAT_W:0] read_beat_q;
  logic                  read_pending_q;
  logic                  read_last_q;
  logic                  rd_en;
  logic [BUF_ADDR_W-1:0] rd_addr;
  logic [          63:0] rd_data;
  logic [           1:0] out_count;
  logic                  out_valid;
  logic                  out_pop;
  logic [     OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  out_in_ready;  // room is checked before each read
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_en = ((state_q[read_buf_q] == BUF_FULL)
                  || ((state_q[read_buf_q] == BUF_DRAIN) && (read_beat_q != '0)))
              && (read_beat_q != BEATS)
              && ((3'(out_count) + 3'(read_pending_q)) < 3'(OUT_DEPTH));
  assign rd_addr = buffer_base(read_buf_q) + BUF_ADDR_W'(read_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buf_q     <= 1'b0;
      read_beat_q    <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= rd_en;
      read_last_q    <= rd_en && (read_beat_q == BEATS - 1'b1);
      if (rd_en) begin
        if (read_beat_q == BEATS - 1'b1) begin
          read_buf_q  <= !read_buf_q;
          read_beat_q <= '0;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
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
      .wr_en  (enc_data_valid),
      .wr_addr(wr_addr),
      .wr_data(enc_data)
  );

  sm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (out_in_ready),
      .in_data  ({read_last_q, rd_data}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_data),
      .count    (out_count)
  );

  // WORD SHIFTER
  logic        shift_valid_q;
  logic [63:0] shift_data_q;
  logic [ 2:0] shift_left_q;
  logic        shift_last_q;
  logic        beat_done;
  logic        cons_q;

  assign word_valid = shift_valid_q;
  assign word       = shift_data_q[15:0];
  assign beat_done  = word_take && (shift_left_q == 3'd1);
  assign out_pop    = out_valid && (!shift_valid_q || beat_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      shift_left_q  <= '0;
      shift_last_q  <= 1'b0;
      cons_q        <= 1'b0;
    end else begin
      if (beat_done && shift_last_q) begin
        cons_q <= !cons_q;
      end
      if (out_pop) begin
        shift_valid_q <= 1'b1;
        shift_left_q  <= out_data[64] ? 3'd3 : 3'd4;
        shift_last_q  <= out_data[64];
      end else if (beat_done) begin
        shift_valid_q <= 1'b0;
      end else if (word_take) begin
        shift_left_q <= shift_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      shift_data_q <= out_data[63:0];
    end else if (word_take) begin
      shift_data_q <= shift_data_q >> 16;
    end
  end

  // BUFFER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {BUF_EMPTY, BUF_EMPTY};
      lun_q   <= '0;
    end else begin
      if (enc_take) begin
        state_q[alloc_q] <= BUF_WAIT;
        lun_q[alloc_q]   <= owner_lun_q;
      end
      if (fill_end) begin
        state_q[fill_q] <= BUF_FULL;
      end
      if (rd_en && state_q[read_buf_q] == BUF_FULL) begin
        state_q[read_buf_q] <= BUF_DRAIN;
      end
      if (beat_done && shift_last_q) begin
        state_q[cons_q] <= BUF_EMPTY;
      end
    end
  end

  assign head_ready = (state_q[cons_q] == BUF_FULL) || (state_q[cons_q] == BUF_DRAIN);
  assign head_lun   = lun_q[cons_q];
  assign empty      = !owner_valid_q && (state_q == {BUF_EMPTY, BUF_EMPTY});

endmodule
