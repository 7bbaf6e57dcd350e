// Checks of the offline record: its queues, its op handshake, the staged image and the map's port.
module sm_chunk_record_checker
  import sm_pkg::*;
#(
    parameter int NUM_PU     = 32,
    parameter int MAP_W      = 8,
    parameter int WORD_BITS  = 256,
    parameter int WORD_BIT_W = 8,
    parameter int WORDS      = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      op_valid,
    input logic                      op_ready,
    input sm_op_t                    op,
    input logic                      end_valid,
    input logic                      end_ready,
    input logic                      lookup_valid,
    input logic                      lookup_ready,
    input logic                      offline_valid,
    input logic                      offline_in_ready,
    input logic   [NUM_DECODERS-1:0] capture_push,
    input logic   [NUM_DECODERS-1:0] capture_in_ready,
    input logic                      waiting_end,
    input logic   [ RECORD_BITS-1:0] image,
    input logic   [RECORD_UNITS-1:0] image_retired,
    input logic                      op_retired,        // the op's unit is retired
    input logic                      scan_start,
    input logic   [      NUM_PU-1:0] new_retired,       // offline flags not yet retired
    input logic   [      NUM_PU-1:0] pending,
    input logic   [      NUM_PU-1:0] retired,
    input logic                      idle,

    // map port
    input logic                  rmw_access,
    input logic                  rmw_write,
    input logic [WORD_BIT_W-1:0] rmw_bit,
    input logic                  cap_word,
    input logic                  cap_write,
    input logic                  stage_want,
    input logic                  stage_read,
    input logic                  map_en,
    input logic                  map_we,
    input logic [     MAP_W-1:0] map_addr,
    input logic [ WORD_BITS-1:0] map_wr_data,
    input logic [ WORD_BITS-1:0] map_word,
    input logic                  zero_set,     // a die with no valid copy is decided
    input logic [     MAP_W-1:0] zero_base,    // word 0 of its half 0
    input logic                  rmw_decided,  // the bit set's die has its half
    input logic                  cap_decided   // the captured word's die has its half
);

  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("record op")
  ) u_op_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (op_valid),
      .ready  (op_ready),
      .payload(op)
  );

  assert property (@(posedge clk) disable iff (!rst_n) (lookup_valid && !lookup_ready) |=> lookup_valid)
  else $error("record: lookup dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) offline_valid |-> offline_in_ready)
  else $error("record: offline notice queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (capture_push & ~capture_in_ready) == '0)
  else $error("record: decoded record queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid |-> (op.dest == DEST_MEDIA)
                             && (op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK)))
  else $error("record: op outside the record block");

  // The encoders read the image while the program is on its way.
  assert property (@(posedge clk) disable iff (!rst_n) (op_valid || waiting_end) |=> $stable(
      image
  ) && $stable(
      image_retired
  ))
  else $error("record: image changed under a record op");

  // A unit retired before its op was planned never gets the op.
  assert property (@(posedge clk) disable iff (!rst_n) $rose(op_valid) |-> !$past(op_retired))
  else $error("record: record op offered to a retired unit");

  assert property (@(posedge clk) disable iff (!rst_n) end_valid && end_ready |-> waiting_end)
  else $error("record: op end with no record op out");

  // A new retirement gives every unit still taking records a write, and the
  // unit is busy until it has.
  assert property (@(posedge clk) disable iff (!rst_n)
                   (new_retired != '0) && !scan_start |=> ((pending | retired) == '1))
  else $error("record: a unit not retired missed the write of a new retirement");

  assert property (@(posedge clk) disable iff (!rst_n) (new_retired != '0) |-> !idle)
  else $error("record: idle with a retirement not yet marked");

  // MAP PORT RULE
  // The bit set never takes the port in two cycles running, so a captured
  // word waits at most one cycle. A staging read waits for the bit set and
  // for at most four captured words of each decoder, and a lookup for the
  // bit set and one staging of four words. Lookups start only once every
  // record is read, so they never meet a captured word.
  localparam int CAPTURE_WAIT_MAX = 1;
  localparam int STAGE_WAIT_MAX = 8 * NUM_DECODERS + 1;
  localparam int LOOKUP_WAIT_MAX = 9;

  logic [6:0] capture_wait_q;
  logic [6:0] stage_wait_q;
  logic [6:0] lookup_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_wait_q <= '0;
      stage_wait_q   <= '0;
      lookup_wait_q  <= '0;
    end else begin
      capture_wait_q <= (cap_word && !cap_write) ? capture_wait_q + 1'b1 : '0;
      stage_wait_q   <= (stage_want && !stage_read) ? stage_wait_q + 1'b1 : '0;
      lookup_wait_q  <= (lookup_valid && !lookup_ready) ? lookup_wait_q + 1'b1 : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rmw_access |=> !rmw_access)
  else $error("record: bit set on the map port in two cycles running");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(capture_wait_q) <= CAPTURE_WAIT_MAX)
  else $error("record: captured word waited %0d cycles", capture_wait_q);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_wait_q) <= STAGE_WAIT_MAX)
  else $error("record: staging read waited %0d cycles", stage_wait_q);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(lookup_wait_q) <= LOOKUP_WAIT_MAX)
  else $error("record: lookup waited %0d cycles", lookup_wait_q);

  // The half of a die is chosen at its decision, so a bit set must come
  // after it and a captured word before it.
  assert property (@(posedge clk) disable iff (!rst_n) rmw_access |-> rmw_decided)
  else $error("record: bit set before its die's decision");

  assert property (@(posedge clk) disable iff (!rst_n) cap_write |-> !cap_decided)
  else $error("record: captured word after its die's decision");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !cap_word)
  else $error("record: lookup met a captured word");

  // MAP ANSWERS
  // A shadow of every word written, and of the words a decision with no
  // valid copy reads as zero. Every read returns the word as it stood
  // before its own cycle, and a bit set writes back that word with its bit,
  // a capture in its data cycle included. The RAM keeps its words through
  // a reset, and so does the shadow.
  localparam int MAP_DEPTH = 1 << MAP_W;

  logic [WORD_BITS-1:0] shadow_q      [MAP_DEPTH];
  logic                 written_q     [MAP_DEPTH];
  logic [MAP_DEPTH-1:0] zero_q;
  logic                 read_check_q;
  logic [WORD_BITS-1:0] read_expect_q;
  logic [WORD_BITS-1:0] word_now;
  logic                 word_known;

  assign word_now   = zero_q[map_addr] ? '0 : shadow_q[map_addr];
  assign word_known = zero_q[map_addr] || written_q[map_addr];

  initial begin
    for (int word = 0; word < MAP_DEPTH; word++) begin
      written_q[word] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (map_en && map_we) begin
      written_q[map_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (map_en && map_we) begin
      shadow_q[map_addr] <= map_wr_data;
    end
    read_check_q  <= rst_n && map_en && !map_we && word_known;
    read_expect_q <= word_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= '0;
    end else if (scan_start) begin
      zero_q <= '0;
    end else begin
      if (zero_set) begin
        for (int word = 0; word < WORDS; word++) begin
          zero_q[zero_base+MAP_W'(word)] <= 1'b1;
        end
      end
      if (map_en && map_we) begin
        zero_q[map_addr] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> (map_word == read_expect_q))
  else $error("record: map read %0h, expected %0h", map_word, read_expect_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (rmw_write && word_known) |-> (map_wr_data == (word_now | (WORD_BITS'(1) << rmw_bit))))
  else $error("record: bit set wrote %0h over %0h", map_wr_data, word_now);

endmodule

bind sm_chunk_record sm_chunk_record_checker #(
    .NUM_PU    (NUM_PU),
    .MAP_W     (MAP_W),
    .WORD_BITS (WORD_BITS),
    .WORD_BIT_W(WORD_BIT_W),
    .WORDS     (WORDS)
) u_record_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op              (op),
    .end_valid       (end_valid),
    .end_ready       (end_ready),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .offline_valid   (offline_valid),
    .offline_in_ready(off_in_ready),
    .capture_push    (cap_push),
    .capture_in_ready(cap_in_ready),
    .waiting_end     (w_state_q == W_WAIT),
    .image           (image),
    .image_retired   (image_retired),
    .op_retired      (retired_q[w_pu_q]),
    .scan_start      (scan_start),
    .new_retired     (die_offline & ~retired_q),
    .pending         (pending_q),
    .retired         (retired_q),
    .idle            (idle),
    .rmw_access      (rmw_access),
    .rmw_write       (rmw_state_q == RMW_WRITE),
    .rmw_bit         (rmw_place[WORD_BIT_W-1:0]),
    .cap_word        (cap_word),
    .cap_write       (cap_write),
    .stage_want      (stage_want),
    .stage_read      (stage_read),
    .map_en          (map_en),
    .map_we          (map_we),
    .map_addr        (map_addr),
    .map_wr_data     (map_wr_data),
    .map_word        (map_word),
    .zero_set        (decide_now && !any_valid && !scan_start),
    .zero_base       ({decide_pu, 1'b0, MAP_WORD_W'(0)}),
    .rmw_decided     (ready_q[rmw_pu_q]),
    .cap_decided     (ready_q[cap_sel.pu])
);
