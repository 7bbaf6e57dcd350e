// Assertions on the LBA list store: port sharing, write queue, gather and read data.
module sm_vector_list_checker
  import sm_pkg::*;
  import sm_vector_pkg::*;
#(
    parameter int WRITE_DEPTH = 8,
    parameter int COUNT_W     = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   wr_valid,
    input logic [LIST_ADDR_W-1:0]                 wr_addr,
    input logic [            1:0]                 wr_lanes,
    input logic [            1:0][LBA_WORD_W-1:0] wr_words,
    input logic                                   wr_room,
    input logic                                   wr_take,
    input logic                                   quad_rd_en,
    input logic [QUAD_ADDR_W-1:0]                 quad_rd_addr,
    input logic                                   rd_en,
    input logic [LIST_ADDR_W-1:0]                 rd_addr,
    input logic [ LBA_WORD_W-1:0]                 rd_data,

    // internal
    input logic [    COUNT_W-1:0] count,
    input logic [            1:0] push_count,
    input logic                   gather_valid,
    input logic [QUAD_ADDR_W-1:0] gather_addr,
    input logic                   first_push,
    input logic [QUAD_ADDR_W-1:0] first_addr,
    input logic                   second_push,
    input logic [QUAD_ADDR_W-1:0] second_addr,
    input logic                   forward_hit
);

  localparam int ENTRIES = 1 << LIST_ADDR_W;

  logic                   pending;
  logic                   ram_read;
  logic [QUAD_ADDR_W-1:0] rd_quad;
  logic [LIST_ADDR_W-1:0] lane_addr[2];

  assign pending      = (count != '0);
  assign ram_read     = quad_rd_en;
  assign rd_quad      = rd_addr[LIST_ADDR_W-1:2];
  assign lane_addr[0] = wr_addr;
  assign lane_addr[1] = {wr_addr[LIST_ADDR_W-1:ENTRY_W], wr_addr[ENTRY_W-1:0] + 1'b1};

  // WRITE QUEUE
  assert property (@(posedge clk) disable iff (!rst_n)
                   (32'(count) + 32'(push_count)) <= WRITE_DEPTH)
  else $error("list write queue overflows: %0d queued, %0d pushed", count, push_count);

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $past(wr_room))
  else $error("list beat stored without room");

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $past(wr_take))
  else $error("list beat stored without being taken");

  // A queued write waits for at most two reads, because the walk never
  // reads the port in three cycles running.
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pending && ram_read) ##1 (pending && ram_read) |=> !ram_read)
  else $error("list write held back by a third read in a row");

  // Without room no beat enters, and the queue drains to six quads within
  // seven cycles.
  assert property (@(posedge clk) disable iff (!rst_n) !wr_room [* 7] |=> wr_room)
  else $error("list beats held back for more than seven cycles");

  // GATHER
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid && gather_valid && (wr_lanes != 2'b00)
                   |-> ((wr_lanes[0] ? lane_addr[0][LIST_ADDR_W-1:2] : lane_addr[1][LIST_ADDR_W-1:2])
                        == gather_addr))
  else $error("list beat outside the gathered quad %0h", gather_addr);

  // READS
  // The walk reads a list only after its last beat was stored, so a read
  // never meets a quad still being gathered or queued in the same cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_read |-> !(gather_valid && (gather_addr == quad_rd_addr))
                                && !(first_push && (first_addr == quad_rd_addr))
                                && !(second_push && (second_addr == quad_rd_addr)))
  else $error("list read of quad %0h meets its write", quad_rd_addr);

  // Every entry issued comes from the last quad read on its side of the
  // list store, or from the quad read in the same cycle.
  logic [1:0][QUAD_ADDR_W-1:0] last_quad_q;
  logic [1:0]                  last_quad_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_quad_valid_q <= '0;
    end else if (ram_read) begin
      last_quad_valid_q[quad_rd_addr[QUAD_ADDR_W-1]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      last_quad_q[quad_rd_addr[QUAD_ADDR_W-1]] <= quad_rd_addr;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_en
                   |-> (ram_read && (quad_rd_addr == rd_quad))
                       || (last_quad_valid_q[rd_addr[LIST_ADDR_W-1]]
                           && (last_quad_q[rd_addr[LIST_ADDR_W-1]] == rd_quad)))
  else $error("list read of entry %0h without its quad", rd_addr);

  // Every entry read returns the word last stored for it.
  logic [LBA_WORD_W-1:0] shadow_q       [ENTRIES];
  logic                  known_q        [ENTRIES];
  logic                  expect_valid_q;
  logic [LBA_WORD_W-1:0] expect_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < ENTRIES; index++) begin
        known_q[index] <= 1'b0;
      end
      expect_valid_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (wr_valid && wr_lanes[lane]) begin
          known_q[lane_addr[lane]] <= 1'b1;
        end
      end
      expect_valid_q <= rd_en && known_q[rd_addr];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (wr_valid && wr_lanes[lane]) begin
        shadow_q[lane_addr[lane]] <= wr_words[lane];
      end
    end
    if (rd_en) begin
      expect_word_q <= shadow_q[rd_addr];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) expect_valid_q |-> (rd_data == expect_word_q))
  else $error("list read returned %0h, stored %0h", rd_data, expect_word_q);

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n) ram_read && forward_hit);
  cover property (@(posedge clk) disable iff (!rst_n) ram_read && !rd_en);
  cover property (@(posedge clk) disable iff (!rst_n) (pending && ram_read) ##1 (pending && ram_read));
  cover property (@(posedge clk) disable iff (!rst_n) second_push);
  cover property (@(posedge clk) disable iff (!rst_n) !wr_room);

endmodule

bind sm_vector_list sm_vector_list_checker #(
    .WRITE_DEPTH(WRITE_DEPTH),
    .COUNT_W    (COUNT_W)
) u_list_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_valid    (wr_valid),
    .wr_addr     (wr_addr),
    .wr_lanes    (wr_lanes),
    .wr_words    (wr_words),
    .wr_room     (wr_room),
    .wr_take     (wr_take),
    .quad_rd_en  (quad_rd_en),
    .quad_rd_addr(quad_rd_addr),
    .rd_en       (rd_en),
    .rd_addr     (rd_addr),
    .rd_data     (rd_data),
    .count       (count_q),
    .push_count  (push_count),
    .gather_valid(gather_valid_q),
    .gather_addr (gather_addr_q),
    .first_push  (first_push),
    .first_addr  (first_addr),
    .second_push (second_push),
    .second_addr (second_addr),
    .forward_hit (forward_hit)
);
