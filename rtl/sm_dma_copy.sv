// Copy writer: corrected copy codewords into their destination slots, and cancels for failed sources.
module sm_dma_copy
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // destination slots from sm_vector
    input  logic          dest_valid,
    input  sm_copy_dest_t dest,
    output logic          dest_ready,

    // sources that failed for good, from sm_recover
    input  logic          fail_valid,
    input  sm_copy_fail_t fail,
    output logic          fail_ready,

    // codewords, one stream per decoder
    input  logic        [NUM_DECODERS-1:0]                  cw_valid,
    input  sm_cw_meta_t [NUM_DECODERS-1:0]                  cw_meta,
    input  logic        [NUM_DECODERS-1:0][DRAM_DATA_W-1:0] cw_data,
    input  logic        [NUM_DECODERS-1:0]                  cw_last,
    output logic        [NUM_DECODERS-1:0]                  cw_ready,

    // destination writes to sm_wbuf
    output logic        wr_valid,
    output sm_dram_wr_t wr_beat,
    input  logic        wr_ready,

    // one completion unit per codeword taken
    output logic          unit_valid,
    output sm_xfer_done_t unit,
    input  logic          unit_ready,

    output logic idle
);

  localparam int DEC_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;
  localparam int ROW_ADDR_W = TAG_W + ENTRY_W;
  localparam int CW_BEAT_W = 6;  // 64 beats a codeword

  // INPUT SLICES
  // Records and failures are taken into slices, so that their ready comes
  // from a flop and not from the pick.
  logic          dest_head_valid;
  logic          dest_head_ready;
  sm_copy_dest_t dest_head;
  logic          fail_head_valid;
  logic          fail_head_ready;
  sm_copy_fail_t fail_head;

  sm_skid #(
      .WIDTH($bits(sm_copy_dest_t))
  ) u_dest_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dest_valid),
      .in_ready (dest_ready),
      .in_data  (dest),
      .out_valid(dest_head_valid),
      .out_ready(dest_head_ready),
      .out_data (dest_head)
  );

  sm_skid #(
      .WIDTH($bits(sm_copy_fail_t))
  ) u_fail_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fail_valid),
      .in_ready (fail_ready),
      .in_data  (fail),
      .out_valid(fail_head_valid),
      .out_ready(fail_head_ready),
      .out_data (fail_head)
  );

  // One row per tag and entry. A codeword is written once, and a repeat from
  // a retry pass is drained, so the write that completes the row carries the
  // fill's last flag and nothing lands after it. A failed source cancels the
  // fill once every codeword that did decode has been written.
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [CW_PER_SECTOR-1:0] written;
    logic                     failed;
    logic [CW_PER_SECTOR-1:0] good;
  } row_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_DECIDE,
    ST_STREAM,
    ST_CANCEL
  } state_e;

  state_e                     state_q;
  logic                       is_cw_q;  // the event is a codeword, else a failure
  logic   [        DEC_W-1:0] decoder_q;
  logic   [        TAG_W-1:0] tag_q;
  logic   [      ENTRY_W-1:0] entry_q;
  logic   [              1:0] cw_q;
  logic   [CW_PER_SECTOR-1:0] fail_good_q;
  logic                       write_q;  // codeword goes to the slot, else drained
  logic                       full_q;  // it completes the slot
  logic                       cancel_q;  // a cancel follows
  logic   [       SLOT_W-1:0] slot_q;
  logic   [    CW_BEAT_W-1:0] beat_q;

  // EVENT PICK
  // Slot records first, then failures, then codewords round robin. A
  // codeword is picked only with room for its unit report.
  logic   [ NUM_DECODERS-1:0] cw_grant;
  logic   [        DEC_W-1:0] cw_index;
  logic                       cw_any;
  logic                       unit_room;
  logic                       pick_dest;
  logic                       pick_fail;
  logic                       pick_cw;

  sm_rr_arb #(
      .N(NUM_DECODERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ((state_q == ST_IDLE) ? cw_valid : '0),
      .advance    (pick_cw),
      .grant      (cw_grant),
      .grant_index(cw_index),
      .grant_valid(cw_any)
  );

  // The decoder numbers are always below NUM_DECODERS. Codes past it read the
  // last decoder, so that the reads stay inside the vectors of a one-decoder
  // build.
  function automatic logic [DEC_W-1:0] decoder_bounded(input logic [DEC_W-1:0] index);
    if (NUM_DECODERS == 1) return '0;
    return (index >= DEC_W'(NUM_DECODERS - 1)) ? DEC_W'(NUM_DECODERS - 1) : index;
  endfunction

  logic [      TAG_W-1:0] granted_tag;  // of the decoder picked next
  logic [    ENTRY_W-1:0] granted_entry;
  logic [            1:0] granted_cw;
  logic                   current_valid;
  logic                   current_last;
  logic [DRAM_DATA_W-1:0] current_data;

  assign granted_tag = cw_meta[decoder_bounded(cw_index)].tag;
  assign granted_entry = cw_meta[decoder_bounded(cw_index)].entry;
  assign granted_cw = cw_meta[decoder_bounded(cw_index)].cw;
  assign current_valid = cw_valid[decoder_bounded(decoder_q)];
  assign current_last = cw_last[decoder_bounded(decoder_q)];
  assign current_data = cw_data[decoder_bounded(decoder_q)];

  assign pick_dest = (state_q == ST_IDLE) && dest_head_valid;
  assign pick_fail = (state_q == ST_IDLE) && !dest_head_valid && fail_head_valid;
  assign dest_head_ready = pick_dest;
  assign fail_head_ready = pick_fail;

  assign pick_cw = (state_q == ST_IDLE) && !dest_head_valid && !fail_head_valid
                && cw_any && unit_room;

  // ROW TABLE
  // The rows sit on one-port RAM. The sequence never reads and writes them
  // in one cycle: a destination record is written only at the pick, which
  // then takes no event, the row is read at the pick of an event and written
  // back in ST_DECIDE, and the next pick follows that write.
  row_t                  row_rd;
  row_t                  row_rd_q;  // read data, registered in ST_READ
  row_t                  row_new;
  row_t                  row_dest;
  logic                  row_rd_en;
  logic                  row_wr_en;
  logic [ROW_ADDR_W-1:0] row_addr;
  row_t                  row_wr_data;

  assign row_rd_en = pick_fail || pick_cw;
  assign row_dest = '{slot: dest_head.slot, written: '0, failed: 1'b0, good: '0};
  assign row_wr_en = pick_dest || (state_q == ST_DECIDE);
  assign row_wr_data = pick_dest ? row_dest : row_new;

  always_comb begin
    row_addr = {tag_q, entry_q};
    if (pick_dest) begin
      row_addr = {dest_head.tag, dest_head.entry};
    end else if (pick_fail) begin
      row_addr = {fail_head.tag, fail_head.entry};
    end else if (pick_cw) begin
      row_addr = {granted_tag, granted_entry};
    end
  end

  sm_ram_sp #(
      .DEPTH(NUM_TAGS * MAX_ENTRIES),
      .WIDTH($bits(row_t))
  ) u_rows (
      .clk  (clk),
      .en   (row_rd_en || row_wr_en),
      .we   (row_wr_en),
      .addr (row_addr),
      .wdata(row_wr_data),
      .rdata(row_rd)
  );

  always_ff @(posedge clk) begin
    if (state_q == ST_READ) begin
      row_rd_q <= row_rd;
    end
  end

  // DECISION
  logic [CW_PER_SECTOR-1:0] cw_bit;
  logic                     cw_write;
  logic                     cw_full;
  logic                     cancel_now;

  assign cw_bit   = CW_PER_SECTOR'(1) << cw_q;
  assign cw_write = is_cw_q && !row_rd_q.written[cw_q];

  always_comb begin
    row_new = row_rd_q;
    if (is_cw_q) begin
      row_new.written = row_rd_q.written | cw_bit;
    end else begin
      row_new.failed = 1'b1;
      row_new.good   = fail_good_q;
    end
  end

  assign cw_full = cw_write && (row_new.written == '1);
  assign cancel_now = row_new.failed && ((row_new.written & row_new.good) == row_new.good)
                   && (!is_cw_q || cw_write);

  // SEQUENCE
  logic        cw_take;
  logic        stream_end;
  logic        beat_valid;  // into the write slice
  logic        beat_ready;
  sm_dram_wr_t beat;

  assign cw_take    = (state_q == ST_STREAM) && current_valid && (!write_q || beat_ready);
  assign stream_end = cw_take && current_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      beat_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_fail || pick_cw) begin
            state_q <= ST_READ;
          end
        end
        ST_READ:   state_q <= ST_DECIDE;
        ST_DECIDE: state_q <= is_cw_q ? ST_STREAM : (cancel_now ? ST_CANCEL : ST_IDLE);
        ST_STREAM: begin
          if (stream_end) begin
            state_q <= cancel_q ? ST_CANCEL : ST_IDLE;
          end
        end
        default: begin
          if (beat_ready) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
      if (cw_take) begin
        beat_q <= stream_end ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fail || pick_cw) begin
      is_cw_q     <= pick_cw;
      decoder_q   <= cw_index;
      tag_q       <= pick_fail ? fail_head.tag : granted_tag;
      entry_q     <= pick_fail ? fail_head.entry : granted_entry;
      cw_q        <= granted_cw;
      fail_good_q <= fail_head.good;
    end
    if (state_q == ST_DECIDE) begin
      write_q  <= cw_write;
      full_q   <= cw_full;
      cancel_q <= cancel_now;
      slot_q   <= row_rd_q.slot;
    end
  end

  // OUTPUTS
  always_comb begin
    cw_ready = '0;
    cw_ready[decoder_bounded(decoder_q)] = (state_q == ST_STREAM) && (!write_q || beat_ready);
  end

  assign beat_valid = ((state_q == ST_STREAM) && write_q && current_valid)
                   || (state_q == ST_CANCEL);

  always_comb begin
    beat = '{
        slot: slot_q,
        beat: {cw_q, beat_q},
        data: current_data,
        last: full_q && current_last,
        cancel: 1'b0
    };
    if (state_q == ST_CANCEL) begin
      beat = '{slot: slot_q, beat: '0, data: '0, last: 1'b1, cancel: 1'b1};
    end
  end

  // The beats pass a slice on their way out, which keeps the decoder's
  // stream and the buffer's ready apart.
  sm_skid #(
      .WIDTH($bits(sm_dram_wr_t))
  ) u_wr_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_data (wr_beat)
  );

  // UNIT REPORTS
  sm_xfer_done_t unit_in;
  logic [1:0] unit_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic unit_in_ready;  // room is checked at the pick
  /* verilator lint_on UNUSEDSIGNAL */

  assign unit_in = '{tag: tag_q, entry: entry_q, unit_count: 3'd1, error: 1'b0};

  sm_fifo #(
      .WIDTH($bits(sm_xfer_done_t)),
      .DEPTH(2)
  ) u_units (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_end),
      .in_ready (unit_in_ready),
      .in_data  (unit_in),
      .out_valid(unit_valid),
      .out_ready(unit_ready),
      .out_data (unit),
      .count    (unit_count)
  );

  // one codeword is in flight at most, so one free place is enough
  assign unit_room = (unit_count != 2'd2);
  assign idle      = (state_q == ST_IDLE) && !dest_valid && !fail_valid && !dest_head_valid
                  && !fail_head_valid && !wr_valid && (cw_valid == '0) && (unit_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{cw_grant, cw_meta};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
