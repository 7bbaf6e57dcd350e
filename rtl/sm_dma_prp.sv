// PRP walker and per-tag host page table.
module sm_dma_prp
  import sm_pkg::*;
  import sm_dma_pkg::*;
#(
    parameter int NUM_LOOKUPS = 2,
    parameter int NUM_FAILS   = 2
) (
    input logic clk,
    input logic rst_n,

    // COMMAND SETUP
    input  logic        vector_dma_prp_valid,
    input  sm_prp_req_t vector_dma_prp,
    output logic        dma_vector_prp_ready,

    // LIST READS
    output logic            rd_valid,
    input  logic            rd_ready,
    output sm_host_rd_req_t rd,
    input  logic            rsp_valid,
    output logic            rsp_ready,
    input  sm_host_rd_rsp_t rsp,

    // PAGE LOOKUPS, answered two cycles after the request is taken
    input  logic [NUM_LOOKUPS-1:0]                 lookup_valid,
    output logic [NUM_LOOKUPS-1:0]                 lookup_ready,
    input  logic [NUM_LOOKUPS-1:0][     TAG_W-1:0] lookup_tag,
    input  logic [NUM_LOOKUPS-1:0][PAGE_IDX_W-1:0] lookup_page,
    output logic [NUM_LOOKUPS-1:0]                 lookup_rsp_valid,
    output logic [PAGE_BASE_W-1:0]                 lookup_rsp_base,

    // TRANSFER FAILURES
    input logic [NUM_FAILS-1:0]            fail_valid,
    input logic [NUM_FAILS-1:0][TAG_W-1:0] fail_tag,

    // TAG STATE
    output logic [NUM_TAGS-1:0]                 prp_ready,
    output logic [NUM_TAGS-1:0]                 prp_failed,
    output logic [NUM_TAGS-1:0][PAGE_OFS_W-1:0] prp_offset,

    output logic idle
);

  localparam int TABLE_DEPTH = NUM_TAGS * MAX_ENTRIES;  // pages 1 to 64 of every tag
  localparam int TABLE_LANES = 2;  // pages to a table word
  localparam int TABLE_WORDS = TABLE_DEPTH / TABLE_LANES;
  localparam int TABLE_AW = $clog2(TABLE_WORDS);
  localparam int TABLE_WORD_W = TABLE_LANES * PAGE_BASE_W;
  localparam int WRITE_DEPTH = 2;  // table words waiting for the port
  localparam int LIST_SLOT_W = 9;  // 8-byte entry within a 4 KiB list page
  localparam int WALK_ADDR_W = HOST_ADDR_W - 3;
  localparam int LOOKUP_W = (NUM_LOOKUPS > 1) ? $clog2(NUM_LOOKUPS) : 1;

  typedef enum logic [1:0] {
    PAGES_ONE,
    PAGES_TWO,
    PAGES_LIST
  } pages_e;

  typedef enum logic {
    SET_IDLE,
    SET_PAGES
  } set_state_e;

  function automatic logic [WALK_W-1:0] lowest_walk(input logic [NUM_WALKS-1:0] bits);
    logic [WALK_W-1:0] index;
    index = '0;
    for (int i = NUM_WALKS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = WALK_W'(i);
      end
    end
    return index;
  endfunction

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // REQUEST REGISTER
  // A request waits here one cycle before its setup, so that the ready to
  // sm_vector comes from a flop. A setup takes two cycles, so one place
  // keeps the rate. sm_vector goes on as soon as the request is taken,
  // so the old state of its tag is dropped from then on (see TAG FLAGS).
  logic        hold_valid_q;
  logic        hold_valid_next;
  logic        request_ready_q;  // a flop of its own, so the port carries no fan-out
  sm_prp_req_t hold_q;
  logic        request_push;
  logic        setup_accept;

  assign dma_vector_prp_ready = request_ready_q;
  assign request_push = vector_dma_prp_valid && request_ready_q;
  assign hold_valid_next = request_push || (hold_valid_q && !setup_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q    <= 1'b0;
      request_ready_q <= 1'b0;
    end else begin
      hold_valid_q    <= hold_valid_next;
      request_ready_q <= !hold_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (request_push) begin
      hold_q <= vector_dma_prp;
    end
  end

  // PAGE TABLES
  // Page 0 of every tag sits in a register file of its own. Pages 1 to 64
  // sit two to a word in one-port RAM (see PORT SHARING).
  logic                    page0_wr_en;
  logic [ PAGE_BASE_W-1:0] page0_rd_data;
  logic                    table_rd_en;
  logic                    table_wr_en;
  logic [    TABLE_AW-1:0] table_addr;
  logic [TABLE_WORD_W-1:0] table_rd_word;
  logic [       TAG_W-1:0] lookup_pick_tag;
  logic [  PAGE_IDX_W-1:0] lookup_pick_page;
  logic [    TABLE_AW-1:0] lookup_word;
  logic [    TABLE_AW-1:0] write_addr_q     [WRITE_DEPTH];
  logic [TABLE_WORD_W-1:0] write_word_q     [WRITE_DEPTH];

  sm_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(PAGE_BASE_W)
  ) u_page0 (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(lookup_pick_tag),
      .rd_data(page0_rd_data),
      .wr_en  (page0_wr_en),
      .wr_addr(hold_q.tag),
      .wr_data(hold_q.prp1[HOST_ADDR_W-1:PAGE_OFS_W])
  );

  sm_ram_sp #(
      .DEPTH(TABLE_WORDS),
      .WIDTH(TABLE_WORD_W)
  ) u_table (
      .clk  (clk),
      .en   (table_rd_en || table_wr_en),
      .we   (table_wr_en),
      .addr (table_addr),
      .wdata(write_word_q[0]),
      .rdata(table_rd_word)
  );

  // SETUP
  set_state_e                   set_state_q;
  pages_e                       set_kind_q;
  logic       [      TAG_W-1:0] set_tag_q;
  logic       [HOST_ADDR_W-1:3] set_prp2_q;
  logic       [ PAGE_IDX_W-1:0] set_left_q;
  logic       [ PAGE_IDX_W-1:0] setup_pages;  // pages after the first
  logic                         setup_second_write;
  logic                         setup_done;
  logic                         setup_walk;

  logic       [  NUM_WALKS-1:0] walk_valid_q;
  logic       [  NUM_WALKS-1:0] walk_stale_q;
  logic                         parse_write;
  logic                         parse_push;
  logic                         fail_push;
  logic                         write_push;
  logic                         write_room;

  assign setup_pages = {1'b0, hold_q.last_entry} + PAGE_IDX_W'(hold_q.prp1[PAGE_OFS_W-1:0] != '0);

  assign setup_accept = hold_valid_q && (set_state_q == SET_IDLE)
                     && ((setup_pages < PAGE_IDX_W'(2)) || (walk_valid_q != '1));
  assign page0_wr_en = setup_accept;

  assign setup_second_write = (set_state_q == SET_PAGES) && (set_kind_q == PAGES_TWO)
                           && !parse_push && !fail_push && write_room;
  assign setup_walk = (set_state_q == SET_PAGES) && (set_kind_q == PAGES_LIST);
  assign setup_done         = (set_state_q == SET_PAGES)
                           && ((set_kind_q == PAGES_ONE) || setup_second_write || setup_walk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_state_q <= SET_IDLE;
    end else if (setup_accept) begin
      set_state_q <= SET_PAGES;
    end else if (setup_done) begin
      set_state_q <= SET_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_accept) begin
      set_tag_q <= hold_q.tag;
      set_prp2_q <= hold_q.prp2[HOST_ADDR_W-1:3];
      set_left_q <= setup_pages;
      set_kind_q <= (setup_pages == '0) ? PAGES_ONE
                  : (setup_pages == PAGE_IDX_W'(1)) ? PAGES_TWO : PAGES_LIST;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_accept) begin
      prp_offset[hold_q.tag] <= hold_q.prp1[PAGE_OFS_W-1:0];
    end
  end

  // WALK CONTEXTS
  logic [  NUM_WALKS-1:0]                  walk_issue_q;
  logic [  NUM_WALKS-1:0][      TAG_W-1:0] walk_tag_q;
  logic [  NUM_WALKS-1:0][ PAGE_IDX_W-1:0] walk_page_q;  // next page index to fill
  logic [  NUM_WALKS-1:0][ PAGE_IDX_W-1:0] walk_left_q;  // pages still to find
  logic [  NUM_WALKS-1:0][WALK_ADDR_W-1:0] walk_addr_q;  // next list entry, in 8-byte units
  logic [  NUM_WALKS-1:0][            5:0] walk_count_q;  // entries asked for by the read in flight
  logic [  NUM_WALKS-1:0][PAGE_BASE_W-1:0] walk_hold_q;  // even page waiting for its odd neighbour
  logic [     WALK_W-1:0]                  walk_new;
  logic [     WALK_W-1:0]                  walk_next;
  logic [            5:0]                  walk_next_count;
  logic                                    issue_load;

  logic                                    parse_finish;
  logic                                    parse_keep;
  logic [     WALK_W-1:0]                  par_walk_q;
  logic [ PAGE_IDX_W-1:0]                  parse_page_next;
  logic [ PAGE_IDX_W-1:0]                  parse_left_next;
  logic [WALK_ADDR_W-1:0]                  parse_addr_next;
  logic [PAGE_BASE_W-1:0]                  parse_hold_next;

  assign walk_new  = lowest_walk(~walk_valid_q);
  assign walk_next = lowest_walk(walk_issue_q & ~walk_stale_q);

  // One read covers the entries still needed up to the end of the 256-byte block.
  always_comb begin
    walk_next_count = 6'd32 - {1'b0, walk_addr_q[walk_next][4:0]};
    if (walk_left_q[walk_next] < PAGE_IDX_W'(walk_next_count)) begin
      walk_next_count = 6'(walk_left_q[walk_next]);
    end
  end

  logic rd_valid_q;

  assign issue_load = !rd_valid_q && ((walk_issue_q & ~walk_stale_q) != '0);

  // A command can complete, and its tag return, while its list is still
  // being walked (every entry failed its check). A new request of that tag
  // marks the old walk stale while it waits for its setup: the walk drains
  // the read it has in flight without touching the table or the flags, and
  // a stale walk waiting to read ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_stale_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (hold_valid_q && walk_valid_q[w] && (walk_tag_q[w] == hold_q.tag)) begin
          walk_stale_q[w] <= 1'b1;
        end else if (setup_walk && (walk_new == WALK_W'(w))) begin
          walk_stale_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
      walk_issue_q <= '0;
    end else begin
      if (setup_walk) begin
        walk_valid_q[walk_new] <= 1'b1;
        walk_issue_q[walk_new] <= 1'b1;
      end
      if (issue_load) begin
        walk_issue_q[walk_next] <= 1'b0;
      end
      if (parse_finish) begin
        walk_valid_q[par_walk_q] <= parse_keep;
        walk_issue_q[par_walk_q] <= parse_keep;
      end
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (walk_stale_q[w] && walk_issue_q[w]) begin
          walk_valid_q[w] <= 1'b0;
          walk_issue_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_walk) begin
      walk_tag_q[walk_new]  <= set_tag_q;
      walk_page_q[walk_new] <= PAGE_IDX_W'(1);
      walk_left_q[walk_new] <= set_left_q;
      walk_addr_q[walk_new] <= set_prp2_q;
    end
    if (issue_load) begin
      walk_count_q[walk_next] <= walk_next_count;
    end
    if (parse_finish && parse_keep) begin
      walk_page_q[par_walk_q] <= parse_page_next;
      walk_left_q[par_walk_q] <= parse_left_next;
      walk_addr_q[par_walk_q] <= parse_addr_next;
      walk_hold_q[par_walk_q] <= parse_hold_next;
    end
  end

  // LIST READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (issue_load) begin
      rd_valid_q <= 1'b1;
    end else if (rd_ready) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      rd.addr   <= {walk_addr_q[walk_next], 3'b000};
      rd.nbytes <= {walk_next_count, 3'b000};
      rd.ctx    <= 16'(walk_next);
    end
  end

  assign rd_valid = rd_valid_q;

  // LIST PARSE
  logic                   par_active_q;
  logic                   par_failed_q;
  logic [      TAG_W-1:0] par_tag_q;
  logic [ PAGE_IDX_W-1:0] par_page_q;
  logic [ PAGE_IDX_W-1:0] par_left_q;
  logic [WALK_ADDR_W-1:0] par_addr_q;
  logic [            5:0] par_count_q;
  logic [PAGE_BASE_W-1:0] par_hold_q;
  logic [HOST_ADDR_W-1:3] par_entry;
  logic [PAGE_BASE_W-1:0] par_base;
  logic [            5:0] par_index;  // table index of the page
  logic                   par_valid;
  logic                   par_chain;
  logic                   parse_entry;
  logic                   par_stale;
  logic                   par_consume;
  logic                   par_failed;
  logic [     WALK_W-1:0] rsp_walk;

  assign rsp_walk = rsp.ctx[WALK_W-1:0];
  assign par_entry = par_addr_q[0] ? rsp.data[127:67] : rsp.data[63:3];
  assign par_base = par_entry[HOST_ADDR_W-1:PAGE_OFS_W];
  assign par_index = 6'(par_page_q - 1'b1);

  // The parser waits while the table's write queue is full.
  assign par_valid = rsp_valid && write_room;

  // The last slot of a list page points to the next list page while more
  // than one entry is still needed.
  assign par_chain = (par_addr_q[LIST_SLOT_W-1:0] == '1) && (par_left_q > PAGE_IDX_W'(1));
  assign parse_entry = par_active_q && par_valid && !rsp.error && (par_count_q != '0) && !par_chain;
  assign par_stale = walk_stale_q[par_walk_q] || (hold_valid_q && (hold_q.tag == par_tag_q));
  assign parse_write = parse_entry && !par_stale;
  assign par_consume = par_active_q && par_valid
                    && (rsp.error || (par_count_q == '0) || par_chain || par_addr_q[0]
                        || (par_count_q == 6'd1));
  assign par_failed = par_failed_q || rsp.error;

  assign rsp_ready = par_consume;
  assign parse_finish = par_consume && rsp.last;

  assign parse_page_next = parse_entry ? par_page_q + 1'b1 : par_page_q;
  assign parse_left_next = parse_entry ? par_left_q - 1'b1 : par_left_q;
  assign parse_addr_next = par_chain ? par_entry : parse_entry ? par_addr_q + 1'b1 : par_addr_q;
  assign parse_hold_next = (parse_entry && !par_index[0]) ? par_base : par_hold_q;
  assign parse_keep = !par_failed && !par_stale && (parse_left_next != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_active_q <= 1'b0;
    end else if (!par_active_q && par_valid) begin
      par_active_q <= 1'b1;
    end else if (parse_finish) begin
      par_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!par_active_q && par_valid) begin
      par_walk_q   <= rsp_walk;
      par_tag_q    <= walk_tag_q[rsp_walk];
      par_page_q   <= walk_page_q[rsp_walk];
      par_left_q   <= walk_left_q[rsp_walk];
      par_addr_q   <= walk_addr_q[rsp_walk];
      par_count_q  <= walk_count_q[rsp_walk];
      par_hold_q   <= walk_hold_q[rsp_walk];
      par_failed_q <= 1'b0;
    end else if (par_active_q && par_valid) begin
      par_hold_q   <= parse_hold_next;
      par_page_q   <= parse_page_next;
      par_left_q   <= parse_left_next;
      par_addr_q   <= parse_addr_next;
      par_failed_q <= par_failed;
      if (par_chain || rsp.error) begin
        par_count_q <= '0;
      end else if (parse_entry) begin
        par_count_q <= par_count_q - 1'b1;
      end
    end
  end

  // TABLE WRITES
  // A table word is written whole, because the macros have no write mask.
  // An even page waits in its walk for the odd page that completes the word.
  // The last page of a list, or an even page left by a failed list, is
  // written alone with a copy of itself in the other half, which is never
  // looked up.
  logic [    TABLE_AW-1:0] push_addr;
  logic [TABLE_WORD_W-1:0] push_word;

  assign parse_push = parse_write && (par_index[0] || (par_left_q == PAGE_IDX_W'(1)));
  assign fail_push  = parse_finish && !par_stale && par_failed && par_index[0];
  assign write_push = parse_push || fail_push || setup_second_write;

  always_comb begin
    push_addr = {set_tag_q, 5'd0};
    push_word = {2{set_prp2_q[HOST_ADDR_W-1:PAGE_OFS_W]}};
    if (parse_push) begin
      push_addr = {par_tag_q, par_index[5:1]};
      push_word = {par_base, par_index[0] ? par_hold_q : par_base};
    end else if (fail_push) begin
      push_addr = {par_tag_q, par_index[5:1]};
      push_word = {2{par_hold_q}};
    end
  end

  // WRITE QUEUE
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_count_q;
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_slot;

  assign write_room = (write_count_q != ($clog2(WRITE_DEPTH + 1))'(WRITE_DEPTH));
  assign write_slot = write_count_q - ($clog2(WRITE_DEPTH + 1))'(table_wr_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (write_push != table_wr_en) begin
      write_count_q <= write_push ? write_count_q + 1'b1 : write_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WRITE_DEPTH; i++) begin
      if (write_push && (write_slot == ($clog2(WRITE_DEPTH + 1))'(i))) begin
        write_addr_q[i] <= push_addr;
        write_word_q[i] <= push_word;
      end else if (table_wr_en && (i < WRITE_DEPTH - 1)) begin
        write_addr_q[i] <= write_addr_q[i+1];
        write_word_q[i] <= write_word_q[i+1];
      end
    end
  end

  // TAG FLAGS
  // The flags of a tag read clear from the cycle after its request is taken
  // and stay clear until its setup starts, so that an older setup of the tag
  // that ends in the meantime sets nothing. The clears come last and win.
  // The flag registers are cleared from the request register and not from
  // the port, to keep the tag decode off the input path, so the outputs
  // mask the waiting tag for the one cycle in between.
  logic [NUM_TAGS-1:0] prp_ready_q;
  logic [NUM_TAGS-1:0] prp_failed_q;
  logic [NUM_TAGS-1:0] hold_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_ready_q  <= '0;
      prp_failed_q <= '0;
    end else begin
      if (setup_done && !setup_walk) begin
        prp_ready_q[set_tag_q] <= 1'b1;
      end
      if (parse_finish && !parse_keep && !par_stale) begin
        prp_ready_q[par_tag_q] <= 1'b1;
        if (par_failed) begin
          prp_failed_q[par_tag_q] <= 1'b1;
        end
      end
      for (int i = 0; i < NUM_FAILS; i++) begin
        if (fail_valid[i]) begin
          prp_failed_q[fail_tag[i]] <= 1'b1;
        end
      end
      if (hold_valid_q) begin
        prp_ready_q[hold_q.tag]  <= 1'b0;
        prp_failed_q[hold_q.tag] <= 1'b0;
      end
    end
  end

  always_comb begin
    hold_mask = '0;
    hold_mask[hold_q.tag] = hold_valid_q;
  end

  assign prp_ready  = prp_ready_q & ~hold_mask;
  assign prp_failed = prp_failed_q & ~hold_mask;

  // LOOKUPS
  logic [ NUM_LOOKUPS-1:0] lookup_grant;
  logic [    LOOKUP_W-1:0] lookup_grant_index;
  logic                    lookup_grant_valid;
  logic [             5:0] lookup_index;
  logic [ WRITE_DEPTH-1:0] forward_hit;
  logic [TABLE_WORD_W-1:0] forward_word;
  logic                    s1_valid_q;
  logic [    LOOKUP_W-1:0] s1_requester_q;
  logic                    s1_first_q;
  logic                    s1_lane_q;
  logic                    s1_forward_q;
  logic [TABLE_WORD_W-1:0] s1_forward_word_q;
  logic [TABLE_WORD_W-1:0] s1_word;

  // PORT SHARING
  // Lookups and queued writes share the table's port. When both want it,
  // the write goes unless the port wrote in the cycle before, so each side
  // waits at most one cycle.
  logic                    port_wrote_q;
  logic                    lookup_want;
  logic                    write_want;

  assign lookup_want = lookup_grant_valid;
  assign write_want  = (write_count_q != '0);
  assign table_wr_en = write_want && (!lookup_want || !port_wrote_q);
  assign table_rd_en = lookup_want && !table_wr_en;
  assign table_addr  = table_wr_en ? write_addr_q[0] : lookup_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wrote_q <= 1'b0;
    end else begin
      port_wrote_q <= table_wr_en;
    end
  end

  sm_rr_arb #(
      .N(NUM_LOOKUPS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lookup_valid & {NUM_LOOKUPS{live_q}}),
      .advance    (table_rd_en),
      .grant      (lookup_grant),
      .grant_index(lookup_grant_index),
      .grant_valid(lookup_grant_valid)
  );

  assign lookup_ready     = lookup_grant & {NUM_LOOKUPS{table_rd_en}};
  assign lookup_pick_tag  = lookup_tag[lookup_grant_index];
  assign lookup_pick_page = lookup_page[lookup_grant_index];
  assign lookup_index     = 6'(lookup_pick_page - 1'b1);
  assign lookup_word      = {lookup_pick_tag, lookup_index[5:1]};

  // A word still in the write queue is forwarded, the newest first.
  always_comb begin
    forward_word = write_word_q[0];
    for (int i = 0; i < WRITE_DEPTH; i++) begin
      forward_hit[i] = (32'(write_count_q) > i) && (write_addr_q[i] == lookup_word);
      if (forward_hit[i]) begin
        forward_word = write_word_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q       <= 1'b0;
      lookup_rsp_valid <= '0;
    end else begin
      s1_valid_q       <= table_rd_en;
      lookup_rsp_valid <= '0;
      if (s1_valid_q) begin
        lookup_rsp_valid[s1_requester_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_rd_en) begin
      s1_requester_q    <= lookup_grant_index;
      s1_first_q        <= (lookup_pick_page == '0);
      s1_lane_q         <= lookup_index[0];
      s1_forward_q      <= (forward_hit != '0);
      s1_forward_word_q <= forward_word;
    end
  end

  assign s1_word = s1_forward_q ? s1_forward_word_q : table_rd_word;

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      lookup_rsp_base <= s1_first_q ? page0_rd_data
                       : s1_lane_q ? s1_word[PAGE_BASE_W+:PAGE_BASE_W] : s1_word[PAGE_BASE_W-1:0];
    end
  end

  // IDLE
  assign idle = !hold_valid_q && (set_state_q == SET_IDLE) && (walk_valid_q == '0) && !rd_valid_q
             && !par_active_q && !s1_valid_q && (lookup_rsp_valid == '0) && (write_count_q == '0);

endmodule
