// Assertions on the PRP page table: port sharing, write queue and looked-up bases.
module sm_dma_prp_checker
  import sm_pkg::*;
  import sm_dma_pkg::*;
#(
    parameter  int WRITE_DEPTH = 2,
    localparam int COUNT_W     = $clog2(WRITE_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          table_rd_en,
    input logic                          table_wr_en,
    input logic                          lookup_grant_valid,
    input logic        [    COUNT_W-1:0] write_count_q,
    input logic                          write_push,
    input logic                          parse_write,
    input logic        [      TAG_W-1:0] par_tag_q,
    input logic        [            5:0] par_index,
    input logic        [PAGE_BASE_W-1:0] par_base,
    input logic                          setup_second_write,
    input logic        [      TAG_W-1:0] set_tag_q,
    input logic        [PAGE_BASE_W-1:0] set_base,
    input logic        [      TAG_W-1:0] lookup_pick_tag,
    input logic        [ PAGE_IDX_W-1:0] lookup_pick_page,
    input logic                          lookup_rsp_any,
    input logic        [PAGE_BASE_W-1:0] lookup_rsp_base,
    input logic                          hold_valid_q,
    input sm_prp_req_t                   hold_q,
    input logic                          setup_accept,
    input logic        [   NUM_TAGS-1:0] prp_ready,
    input logic        [   NUM_TAGS-1:0] prp_failed
);

  localparam int TABLE_DEPTH = NUM_TAGS * MAX_ENTRIES;
  localparam int INDEX_W = $clog2(TABLE_DEPTH);

  // PORT RULE
  property one_access_a_cycle;
    @(posedge clk) disable iff (!rst_n) !(table_rd_en && table_wr_en);
  endproperty

  property lookup_waits_one_cycle;
    @(posedge clk) disable iff (!rst_n)
      (lookup_grant_valid && !table_rd_en) |=> (table_rd_en || !lookup_grant_valid);
  endproperty

  property write_waits_one_cycle;
    @(posedge clk) disable iff (!rst_n) ((write_count_q != '0) && !table_wr_en) |=> table_wr_en;
  endproperty

  property queue_has_room;
    @(posedge clk) disable iff (!rst_n) write_push |-> (32'(write_count_q) < WRITE_DEPTH);
  endproperty

  property queue_in_range;
    @(posedge clk) disable iff (!rst_n) 32'(write_count_q) <= WRITE_DEPTH;
  endproperty

  assert property (one_access_a_cycle)
  else $error("PRP table: read and write in one cycle");
  assert property (lookup_waits_one_cycle)
  else $error("PRP table: lookup held off two cycles");
  assert property (write_waits_one_cycle)
  else $error("PRP table: queued write held off two cycles");
  assert property (queue_has_room)
  else $error("PRP table: write queue overflow");
  assert property (queue_in_range)
  else $error("PRP table: write queue count past its depth");

  // REQUEST REGISTER
  // sm_vector takes a request as handed over once the register holds it,
  // so its tag must show no old state until the setup has run.
  sm_hs_checker #(
      .WIDTH($bits(sm_prp_req_t)),
      .NAME ("PRP request register")
  ) u_hold_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hold_valid_q),
      .ready  (setup_accept),
      .payload(hold_q)
  );

  property held_tag_clear;
    @(posedge clk) disable iff (!rst_n)
      hold_valid_q |-> (!prp_ready[hold_q.tag] && !prp_failed[hold_q.tag]);
  endproperty

  assert property (held_tag_clear)
  else $error("PRP request register: tag %0d shows old flags", $sampled(hold_q.tag));

  // SHADOW TABLE
  // Every page written is kept here as it is parsed, and a lookup must
  // return it whether the word is in the RAM or still queued.
  logic [PAGE_BASE_W-1:0] shadow      [TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] known_q;
  logic [    INDEX_W-1:0] read_index;
  logic [PAGE_BASE_W-1:0] expect_s1_q;
  logic [PAGE_BASE_W-1:0] expect_s2_q;
  logic                   check_s1_q;
  logic                   check_s2_q;

  assign read_index = {lookup_pick_tag, 6'(lookup_pick_page - 1'b1)};

  always_ff @(posedge clk) begin
    if (parse_write) begin
      shadow[{par_tag_q, par_index}] <= par_base;
    end
    if (setup_second_write) begin
      shadow[{set_tag_q, 6'd0}] <= set_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q    <= '0;
      check_s1_q <= 1'b0;
      check_s2_q <= 1'b0;
    end else begin
      if (parse_write) begin
        known_q[{par_tag_q, par_index}] <= 1'b1;
      end
      if (setup_second_write) begin
        known_q[{set_tag_q, 6'd0}] <= 1'b1;
      end
      check_s1_q <= table_rd_en && (lookup_pick_page != '0) && known_q[read_index];
      check_s2_q <= check_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (table_rd_en) begin
      expect_s1_q <= shadow[read_index];
    end
    expect_s2_q <= expect_s1_q;
  end

  property lookup_returns_last_write;
    @(posedge clk) disable iff (!rst_n)
      (lookup_rsp_any && check_s2_q) |-> (lookup_rsp_base == expect_s2_q);
  endproperty

  assert property (lookup_returns_last_write)
  else
    $error(
        "PRP table: lookup returned %h, last written %h",
        $sampled(
            lookup_rsp_base
        ),
        $sampled(
            expect_s2_q
        )
    );

endmodule

bind sm_dma_prp sm_dma_prp_checker #(
    .WRITE_DEPTH(WRITE_DEPTH)
) u_dma_prp_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .table_rd_en       (table_rd_en),
    .table_wr_en       (table_wr_en),
    .lookup_grant_valid(lookup_grant_valid),
    .write_count_q     (write_count_q),
    .write_push        (write_push),
    .parse_write       (parse_write),
    .par_tag_q         (par_tag_q),
    .par_index         (par_index),
    .par_base          (par_base),
    .setup_second_write(setup_second_write),
    .set_tag_q         (set_tag_q),
    .set_base          (set_prp2_q[HOST_ADDR_W-1:PAGE_OFS_W]),
    .lookup_pick_tag   (lookup_pick_tag),
    .lookup_pick_page  (lookup_pick_page),
    .lookup_rsp_any    (|lookup_rsp_valid),
    .lookup_rsp_base   (lookup_rsp_base),
    .hold_valid_q      (hold_valid_q),
    .hold_q            (hold_q),
    .setup_accept      (setup_accept),
    .prp_ready         (prp_ready),
    .prp_failed        (prp_failed)
);
