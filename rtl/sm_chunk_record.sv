// Offline record of every die: its bitmap, its rebuild from the media and the record writes.
module sm_chunk_record
  import sm_pkg::*;
#(
    parameter int NUM_PU = 32,
    parameter int PU_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic scan_start,

    // RECORD BLOCKS FOUND BY THE REBUILD
    input logic            found_valid,
    input logic [PU_W-1:0] found_pu,
    input logic            found_plane,
    input logic [  WL_W:0] found_wl,      // programmed word lines, 0 to 64
    input logic            found_bad,     // factory marker set
    input logic            found_decoded, // first codeword of the last word line decoded

    // DECODED CODEWORDS PASSING TO SM_DMA
    input logic        [NUM_DECODERS-1:0]       dec_valid,
    input logic        [NUM_DECODERS-1:0][63:0] dec_data,
    input logic        [NUM_DECODERS-1:0]       dec_last,
    input sm_cw_meta_t [NUM_DECODERS-1:0]       dec_meta,

    // SCAN GATE AND LOOKUPS
    output logic [ NUM_PU-1:0] record_ready,
    input  logic               lookup_valid,
    input  logic [   PU_W-1:0] lookup_pu,
    input  logic [CHUNK_W-1:0] lookup_chunk,
    output logic               lookup_ready,
    output logic               answer_valid,
    output logic               answer_offline,

    // UNITS TIMED OUT SINCE RST_N
    input logic [NUM_PU-1:0] die_offline,

    // CHUNKS GONE OFFLINE
    input  logic               offline_valid,
    input  logic [   PU_W-1:0] offline_pu,
    input  logic [CHUNK_W-1:0] offline_chunk,
    output logic               offline_room,

    // RECORD OPS
    output logic       op_valid,
    output sm_op_t     op,
    input  logic       op_ready,
    input  logic       end_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_op_end_t op_end,     // only the status matters
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       end_ready,

    output logic [ RECORD_BITS-1:0] image,
    output logic [             7:0] image_generation,
    output logic [RECORD_UNITS-1:0] image_retired,
    output logic [      NUM_PU-1:0] retired,
    output logic                    idle
);

  localparam int ROWS = RECORD_BITS / 64;  // 16 rows of 64 bits per copy
  localparam int MASK_BEATS = RECORD_UNITS / 64;  // after the header beat
  localparam int LAST_BEAT = ROWS + MASK_BEATS;
  localparam int RECORD_CHUNK_W = $clog2(RECORD_BITS);
  localparam int WORD_ROWS = 4;
  localparam int WORD_BITS = 64 * WORD_ROWS;
  localparam int WORD_BIT_W = $clog2(WORD_BITS);
  localparam int WORDS = ROWS / WORD_ROWS;  // 4 words per copy
  localparam int MAP_WORD_W = $clog2(WORDS);
  localparam int MAP_W = PU_W + 1 + MAP_WORD_W;  // {pu, half, word}
  localparam int MAP_DEPTH = 1 << MAP_W;
  localparam int OFFLINE_DEPTH = 8;
  localparam int CAPTURE_DEPTH = 8;
  localparam int PU_PTR_W = (NUM_PU > 1) ? $clog2(NUM_PU) : 1;
  localparam int DEC_IDX_W = (NUM_DECODERS > 1) ? $clog2(NUM_DECODERS) : 1;
  localparam logic [31:0] RECORD_MAGIC = 32'h4443_4552;  // bytes 128 to 131
  localparam logic [WL_W:0] WL_FULL = (WL_W + 1)'(WORDLINES_PER_BLK);

  function automatic logic [DIE_W-1:0] pu_die(input logic [PU_W-1:0] pu);
    if (DIES_PER_CHANNEL == 1) begin
      return DIE_W'({pu, 1'b0});
    end else begin
      return DIE_W'(pu);
    end
  endfunction

  // BITMAP RAM
  logic                 map_en;
  logic                 map_we;
  logic [    MAP_W-1:0] map_addr;
  logic [WORD_BITS-1:0] map_wr_data;
  logic [WORD_BITS-1:0] map_rd_data;

  sm_ram_sp #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(WORD_BITS)
  ) u_map (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(map_wr_data),
      .rdata(map_rd_data)
  );

  // PER-DIE STATE
  logic [NUM_PU-1:0]                    ready_q;  // record read back, chunks may start
  logic [NUM_PU-1:0]                    half_q;  // RAM half holding the bitmap
  logic [NUM_PU-1:0]                    plane_q;  // current record block
  logic [NUM_PU-1:0][   WL_W:0]         next_wl_q;  // next erased word line, 64 when full
  logic [NUM_PU-1:0][      7:0]         gen_q;
  logic [NUM_PU-1:0][      1:0]         usable_q;
  logic [NUM_PU-1:0]                    stopped_q;
  logic [NUM_PU-1:0]                    pending_q;
  logic [NUM_PU-1:0]                    retired_q;  // timed out, now or in any record read back
  logic [NUM_PU-1:0][WORDS-1:0]         zero_q;  // word of the bitmap reads as zero

  // rebuild findings per record block
  logic [NUM_PU-1:0][      1:0]         seen_q;
  logic [NUM_PU-1:0][      1:0]         decoded_q;
  logic [NUM_PU-1:0][      1:0]         copy_read_q;  // every captured beat of the copy is in
  logic [NUM_PU-1:0][      1:0]         valid_q;
  logic [NUM_PU-1:0][      1:0][   7:0] copy_gen_q;
  logic [NUM_PU-1:0][      1:0][WL_W:0] copy_wl_q;
  logic [NUM_PU-1:0][      1:0]         bad_q;

  // DECODED RECORD CAPTURE
  // Rows 0 to 15 of a record codeword are gathered four to a RAM word, and
  // the header and the two mask words into one trailer entry, which comes
  // last. The entries queue per decoder, because no decoder waits for the
  // RAM. A copy counts as read only when every word is in the RAM and its
  // trailer has been taken.
  typedef struct packed {
    logic                  trailer;
    logic [PU_W-1:0]       pu;
    logic                  half;
    logic [MAP_WORD_W-1:0] word;
    logic [WORD_BITS-1:0]  data;
  } capture_t;

  localparam int CAPTURE_CNT_W = $clog2(CAPTURE_DEPTH + 1);

  logic [NUM_DECODERS-1:0][6:0] beat_q;
  logic [NUM_DECODERS-1:0][WORD_ROWS-2:0][63:0] gather_q;
  logic [NUM_DECODERS-1:0] cap_beat;
  logic [NUM_DECODERS-1:0][1:0] cap_place;
  logic [NUM_DECODERS-1:0] cap_push;
  capture_t [NUM_DECODERS-1:0] cap_in;
  logic [NUM_DECODERS-1:0] cap_valid;
  capture_t [NUM_DECODERS-1:0] cap_head;
  logic [NUM_DECODERS-1:0] cap_pop;
  logic [NUM_DECODERS-1:0][CAPTURE_CNT_W-1:0] cap_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_DECODERS-1:0] cap_in_ready;  // 5 entries a codeword never fill it
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar d = 0; d < NUM_DECODERS; d++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q[d] <= '0;
      end else if (dec_valid[d]) begin
        beat_q[d] <= dec_last[d] ? '0 : beat_q[d] + 1'b1;
      end
    end

    assign cap_beat[d] = dec_valid[d] && (dec_meta[d].dest == DEST_SCAN) && dec_meta[d].entry[0]
                      && (beat_q[d] <= 7'(LAST_BEAT));
    assign cap_place[d] = beat_q[d][1:0];

    // gather
    for (genvar place = 0; place < WORD_ROWS - 1; place++) begin : g_gather
      always_ff @(posedge clk) begin
        if (cap_beat[d] && (cap_place[d] == 2'(place))) begin
          gather_q[d][place] <= dec_data[d];
        end
      end

      assign cap_in[d].data[64*place+:64] = (cap_place[d] == 2'(place)) ? dec_data[d] : gather_q[d][place];
    end

    assign cap_in[d].data[WORD_BITS-1-:64] = (cap_place[d] == 2'(WORD_ROWS - 1)) ? dec_data[d] : '0;
    assign cap_push[d] = cap_beat[d] && ((cap_place[d] == 2'(WORD_ROWS - 1)) || (beat_q[d] == 7'(LAST_BEAT)));
    assign cap_in[d].trailer = (beat_q[d] >= 7'(ROWS));
    assign cap_in[d].pu = PU_W'(dec_meta[d].tag);
    assign cap_in[d].half = dec_meta[d].entry[1];
    assign cap_in[d].word = beat_q[d][MAP_WORD_W+1:2];

    sm_fifo #(
        .WIDTH($bits(capture_t)),
        .DEPTH(CAPTURE_DEPTH)
    ) u_capture (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cap_push[d]),
        .in_ready (cap_in_ready[d]),
        .in_data  (cap_in[d]),
        .out_valid(cap_valid[d]),
        .out_ready(cap_pop[d]),
        .out_data (cap_head[d]),
        .count    (cap_count[d])
    );
  end

  // OFFLINE NOTICES
  logic                               off_valid;
  logic [                   PU_W-1:0] off_pu;
  logic [                CHUNK_W-1:0] off_chunk;
  logic                               off_pop;
  logic [$clog2(OFFLINE_DEPTH+1)-1:0] off_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               off_in_ready;  // room is given out ahead
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH(PU_W + CHUNK_W),
      .DEPTH(OFFLINE_DEPTH)
  ) u_offline (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offline_valid),
      .in_ready (off_in_ready),
      .in_data  ({offline_pu, offline_chunk}),
      .out_valid(off_valid),
      .out_ready(off_pop),
      .out_data ({off_pu, off_chunk}),
      .count    (off_count)
  );

  // Room for the notices the chunk pipeline may still make from requests
  // already past its issue stage.
  assign offline_room = (off_count <= $bits(off_count)'(OFFLINE_DEPTH - 4));

  // BIT SET
  // One read-modify-write at a time, so a row is never read while its
  // earlier update is still on its way.
  typedef enum logic [1:0] {
    RMW_IDLE,
    RMW_READ,
    RMW_DATA,
    RMW_WRITE
  } rmw_state_e;

  rmw_state_e                 rmw_state_q;
  logic       [     PU_W-1:0] rmw_pu_q;
  logic       [  CHUNK_W-1:0] rmw_chunk_q;
  logic       [WORD_BITS-1:0] rmw_row_q;
  logic                       rmw_changed_q;
  logic       [    MAP_W-1:0] rmw_addr;
  logic       [WORD_BITS-1:0] rmw_base;
  logic       [WORD_BITS-1:0] map_word;  // read data, zero words applied

  assign off_pop = (rmw_state_q == RMW_IDLE) && off_valid;

  // A build with fewer chunks uses only the low rows of the bitmap.
  logic [RECORD_CHUNK_W-1:0] rmw_place;
  logic [RECORD_CHUNK_W-1:0] lookup_place;

  assign rmw_place    = RECORD_CHUNK_W'(rmw_chunk_q);
  assign lookup_place = RECORD_CHUNK_W'(lookup_chunk);
  assign rmw_addr     = {rmw_pu_q, half_q[rmw_pu_q], rmw_place[RECORD_CHUNK_W-1:WORD_BIT_W]};

  // A capture written between the read and the write of the bit set is
  // taken in place of the word read, so the write-back keeps it.
  assign rmw_base     = (map_en && map_we && (map_addr == rmw_addr)) ? map_wr_data : map_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_state_q <= RMW_IDLE;
    end else begin
      case (rmw_state_q)
        RMW_IDLE: if (off_valid) rmw_state_q <= RMW_READ;
        RMW_READ: rmw_state_q <= RMW_DATA;
        RMW_DATA: rmw_state_q <= RMW_WRITE;
        default:  rmw_state_q <= RMW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (off_pop) begin
      rmw_pu_q    <= off_pu;
      rmw_chunk_q <= off_chunk;
    end
    if (rmw_state_q == RMW_DATA) begin
      rmw_row_q     <= rmw_base | (WORD_BITS'(1) << rmw_place[WORD_BIT_W-1:0]);
      rmw_changed_q <= !rmw_base[rmw_place[WORD_BIT_W-1:0]];
    end
  end

  // RECORD WRITER STATE
  typedef enum logic [2:0] {
    W_IDLE,
    W_STAGE,
    W_PLAN,
    W_ISSUE,
    W_WAIT
  } writer_state_e;

  writer_state_e                    w_state_q;
  logic          [        PU_W-1:0] w_pu_q;
  logic          [    PU_PTR_W-1:0] w_ptr_q;
  logic          [    MAP_WORD_W:0] stage_word_q;  // words read so far
  logic                             w_erase_q;
  logic                             w_plane_q;
  logic          [        WL_W-1:0] w_wl_q;
  logic          [             7:0] w_gen_q;
  logic          [ RECORD_BITS-1:0] staging_q;
  logic          [RECORD_UNITS-1:0] staging_retired_q;

  // CAPTURE PICK
  logic                             cap_any;
  logic          [   DEC_IDX_W-1:0] cap_pick;
  capture_t                         cap_sel;

  always_comb begin
    cap_any  = 1'b0;
    cap_pick = '0;
    for (int d = NUM_DECODERS - 1; d >= 0; d--) begin
      if (cap_valid[d]) begin
        cap_any  = 1'b1;
        cap_pick = DEC_IDX_W'(d);
      end
    end
    cap_sel = cap_head[cap_pick];
  end

  // PORT RULE
  // The bit set has the port in its read and write cycles, which are never
  // adjacent. Captured words go in every other cycle, then the staging
  // reads of the writer, then the scan lookups. A trailer entry needs no
  // access and leaves its queue in any cycle.
  typedef enum logic [1:0] {
    RD_NONE,
    RD_RMW,
    RD_STAGE,
    RD_LOOKUP
  } rd_client_e;

  rd_client_e                  rd_client_q;
  logic       [MAP_WORD_W-1:0] rd_word_q;
  logic       [WORD_BIT_W-1:0] rd_bit_q;
  logic                        rd_zero_q;
  logic                        rmw_access;
  logic                        cap_word;
  logic                        cap_write;
  logic                        stage_want;
  logic                        stage_read;

  assign rmw_access   = (rmw_state_q == RMW_READ) || (rmw_state_q == RMW_WRITE);
  assign cap_word     = cap_any && !cap_sel.trailer;
  assign cap_write    = cap_word && !rmw_access;
  assign stage_want   = (w_state_q == W_STAGE) && (stage_word_q != (MAP_WORD_W + 1)'(WORDS));
  assign stage_read   = stage_want && !rmw_access && !cap_word;
  assign lookup_ready = lookup_valid && !rmw_access && !cap_word && !stage_want;

  always_comb begin
    map_en      = 1'b1;
    map_we      = 1'b0;
    map_addr    = {lookup_pu, half_q[lookup_pu], lookup_place[RECORD_CHUNK_W-1:WORD_BIT_W]};
    map_wr_data = cap_sel.data;
    if (rmw_access) begin
      map_we      = (rmw_state_q == RMW_WRITE);
      map_addr    = rmw_addr;
      map_wr_data = rmw_row_q;
    end else if (cap_word) begin
      map_we   = 1'b1;
      map_addr = {cap_sel.pu, cap_sel.half, cap_sel.word};
    end else if (stage_want) begin
      map_addr = {w_pu_q, half_q[w_pu_q], stage_word_q[MAP_WORD_W-1:0]};
    end else if (!lookup_valid) begin
      map_en = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_client_q <= RD_NONE;
    end else if (rmw_state_q == RMW_READ) begin
      rd_client_q <= RD_RMW;
    end else if (stage_read) begin
      rd_client_q <= RD_STAGE;
    end else if (lookup_ready) begin
      rd_client_q <= RD_LOOKUP;
    end else begin
      rd_client_q <= RD_NONE;
    end
  end

  // Every read is of the die's current half, whose words may be marked zero.
  always_ff @(posedge clk) begin
    rd_word_q <= stage_word_q[MAP_WORD_W-1:0];
    rd_bit_q  <= lookup_place[WORD_BIT_W-1:0];
    if (map_en && !map_we) begin
      rd_zero_q <= zero_q[map_addr[MAP_W-1-:PU_W]][map_addr[MAP_WORD_W-1:0]];
    end
  end

  assign map_word       = rd_zero_q ? '0 : map_rd_data;
  assign answer_valid   = (rd_client_q == RD_LOOKUP);
  assign answer_offline = map_word[rd_bit_q];

  // TRAILER OF A COPY
  logic              cap_trailer;
  logic              cap_copy_valid;
  logic [NUM_PU-1:0] cap_retired;

  assign cap_trailer    = cap_any && cap_sel.trailer;
  assign cap_copy_valid = (cap_sel.data[31:0] == RECORD_MAGIC);

  always_comb begin
    for (int d = 0; d < NUM_DECODERS; d++) begin
      cap_pop[d] = (cap_trailer || cap_write) && (cap_pick == DEC_IDX_W'(d));
    end
  end

  always_comb begin
    cap_retired = '0;
    if (cap_trailer && cap_copy_valid) begin
      for (int pu = 0; pu < NUM_PU; pu++) begin
        cap_retired[pu] = cap_sel.data[64+pu];
      end
    end
  end

  // REBUILD DECISION
  // Once both record blocks of a die have ended their probes and any
  // decoded copy is in the RAM, the newest valid copy becomes the bitmap.
  // A die with none reads half 0 as zero until each word is next written.
  logic [PU_PTR_W-1:0] decide_ptr_q;
  logic [    PU_W-1:0] decide_pu;
  logic [         1:0] decide_done;
  logic                decide_now;
  logic                pick_plane;
  logic                any_valid;
  logic [         7:0] gen_difference;

  assign decide_pu = PU_W'(decide_ptr_q);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      decide_done[p] = seen_q[decide_pu][p] && (!decoded_q[decide_pu][p] || copy_read_q[decide_pu][p]);
    end
    decide_now     = (&decide_done) && !ready_q[decide_pu];
    gen_difference = copy_gen_q[decide_pu][1] - copy_gen_q[decide_pu][0];
    any_valid      = |valid_q[decide_pu];
    if (&valid_q[decide_pu]) begin
      pick_plane = (gen_difference != 8'd0) && !gen_difference[7];
    end else begin
      pick_plane = valid_q[decide_pu][1];
    end
  end

  // WRITER DECISIONS
  logic            w_pick;
  logic [PU_W-1:0] w_pick_pu;
  logic            plan_switch;
  logic            plan_other;
  logic            end_pass;
  logic            end_timeout;
  logic            writer_end;

  assign w_pick_pu = PU_W'(w_ptr_q);
  assign w_pick      = (w_state_q == W_IDLE) && pending_q[w_pick_pu] && ready_q[w_pick_pu]
                    && !stopped_q[w_pick_pu] && !retired_q[w_pick_pu];
  assign plan_switch = (next_wl_q[w_pu_q] == WL_FULL);
  assign plan_other = usable_q[w_pu_q][!plane_q[w_pu_q]];
  assign end_ready = (w_state_q == W_WAIT);
  assign writer_end = end_valid && end_ready;
  assign end_pass = (op_end.status == OPST_PASS);
  assign end_timeout = (op_end.status == OPST_TIMEOUT);

  // STATE UPDATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= '0;
      half_q       <= '0;
      plane_q      <= '0;
      next_wl_q    <= '0;
      gen_q        <= '0;
      usable_q     <= '0;
      stopped_q    <= '0;
      pending_q    <= '0;
      retired_q    <= '0;
      zero_q       <= '0;
      seen_q       <= '0;
      decoded_q    <= '0;
      copy_read_q  <= '0;
      valid_q      <= '0;
      copy_gen_q   <= '0;
      copy_wl_q    <= '0;
      bad_q        <= '0;
      decide_ptr_q <= '0;
      w_state_q    <= W_IDLE;
      w_pu_q       <= '0;
      w_ptr_q      <= '0;
      stage_word_q <= '0;
      w_erase_q    <= 1'b0;
      w_plane_q    <= 1'b0;
      w_wl_q       <= '0;
      w_gen_q      <= '0;
    end else if (scan_start) begin
      ready_q     <= '0;
      stopped_q   <= '0;
      pending_q   <= '0;
      retired_q   <= '0;
      zero_q      <= '0;
      seen_q      <= '0;
      decoded_q   <= '0;
      copy_read_q <= '0;
      valid_q     <= '0;
    end else begin
      // findings of the probes
      if (found_valid) begin
        seen_q[found_pu][found_plane]    <= 1'b1;
        decoded_q[found_pu][found_plane] <= found_decoded;
        copy_wl_q[found_pu][found_plane] <= found_wl;
        bad_q[found_pu][found_plane]     <= found_bad;
      end
      if (cap_trailer) begin
        valid_q[cap_sel.pu][cap_sel.half]     <= cap_copy_valid;
        copy_gen_q[cap_sel.pu][cap_sel.half]  <= cap_sel.data[39:32];
        copy_read_q[cap_sel.pu][cap_sel.half] <= 1'b1;
      end

      // choice of the record
      if (!decide_now) begin
        decide_ptr_q <= (decide_ptr_q == PU_PTR_W'(NUM_PU - 1)) ? '0 : decide_ptr_q + 1'b1;
      end
      if (decide_now) begin
        usable_q[decide_pu] <= ~bad_q[decide_pu];
        ready_q[decide_pu]  <= 1'b1;
        if (any_valid) begin
          half_q[decide_pu]    <= pick_plane;
          plane_q[decide_pu]   <= pick_plane;
          next_wl_q[decide_pu] <= copy_wl_q[decide_pu][pick_plane];
          gen_q[decide_pu]     <= copy_gen_q[decide_pu][pick_plane];
        end else begin
          half_q[decide_pu]    <= 1'b0;
          plane_q[decide_pu]   <= bad_q[decide_pu][0];
          next_wl_q[decide_pu] <= copy_wl_q[decide_pu][bad_q[decide_pu][0]];
          gen_q[decide_pu]     <= '0;
          zero_q[decide_pu]    <= '1;
        end
      end

      // bit set ends
      if (rmw_state_q == RMW_WRITE) begin
        zero_q[rmw_pu_q][rmw_place[RECORD_CHUNK_W-1:WORD_BIT_W]] <= 1'b0;
        if (rmw_changed_q) begin
          pending_q[rmw_pu_q] <= 1'b1;
        end
      end

      // record writer
      case (w_state_q)
        W_IDLE: begin
          w_ptr_q <= (w_ptr_q == PU_PTR_W'(NUM_PU - 1)) ? '0 : w_ptr_q + 1'b1;
          if (w_pick) begin
            w_state_q            <= W_STAGE;
            w_pu_q               <= w_pick_pu;
            pending_q[w_pick_pu] <= 1'b0;
            stage_word_q         <= '0;
          end
        end
        W_STAGE: begin
          if (stage_read) begin
            stage_word_q <= stage_word_q + 1'b1;
          end else if ((stage_word_q == (MAP_WORD_W + 1)'(WORDS)) && (rd_client_q != RD_STAGE)) begin
            w_state_q <= W_PLAN;
          end
        end
        W_PLAN: begin
          w_gen_q <= gen_q[w_pu_q] + 1'b1;
          if (retired_q[w_pu_q]) begin
            w_state_q <= W_IDLE;
          end else if (!plan_switch) begin
            w_state_q <= W_ISSUE;
            w_erase_q <= 1'b0;
            w_plane_q <= plane_q[w_pu_q];
            w_wl_q    <= next_wl_q[w_pu_q][WL_W-1:0];
          end else if (plan_other || usable_q[w_pu_q][plane_q[w_pu_q]]) begin
            // With one usable block left, the full block is erased in place.
            w_state_q <= W_ISSUE;
            w_erase_q <= 1'b1;
            w_plane_q <= plan_other ? !plane_q[w_pu_q] : plane_q[w_pu_q];
            w_wl_q    <= '0;
          end else begin
            w_state_q         <= W_IDLE;
            stopped_q[w_pu_q] <= 1'b1;
          end
        end
        W_ISSUE: begin
          if (op_ready) begin
            w_state_q <= W_WAIT;
          end
        end
        default: begin
          if (writer_end) begin
            if (end_timeout || retired_q[w_pu_q]) begin
              w_state_q         <= W_IDLE;
              stopped_q[w_pu_q] <= 1'b1;
            end else if (w_erase_q) begin
              w_state_q <= W_PLAN;
              if (end_pass) begin
                plane_q[w_pu_q]   <= w_plane_q;
                next_wl_q[w_pu_q] <= '0;
              end else begin
                usable_q[w_pu_q][w_plane_q] <= 1'b0;
              end
            end else if (end_pass) begin
              w_state_q         <= W_IDLE;
              next_wl_q[w_pu_q] <= next_wl_q[w_pu_q] + 1'b1;
              gen_q[w_pu_q]     <= w_gen_q;
            end else begin
              // A failed record program counts its block as full.
              w_state_q         <= W_PLAN;
              next_wl_q[w_pu_q] <= WL_FULL;
            end
          end
        end
      endcase

      // retirements
      // A valid copy of any die names every unit retired when it was
      // written. A new timeout gives every other unit that still takes
      // record writes one, so the mask reaches the media. It comes after
      // the writer, so a die picked in the same cycle is written again.
      retired_q <= retired_q | die_offline | cap_retired;
      if ((die_offline & ~retired_q) != '0) begin
        pending_q <= ~(retired_q | die_offline);
      end
    end
  end

  // STAGING
  always_ff @(posedge clk) begin
    if (rd_client_q == RD_STAGE) begin
      staging_q[WORD_BITS*rd_word_q+:WORD_BITS] <= map_word;
    end
    if (w_state_q == W_PLAN) begin
      staging_retired_q <= RECORD_UNITS'(retired_q);
    end
  end

  // OP
  always_comb begin
    op       = '0;
    op.kind  = w_erase_q ? OPK_ERASE : OPK_PROGRAM;
    op.die   = pu_die(w_pu_q);
    op.chunk = {(CHUNK_W - 1)'(RECORD_BLOCK), w_plane_q};
    op.page  = (PAGE_W'(w_wl_q) << 1) + PAGE_W'(w_wl_q);
    op.dest  = DEST_MEDIA;
  end

  assign op_valid         = (w_state_q == W_ISSUE);
  assign image            = staging_q;
  assign image_generation = w_gen_q;
  assign image_retired    = staging_retired_q;
  assign retired          = retired_q;
  assign record_ready     = ready_q;

  // IDLE
  logic [NUM_PU-1:0] waiting;
  logic              captures_empty;

  always_comb begin
    captures_empty = 1'b1;
    for (int d = 0; d < NUM_DECODERS; d++) begin
      if (cap_count[d] != '0) begin
        captures_empty = 1'b0;
      end
    end
  end

  // A retirement not yet taken counts as busy, because the writes it gives
  // the other units are only marked pending in the next cycle.
  assign waiting = pending_q & ready_q & ~stopped_q & ~retired_q;
  assign idle    = (w_state_q == W_IDLE) && (waiting == '0) && (rmw_state_q == RMW_IDLE)
                && (off_count == '0) && captures_empty && ((die_offline & ~retired_q) == '0);

endmodule
