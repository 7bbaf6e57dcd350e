// LBA list store: four entries to a word of one one-port RAM, shared by list writes and the walk.
module sm_vector_list
  import sm_pkg::*;
  import sm_vector_pkg::*;
#(
    parameter int WRITE_DEPTH = 8  // power of two
) (
    input logic clk,
    input logic rst_n,

    // LIST WRITES
    input logic wr_valid,
    input logic [LIST_ADDR_W-1:0] wr_addr,  // entry of lane 0
    input logic [1:0] wr_lanes,  // lanes to store, lane 1 holds the next entry
    input logic [1:0][LBA_WORD_W-1:0] wr_words,
    input logic wr_end,  // last beat of a list read, or a single LBA
    output logic wr_room,  // a beat may be taken
    input logic wr_take,  // a beat taken, stored in the next cycle

    // ENTRY READS
    input  logic                   quad_rd_en,    // quad of the walk's next entry, once
    input  logic [QUAD_ADDR_W-1:0] quad_rd_addr,
    input  logic                   rd_en,         // entry issued
    input  logic [LIST_ADDR_W-1:0] rd_addr,
    output logic [ LBA_WORD_W-1:0] rd_data        // from the cycle after rd_en to the next rd_en
);

  localparam int QUAD_W = QUAD_ENTRIES * LBA_WORD_W;
  localparam int QUADS = 1 << QUAD_ADDR_W;
  localparam int PTR_W = $clog2(WRITE_DEPTH);
  localparam int COUNT_W = $clog2(WRITE_DEPTH + 1);

  typedef logic [QUAD_ENTRIES-1:0][LBA_WORD_W-1:0] quad_t;

  typedef struct packed {
    logic [QUAD_ADDR_W-1:0] addr;
    quad_t                  words;
  } quad_write_t;

  // LANE ADDRESSES
  // Lane 1 holds the entry after lane 0 of the same list. Lane 0 may sit
  // below entry 0, and then it is not stored.
  logic [1:0][LIST_ADDR_W-1:0] lane_addr;
  logic [1:0][            1:0] lane_slot;
  logic                        split;  // lane 1 opens the next quad

  assign lane_addr[0] = wr_addr;
  assign lane_addr[1] = {wr_addr[LIST_ADDR_W-1:ENTRY_W], wr_addr[ENTRY_W-1:0] + 1'b1};
  assign lane_slot[0] = lane_addr[0][1:0];
  assign lane_slot[1] = lane_addr[1][1:0];
  assign split        = wr_lanes[0] && wr_lanes[1] && (lane_slot[0] == 2'd3);

  // GATHER
  // Entries of one list read arrive in order, two a beat. They are gathered
  // into a quad, which is queued for writing when its last slot is filled or
  // the read ends. The macros have no write mask, so a quad is written
  // whole, and slots past the list's last entry carry stale data that the
  // walk never reads.
  logic                    gather_valid_q;
  logic  [QUAD_ADDR_W-1:0] gather_addr_q;
  quad_t                   gather_words_q;
  logic                    beat;
  logic                    first_valid;
  logic  [QUAD_ADDR_W-1:0] first_addr;
  quad_t                   first_words;
  logic                    first_full;
  logic                    first_push;
  logic  [QUAD_ADDR_W-1:0] second_addr;
  quad_t                   second_words;
  logic                    second_push;

  assign beat = wr_valid && (wr_lanes != 2'b00);

  always_comb begin
    first_addr = gather_addr_q;
    if (!gather_valid_q) begin
      first_addr = wr_lanes[0] ? lane_addr[0][LIST_ADDR_W-1:2] : lane_addr[1][LIST_ADDR_W-1:2];
    end
    first_words = gather_words_q;
    if (wr_valid && wr_lanes[0]) begin
      first_words[lane_slot[0]] = wr_words[0];
    end
    if (wr_valid && wr_lanes[1] && !split) begin
      first_words[lane_slot[1]] = wr_words[1];
    end
    second_addr = lane_addr[1][LIST_ADDR_W-1:2];
    second_words = gather_words_q;
    second_words[0] = wr_words[1];
  end

  assign first_valid = gather_valid_q || beat;
  assign first_full  = wr_valid && ((wr_lanes[0] && (lane_slot[0] == 2'd3))
                                 || (wr_lanes[1] && (lane_slot[1] == 2'd3)));
  assign first_push = first_valid && (first_full || (wr_valid && wr_end));
  assign second_push = wr_valid && split && wr_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_q <= 1'b0;
    end else if (wr_valid) begin
      if (wr_end) begin
        gather_valid_q <= 1'b0;
      end else if (split) begin
        gather_valid_q <= 1'b1;
      end else if (first_full) begin
        gather_valid_q <= 1'b0;
      end else if (beat) begin
        gather_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && !wr_end) begin
      if (split) begin
        gather_addr_q  <= second_addr;
        gather_words_q <= second_words;
      end else if (beat && !first_full) begin
        gather_addr_q  <= first_addr;
        gather_words_q <= first_words;
      end
    end
  end

  // WRITE QUEUE
  quad_write_t               queue_q    [WRITE_DEPTH];
  logic        [  PTR_W-1:0] head_q;
  logic        [  PTR_W-1:0] tail_q;
  logic        [COUNT_W-1:0] count_q;
  logic        [        1:0] push_count;
  logic                      pop;
  logic                      ram_read;
  logic        [COUNT_W-1:0] count_next;
  logic                      room_q;

  assign push_count = 2'(first_push) + 2'(second_push);
  assign pop        = (count_q != '0) && !ram_read;
  assign count_next = count_q + COUNT_W'(push_count) - COUNT_W'(pop);

  // Room is registered to keep the host port's ready short. A beat taken in
  // the next cycle is stored a cycle later, behind up to two quads of the
  // beat taken now, and may queue two of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      room_q  <= 1'b1;
    end else begin
      head_q <= head_q + PTR_W'(pop);
      tail_q <= tail_q + PTR_W'(push_count);
      count_q <= count_next;
      room_q  <= ({1'b0, count_next} + (COUNT_W + 1)'({wr_take, 1'b0})) <= (COUNT_W + 1)'(WRITE_DEPTH - 2);
    end
  end

  assign wr_room = room_q;

  always_ff @(posedge clk) begin
    if (first_push) begin
      queue_q[tail_q] <= '{addr: first_addr, words: first_words};
    end
    if (second_push) begin
      queue_q[PTR_W'(tail_q+1'b1)] <= '{addr: second_addr, words: second_words};
    end
  end

  // PORT
  // The walk reads a quad in the first cycle in which the quad's first
  // entry is next to issue, from its own registers. The head of the write
  // queue takes every cycle without a read.
  logic ram_en;
  logic [QUAD_ADDR_W-1:0] ram_addr;
  quad_t ram_rd_words;

  assign ram_read = quad_rd_en;
  assign ram_en   = ram_read || pop;
  assign ram_addr = ram_read ? quad_rd_addr : queue_q[head_q].addr;

  sm_ram_sp #(
      .DEPTH(QUADS),
      .WIDTH(QUAD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (!ram_read),
      .addr (ram_addr),
      .wdata(queue_q[head_q].words),
      .rdata(ram_rd_words)
  );

  // FORWARD
  // A quad still queued is newer than the RAM. The youngest queued copy
  // is taken in place of the RAM word.
  logic  forward_hit;
  quad_t forward_words;

  always_comb begin
    forward_hit   = 1'b0;
    forward_words = queue_q[head_q].words;
    for (int age = 0; age < WRITE_DEPTH; age++) begin
      logic [PTR_W-1:0] index;
      index = head_q + PTR_W'(age);
      if ((COUNT_W'(age) < count_q) && (queue_q[index].addr == quad_rd_addr)) begin
        forward_hit   = 1'b1;
        forward_words = queue_q[index].words;
      end
    end
  end

  // READ BUFFERS
  // Each list side (source and destination, which a copy walks in turn) has
  // a buffer that serves the entries being issued and an ahead register for
  // a quad read before its first entry issues. The ahead quad moves into the
  // buffer only when that entry issues, because the entry before it may
  // still wait in the walk on the buffer. A RAM word is used in the cycle
  // after its read only, since a macro's output is not held.
  logic fresh_q;  // RAM word of the last cycle's read on the port
  logic fresh_dest_q;
  logic fresh_issued_q;  // and its first entry issued with the read
  logic read_dest_q;
  logic [1:0] read_slot_q;
  logic rd_dest;
  logic rd_late;  // a quad's first entry issues after the quad's read
  quad_t buffer_q[2];
  quad_t ahead_q[2];

  assign rd_dest = rd_addr[LIST_ADDR_W-1];
  assign rd_late = rd_en && (rd_addr[1:0] == 2'd0) && !ram_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q        <= 1'b0;
      fresh_issued_q <= 1'b0;
    end else begin
      fresh_q        <= ram_read && !forward_hit;
      fresh_issued_q <= ram_read && !forward_hit && rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      fresh_dest_q <= quad_rd_addr[QUAD_ADDR_W-1];
    end
    if (rd_en) begin
      read_dest_q <= rd_dest;
      read_slot_q <= rd_addr[1:0];
    end

    if (fresh_q) begin
      ahead_q[fresh_dest_q] <= ram_rd_words;
    end
    if (fresh_issued_q) begin
      buffer_q[fresh_dest_q] <= ram_rd_words;
    end
    if (ram_read && forward_hit) begin
      if (rd_en) begin
        buffer_q[quad_rd_addr[QUAD_ADDR_W-1]] <= forward_words;
      end else begin
        ahead_q[quad_rd_addr[QUAD_ADDR_W-1]] <= forward_words;
      end
    end
    if (rd_late) begin
      buffer_q[rd_dest] <= (fresh_q && (fresh_dest_q == rd_dest)) ? ram_rd_words : ahead_q[rd_dest];
    end
  end

  assign rd_data = fresh_issued_q ? ram_rd_words[0] : buffer_q[read_dest_q][read_slot_q];

endmodule
