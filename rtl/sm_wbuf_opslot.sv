// Reservation record slots on a one-port RAM, three records to a word.
module sm_wbuf_opslot
  import sm_pkg::*;
  import sm_wbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // record writes, at most one a cycle, always taken
    input logic                     record_valid,
    input logic [OPSLOT_ADDR_W-1:0] record_addr,
    input logic [       SLOT_W-1:0] record_slot,

    // sequencer reads, walking an op's records in order
    input  logic                     seq_valid,
    input  logic [OPSLOT_ADDR_W-1:0] seq_addr,
    output logic                     seq_ready,

    // encoder reads
    input  logic                     enc_valid,
    input  logic [OPSLOT_ADDR_W-1:0] enc_addr,
    output logic                     enc_ready,

    output logic [SLOT_W-1:0] seq_rd_data,  // a cycle after a taken read
    output logic [SLOT_W-1:0] enc_rd_data
);

  localparam int LANE_W = 2;
  localparam int LINE_W = OPSLOT_LANES * SLOT_W;

  localparam int LANE_SLOTS = 1 << LANE_W;
  localparam int SECTOR_SLOTS = 16;

  typedef logic [SLOT_W-1:0] lane_words_t[LANE_SLOTS];

  // ADDRESS SPLIT
  // Sector s of an op sits in word s / 3 of the op, in lane s mod 3.
  function automatic logic [LANE_W-1:0] lane_of(input logic [3:0] sector);
    if (sector < 4'd3) begin
      return LANE_W'(sector);
    end else if (sector < 4'd6) begin
      return LANE_W'(sector - 4'd3);
    end else if (sector < 4'd9) begin
      return LANE_W'(sector - 4'd6);
    end else begin
      return LANE_W'(sector - 4'd9);
    end
  endfunction

  function automatic logic [OPSLOT_WORD_W-1:0] word_of(input logic [OPSLOT_ADDR_W-1:0] addr);
    logic [3:0] sector = addr[3:0];
    logic [1:0] quarter;
    if (sector < 4'd3) begin
      quarter = 2'd0;
    end else if (sector < 4'd6) begin
      quarter = 2'd1;
    end else if (sector < 4'd9) begin
      quarter = 2'd2;
    end else begin
      quarter = 2'd3;
    end
    return {addr[OPSLOT_ADDR_W-1:4], quarter};
  endfunction

  logic [       LANE_W-1:0] record_lane;
  logic [OPSLOT_WORD_W-1:0] record_word;
  logic [       LANE_W-1:0] seq_lane;
  logic [OPSLOT_WORD_W-1:0] seq_word;
  logic [       LANE_W-1:0] enc_lane;
  logic [OPSLOT_WORD_W-1:0] enc_word;

  assign record_lane = lane_of(record_addr[3:0]);
  assign record_word = word_of(record_addr);
  assign seq_lane    = lane_of(seq_addr[3:0]);
  assign seq_word    = word_of(seq_addr);
  assign enc_lane    = lane_of(enc_addr[3:0]);
  assign enc_word    = word_of(enc_addr);

  // WRITE GATHER
  // The 12 records of an op arrive together, in any order, and wait here.
  // The record that completes a word writes the whole word, because the RAM
  // has no write mask and a write must not need a read of the old word.
  logic [        SLOT_W-1:0] gather_q                                        [SECTORS_PER_WL];
  logic [          OP_W-1:0] gather_op_q;
  logic [SECTORS_PER_WL-1:0] gather_held_q;  // sectors held
  logic [          OP_W-1:0] record_op;
  logic [               3:0] record_sector;
  logic [SECTORS_PER_WL-1:0] record_held;  // held sectors of the record's op
  logic [SECTORS_PER_WL-1:0] record_bit;
  logic [SECTORS_PER_WL-1:0] word_bits;  // sectors of the record's word
  logic [               3:0] word_first;
  logic                      write_now;
  logic [        LINE_W-1:0] write_line;

  // The selects read copies padded to a power of two, so that no index can
  // pass the end of the gather or of a word's lanes.
  logic [        SLOT_W-1:0] gather_pad                                      [  SECTOR_SLOTS];
  logic [  SECTOR_SLOTS-1:0] held_pad;

  for (genvar sector = 0; sector < SECTOR_SLOTS; sector++) begin : g_gather_pad
    if (sector < SECTORS_PER_WL) begin : g_sector
      assign gather_pad[sector] = gather_q[sector];
    end else begin : g_spare
      assign gather_pad[sector] = '0;
    end
  end

  assign held_pad      = SECTOR_SLOTS'(gather_held_q);

  assign record_op     = record_addr[OPSLOT_ADDR_W-1:4];
  assign record_sector = record_addr[3:0];
  assign record_held   = (gather_op_q == record_op) ? gather_held_q : '0;
  assign record_bit    = SECTORS_PER_WL'(1) << record_sector;
  assign word_first    = record_sector - 4'(record_lane);
  assign word_bits     = SECTORS_PER_WL'(3'b111) << word_first;
  assign write_now     = record_valid && (((record_held | record_bit) & word_bits) == word_bits);

  for (genvar lane = 0; lane < OPSLOT_LANES; lane++) begin : g_write_lanes
    assign write_line[lane*SLOT_W+:SLOT_W] = (record_lane == LANE_W'(lane)) ? record_slot
                                                                            : gather_pad[word_first+4'(lane)];
  end

  // A written word leaves the gather, since the RAM now holds it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_held_q <= '0;
    end else if (record_valid) begin
      gather_held_q <= write_now ? (record_held & ~word_bits) : (record_held | record_bit);
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid) begin
      gather_op_q <= record_op;
      gather_q[record_sector] <= record_slot;
    end
  end

  // PORT RULE
  // A write goes in the cycle its word completes. The sequencer reads the
  // port only when its word is not in the read-ahead word, and waits while
  // it meets a write. The encoder takes the cycles that neither uses.
  logic                     ahead_valid_q;
  logic [OPSLOT_WORD_W-1:0] ahead_word_q;
  logic [       LINE_W-1:0] ahead_line_q;
  logic                     ahead_load_q;  // the port returns the read-ahead word now
  logic                     seq_hit;
  logic                     seq_port;
  logic                     seq_take;
  logic                     enc_take;
  logic                     port_read;
  logic                     port_en;
  logic [OPSLOT_WORD_W-1:0] port_addr;
  logic [       LINE_W-1:0] port_rdata;

  assign seq_hit   = ahead_valid_q && (ahead_word_q == seq_word);
  assign seq_port  = seq_valid && !seq_hit;
  assign seq_ready = !(seq_port && write_now);
  assign enc_ready = !write_now && !seq_port;
  assign seq_take  = seq_valid && seq_ready;
  assign enc_take  = enc_valid && enc_ready;
  assign port_read = (seq_port && !write_now) || enc_take;
  assign port_en   = write_now || port_read;
  assign port_addr = write_now ? record_word : (seq_port ? seq_word : enc_word);

  sm_ram_sp #(
      .DEPTH(OPSLOT_WORDS),
      .WIDTH(LINE_W)
  ) u_opslot_ram (
      .clk  (clk),
      .en   (port_en),
      .we   (write_now),
      .addr (port_addr),
      .wdata(write_line),
      .rdata(port_rdata)
  );

  // READ-AHEAD WORD
  // The word is kept equal to the RAM: a write of its word updates it, and
  // that write wins over a read of it returning in the same cycle.
  lane_words_t ahead_lanes;
  lane_words_t ram_lanes;

  for (genvar lane = 0; lane < OPSLOT_LANES; lane++) begin : g_lanes
    assign ahead_lanes[lane] = ahead_load_q ? port_rdata[lane*SLOT_W+:SLOT_W]
                                            : ahead_line_q[lane*SLOT_W+:SLOT_W];
    assign ram_lanes[lane] = port_rdata[lane*SLOT_W+:SLOT_W];
  end

  for (genvar lane = OPSLOT_LANES; lane < LANE_SLOTS; lane++) begin : g_spare_lanes
    assign ahead_lanes[lane] = '0;
    assign ram_lanes[lane]   = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
      ahead_load_q  <= 1'b0;
    end else begin
      ahead_load_q <= seq_take && seq_port;
      if (seq_take && seq_port) begin
        ahead_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_take && seq_port) begin
      ahead_word_q <= seq_word;
    end
    if (write_now && ahead_valid_q && (record_word == ahead_word_q)) begin
      ahead_line_q <= write_line;
    end else if (ahead_load_q) begin
      ahead_line_q <= port_rdata;
    end
  end

  // READ ANSWERS
  // A read that finds its record still in the gather, or in the read-ahead
  // word, is answered from a register, otherwise from the RAM lane.
  logic              seq_gather_hit;
  logic              enc_gather_hit;
  logic              seq_direct_q;
  logic [SLOT_W-1:0] seq_direct_slot_q;
  logic [LANE_W-1:0] seq_lane_q;
  logic              enc_direct_q;
  logic [SLOT_W-1:0] enc_direct_slot_q;
  logic [LANE_W-1:0] enc_lane_q;

  assign seq_gather_hit = (gather_op_q == seq_addr[OPSLOT_ADDR_W-1:4]) && held_pad[seq_addr[3:0]];
  assign enc_gather_hit = (gather_op_q == enc_addr[OPSLOT_ADDR_W-1:4]) && held_pad[enc_addr[3:0]];

  always_ff @(posedge clk) begin
    if (seq_take) begin
      seq_direct_q <= seq_gather_hit || seq_hit;
      seq_lane_q   <= seq_lane;
      if (seq_gather_hit) begin
        seq_direct_slot_q <= gather_pad[seq_addr[3:0]];
      end else begin
        seq_direct_slot_q <= ahead_lanes[seq_lane];
      end
    end
    if (enc_take) begin
      enc_direct_q      <= enc_gather_hit;
      enc_lane_q        <= enc_lane;
      enc_direct_slot_q <= gather_pad[enc_addr[3:0]];
    end
  end

  assign seq_rd_data = seq_direct_q ? seq_direct_slot_q : ram_lanes[seq_lane_q];
  assign enc_rd_data = enc_direct_q ? enc_direct_slot_q : ram_lanes[enc_lane_q];

endmodule
