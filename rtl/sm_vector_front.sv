// Command intake: tag allocation, header and PRP hand-off, LBA list fetch.
module sm_vector_front
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic idle,

    // SUBMISSIONS
    input  logic                queue_vector_cmd_valid,
    input  sm_sqe_t             queue_vector_cmd,
    output logic                vector_queue_cmd_ready,
    input  logic                queue_vector_tag_free_valid,
    input  logic    [TAG_W-1:0] queue_vector_tag_free,
    input  logic                queue_vector_abort_sq_valid,
    input  logic    [QID_W-1:0] queue_vector_abort_sq,
    output logic                vector_queue_abort_sq_done,

    // ABORT BY COMMAND IDENTIFIER
    input  logic          admin_vector_abort_valid,
    input  sm_abort_req_t admin_vector_abort,
    output logic          vector_admin_abort_ready,
    output logic          vector_admin_abort_done_valid,
    output logic          vector_admin_abort_found,

    // COMMAND START
    output logic        vector_recover_cmd_valid,
    output sm_cmd_hdr_t vector_recover_cmd,
    input  logic        recover_vector_cmd_ready,
    output logic        vector_dma_prp_valid,
    output sm_prp_req_t vector_dma_prp,
    input  logic        dma_vector_prp_ready,

    // LBA LIST
    output logic            vector_dma_rd_valid,
    output sm_host_rd_req_t vector_dma_rd,
    input  logic            dma_vector_rd_ready,
    input  logic            dma_vector_rsp_valid,
    input  sm_host_rd_rsp_t dma_vector_rsp,
    output logic            vector_dma_rsp_ready,

    // TO ADMISSION
    output logic                        cmd_valid,
    input  logic                        cmd_ready,
    output logic         [   TAG_W-1:0] cmd_tag,
    output sm_cmd_kind_e                cmd_kind,
    output logic         [ ENTRY_W-1:0] cmd_last,
    output logic         [STATUS_W-1:0] cmd_status,
    output logic         [NUM_TAGS-1:0] list_ready_next,  // next flags of queued tags
    output logic         [NUM_TAGS-1:0] list_error_next,
    output logic         [NUM_TAGS-1:0] aborted_next,
    output logic         [NUM_TAGS-1:0] requested_next,   // aborted by an Abort command
    input  logic                        admitted_valid,
    input  logic         [   TAG_W-1:0] admitted_tag,

    // LIST STORE
    output logic                                   list_wr_valid,
    output logic [LIST_ADDR_W-1:0]                 list_wr_addr,
    output logic [            1:0]                 list_wr_lanes,
    output logic [            1:0][LBA_WORD_W-1:0] list_wr_words,
    output logic                                   list_wr_end,
    input  logic                                   list_wr_room,
    output logic                                   list_wr_take,
    output logic                                   run_wr_en,
    output logic [ RUN_ADDR_W-1:0]                 run_wr_addr,
    output logic [MAX_ENTRIES-1:0]                 run_wr_data
);

  localparam int LIST_BYTES_W = $clog2(MAX_ENTRIES * 8 + 1);
  localparam int BEAT_W = 5;

  // LIST READ CONTEXT
  typedef struct packed {
    logic               part;  // second 256-byte piece
    logic               lane;  // list starts in the upper half of a beat
    logic               dest;  // destination list of a copy
    logic [ENTRY_W-1:0] last;
    logic [TAG_W-1:0]   tag;
  } list_ctx_t;

  // SQE INTAKE REGISTER
  // The SQE waits in a register ahead of the decode, so the port's valid and
  // payload reach only this register. It loads whenever it is empty, and its
  // ready is a flop that is low in reset.
  logic    sqe_valid_q;
  logic    sqe_ready_q;
  logic    sqe_valid_next;
  sm_sqe_t sqe_q;
  logic    accept;

  assign vector_queue_cmd_ready = sqe_ready_q;
  assign sqe_valid_next = sqe_valid_q ? !accept : (queue_vector_cmd_valid && sqe_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_valid_q <= 1'b0;
      sqe_ready_q <= 1'b0;
    end else begin
      sqe_valid_q <= sqe_valid_next;
      sqe_ready_q <= !sqe_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!sqe_valid_q) begin
      sqe_q <= queue_vector_cmd;
    end
  end

  // TAGS
  // The lowest free tag is picked from the registered busy set. A command is
  // taken at most every other cycle, so the pick always sees the last one.
  // A tag freed by sm_queue is registered first and leaves the busy set a
  // cycle later.
  logic [NUM_TAGS-1:0] busy_q;
  logic [NUM_TAGS-1:0] busy_next;
  logic [   TAG_W-1:0] lowest_free_index;
  logic                free_tag_valid_q;
  logic [   TAG_W-1:0] free_tag_q;
  logic                tag_free_valid_q;
  logic [   TAG_W-1:0] tag_free_q;
  logic                idle_q;

  // The search is a tree over halves, so its depth grows with TAG_W rather
  // than with NUM_TAGS. Each merged group keeps the index of its lower half
  // when that half has a free tag.
  function automatic logic [TAG_W-1:0] lowest_free_tag(input logic [NUM_TAGS-1:0] busy);
    logic [NUM_TAGS-1:0]            free;
    logic [NUM_TAGS-1:0][TAG_W-1:0] index;
    free  = ~busy;
    index = '0;
    for (int level = 0; level < TAG_W; level++) begin
      for (int group = 0; group < (NUM_TAGS >> (level + 1)); group++) begin
        index[group]        = free[2*group] ? index[2*group] : index[2*group+1];
        index[group][level] = !free[2*group];
        free[group]         = free[2*group] || free[2*group+1];
      end
    end
    return index[0];
  endfunction

  assign lowest_free_index = lowest_free_tag(busy_q);

  always_comb begin
    busy_next = busy_q;
    if (accept) begin
      busy_next[free_tag_q] = 1'b1;
    end
    if (tag_free_valid_q) begin
      busy_next[tag_free_q] = 1'b0;
    end
  end

  // Idle is registered from the next busy set, so the port sees a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= '0;
      free_tag_valid_q <= 1'b0;
      free_tag_q       <= '0;
      tag_free_valid_q <= 1'b0;
      idle_q           <= 1'b1;
    end else begin
      busy_q           <= busy_next;
      free_tag_valid_q <= !(&busy_q) && !accept;
      free_tag_q       <= lowest_free_index;
      tag_free_valid_q <= queue_vector_tag_free_valid;
      idle_q           <= !(|busy_next) && !sqe_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    tag_free_q <= queue_vector_tag_free;
  end

  assign idle = idle_q;

  logic         [    NUM_TAGS-1:0] copy_q;  // the tag holds a copy

  // INTAKE STAGE
  logic                            a_valid_q;
  logic         [       TAG_W-1:0] a_tag_q;
  logic         [       QID_W-1:0] a_sqid_q;
  logic         [            15:0] a_cid_q;
  logic         [             7:0] a_opcode_q;
  sm_cmd_kind_e                    a_kind_q;
  logic         [    STATUS_W-1:0] a_status_q;
  logic         [     ENTRY_W-1:0] a_last_q;
  logic         [            63:0] a_prp1_q;
  logic         [            63:0] a_prp2_q;
  logic         [            63:0] a_list_q;  // list address, or the LBA itself
  logic         [            63:0] a_dest_list_q;  // copy destination list, or its LBA
  logic                            a_copy_q;
  logic         [             8:0] a_first_bytes_q;  // list bytes in the first read
  logic         [             8:0] a_second_bytes_q;  // list bytes in the second read
  logic                            a_hdr_done_q;
  logic                            a_prp_done_q;
  logic         [             2:0] a_parts_q;  // list reads still to queue
  logic         [             1:0] a_inject_q;  // single LBAs still to store
  logic                            a_done;

  logic         [            15:0] sqe_cid;
  logic         [            31:0] sqe_nsid;
  logic         [             7:0] sqe_opcode;
  logic         [     ENTRY_W-1:0] sqe_nlb;
  logic         [            63:0] sqe_list;
  logic         [LIST_BYTES_W-1:0] sqe_list_bytes;
  logic         [            12:0] sqe_list_end;
  logic         [            63:0] sqe_dest_list;
  logic         [            12:0] sqe_dest_list_end;
  logic                            sqe_copy;
  logic                            sqe_list_bad;
  sm_cmd_kind_e                    sqe_kind;
  logic         [    STATUS_W-1:0] sqe_status;

  assign sqe_opcode = sqe_q.sqe[7:0];
  assign sqe_cid = sqe_q.sqe[31:16];
  assign sqe_nsid = sqe_q.sqe[63:32];
  assign sqe_nlb = sqe_q.sqe[32*12+ENTRY_W-1-:ENTRY_W];
  assign sqe_list = sqe_q.sqe[32*10+63-:64];
  assign sqe_list_bytes = LIST_BYTES_W'({sqe_nlb, 3'b000}) + LIST_BYTES_W'(8);
  assign sqe_list_end = 13'(sqe_list[11:0]) + 13'(sqe_list_bytes);
  assign sqe_dest_list = sqe_q.sqe[32*14+63-:64];
  assign sqe_dest_list_end = 13'(sqe_dest_list[11:0]) + 13'(sqe_list_bytes);
  assign sqe_copy = (sqe_opcode == OPC_IO_VEC_COPY);
  assign sqe_list_bad   = (sqe_list[2:0] != 3'b000) || (sqe_list_end > 13'd4096)
                       || (sqe_copy && ((sqe_dest_list[2:0] != 3'b000) || (sqe_dest_list_end > 13'd4096)));

  always_comb begin
    sqe_kind   = CMD_FAIL;
    sqe_status = ST_SUCCESS;
    case (sqe_opcode)
      OPC_IO_VEC_READ:    sqe_kind = CMD_READ;
      OPC_IO_VEC_WRITE:   sqe_kind = CMD_WRITE;
      OPC_IO_CHUNK_RESET: sqe_kind = CMD_RESET;
      OPC_IO_VEC_COPY:    sqe_kind = CMD_COPY;
      default:            sqe_status = ST_INVALID_OPCODE;
    endcase
    if (sqe_status == ST_SUCCESS) begin
      if (sqe_nsid != 32'd1) begin
        sqe_status = ST_INVALID_NS;
      end else if ((sqe_nlb != '0) && sqe_list_bad) begin
        sqe_status = ST_INVALID_FIELD;
      end
    end
    if (sqe_status != ST_SUCCESS) begin
      sqe_kind = CMD_FAIL;
    end
  end

  assign accept = sqe_valid_q && !a_valid_q && free_tag_valid_q;

  // list reads go out through a short queue
  logic                  list_req_valid;
  sm_host_rd_req_t       list_req;
  logic                  list_req_ready;
  logic                  inject_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [1:0] list_req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_done = a_valid_q && a_hdr_done_q && a_prp_done_q && (a_parts_q == '0) && (a_inject_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q    <= 1'b0;
      a_hdr_done_q <= 1'b0;
      a_prp_done_q <= 1'b0;
      a_parts_q    <= '0;
      a_inject_q   <= '0;
    end else if (accept) begin
      a_valid_q <= 1'b1;
      a_hdr_done_q <= 1'b0;
      a_prp_done_q <= (sqe_kind != CMD_READ) && (sqe_kind != CMD_WRITE);
      // a copy reads its source list and then its destination list
      if ((sqe_kind == CMD_FAIL) || (sqe_nlb == '0)) begin
        a_parts_q <= '0;
      end else begin
        a_parts_q <= {
          (sqe_copy && (sqe_nlb >= ENTRY_W'(32))),
          (sqe_copy != (sqe_nlb >= ENTRY_W'(32))),
          (!sqe_copy && (sqe_nlb < ENTRY_W'(32)))
        };
      end
      if ((sqe_kind == CMD_FAIL) || (sqe_nlb != '0)) begin
        a_inject_q <= '0;
      end else begin
        a_inject_q <= sqe_copy ? 2'd2 : 2'd1;
      end
    end else begin
      if (vector_recover_cmd_valid && recover_vector_cmd_ready) begin
        a_hdr_done_q <= 1'b1;
      end
      if (vector_dma_prp_valid && dma_vector_prp_ready) begin
        a_prp_done_q <= 1'b1;
      end
      if (list_req_valid && list_req_ready) begin
        a_parts_q <= a_parts_q - 1'b1;
      end
      if (inject_taken) begin
        a_inject_q <= a_inject_q - 1'b1;
      end
      if (cmd_valid && cmd_ready) begin
        a_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      a_tag_q    <= free_tag_q;
      a_sqid_q   <= sqe_q.sqid;
      a_cid_q    <= sqe_cid;
      a_opcode_q <= sqe_opcode;
      a_kind_q   <= sqe_kind;
      a_status_q <= sqe_status;
      a_last_q   <= sqe_nlb;
      a_prp1_q   <= sqe_q.sqe[32*6+63 -: 64];
      a_prp2_q   <= sqe_q.sqe[32*8+63 -: 64];
      a_list_q   <= sqe_list;
      a_dest_list_q <= sqe_dest_list;
      a_copy_q   <= sqe_copy;
      a_first_bytes_q  <= (sqe_nlb >= ENTRY_W'(32)) ? 9'd256 : 9'(sqe_list_bytes);
      a_second_bytes_q <= 9'(sqe_list_bytes - LIST_BYTES_W'(256));
    end
  end

  assign vector_recover_cmd_valid      = a_valid_q && !a_hdr_done_q;
  assign vector_recover_cmd.tag        = a_tag_q;
  assign vector_recover_cmd.sqid       = a_sqid_q;
  assign vector_recover_cmd.cid        = a_cid_q;
  assign vector_recover_cmd.opcode     = a_opcode_q;
  assign vector_recover_cmd.last_entry = a_last_q;
  assign vector_recover_cmd.copy       = (a_kind_q == CMD_COPY);

  assign vector_dma_prp_valid          = a_valid_q && !a_prp_done_q;
  assign vector_dma_prp.tag            = a_tag_q;
  assign vector_dma_prp.prp1           = a_prp1_q;
  assign vector_dma_prp.prp2           = a_prp2_q;
  assign vector_dma_prp.last_entry     = a_last_q;

  // the command enters admission once its header and PRPs are handed off
  assign cmd_valid                     = a_done;
  assign cmd_tag                       = a_tag_q;
  assign cmd_kind                      = a_kind_q;
  assign cmd_last                      = a_last_q;
  assign cmd_status                    = a_status_q;

  // LIST READ REQUESTS
  // A list never crosses a 4 KiB page, so the second read's address only
  // steps bits [11:8].
  // Parts count down: an odd count is the second piece of a long list, and
  // the last one or two belong to a copy's destination list.
  logic             second_part;
  logic             dest_part;
  logic      [63:0] part_list;
  list_ctx_t        req_ctx;

  assign second_part = a_parts_q[0] && (a_last_q >= ENTRY_W'(32));
  assign dest_part   = a_copy_q && ((a_last_q >= ENTRY_W'(32)) ? (a_parts_q <= 3'd2) : (a_parts_q == 3'd1));
  assign part_list = dest_part ? a_dest_list_q : a_list_q;

  always_comb begin
    req_ctx      = '0;
    req_ctx.part = second_part;
    req_ctx.lane = part_list[3];
    req_ctx.dest = dest_part;
    req_ctx.last = a_last_q;
    req_ctx.tag  = a_tag_q;
    list_req     = '0;
    list_req.ctx = 16'(req_ctx);
    if (second_part) begin
      list_req.addr   = {part_list[63:12], part_list[11:8] + 4'd1, part_list[7:0]};
      list_req.nbytes = a_second_bytes_q;
    end else begin
      list_req.addr   = part_list;
      list_req.nbytes = a_first_bytes_q;
    end
  end

  assign list_req_valid = a_valid_q && (a_parts_q != '0);

  sm_fifo #(
      .WIDTH($bits(sm_host_rd_req_t)),
      .DEPTH(2)
  ) u_list_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_req_valid),
      .in_ready (list_req_ready),
      .in_data  (list_req),
      .out_valid(vector_dma_rd_valid),
      .out_ready(dma_vector_rd_ready),
      .out_data (vector_dma_rd),
      .count    (list_req_count)
  );

  // LIST RESPONSES
  // A single LBA from the SQE enters the same path as a one-entry list, ahead
  // of any host response that arrives in the same cycle.
  logic                              l1_valid_q;
  logic            [HOST_DATA_W-1:0] l1_data_q;
  logic            [            1:0] l1_lanes_q;  // lanes holding entries of the list
  logic            [    ENTRY_W-1:0] l1_entry_q;  // entry in lane 0, wraps below entry 0
  logic            [      TAG_W-1:0] l1_tag_q;
  logic                              l1_final_q;
  logic                              l1_error_q;
  logic                              l1_single_q;  // LBA from the SQE, outside any list in progress
  logic                              l1_dest_q;  // copy destination list
  logic                              l1_closes_q;  // the command's last list
  logic                              l1_part_q;  // second 256-byte piece of a list
  logic                              l1_end_q;  // last beat of its read
  logic            [     BEAT_W-1:0] beat_q;
  list_ctx_t                         rsp_ctx;
  logic            [    ENTRY_W+1:0] rsp_entry0;
  logic                              rsp_take;
  logic                              rsp_valid;
  logic                              rsp_ready;
  sm_host_rd_rsp_t                   rsp;

  // Beats enter through a register slice, so the port's valid and data reach
  // no enable and its ready is a flop.
  sm_skid #(
      .WIDTH($bits(sm_host_rd_rsp_t))
  ) u_rsp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_vector_rsp_valid),
      .in_ready (vector_dma_rsp_ready),
      .in_data  (dma_vector_rsp),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp)
  );

  // The list store gathers the entries of one read at a time, so a single
  // LBA waits for the end of a read that is partly delivered.
  assign inject_taken = a_valid_q && (a_inject_q != '0) && list_wr_room && (beat_q == '0);
  assign rsp_ready = !inject_taken && list_wr_room;
  assign rsp_take = rsp_valid && rsp_ready;
  assign rsp_ctx = list_ctx_t'(rsp.ctx[$bits(list_ctx_t)-1:0]);
  assign rsp_entry0 = (ENTRY_W + 2)'({rsp_ctx.part, 5'b00000}) + (ENTRY_W + 2)'({beat_q, 1'b0})
                    - (ENTRY_W + 2)'(rsp_ctx.lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
      beat_q     <= '0;
    end else begin
      l1_valid_q <= inject_taken || rsp_take;
      if (rsp_take) begin
        beat_q <= rsp.last ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject_taken) begin
      l1_data_q <= {64'd0, (a_inject_q == 2'd1) && a_copy_q ? a_dest_list_q : a_list_q};
      l1_dest_q <= (a_inject_q == 2'd1) && a_copy_q;
      l1_closes_q <= (a_inject_q == 2'd1);
      l1_lanes_q <= 2'b01;
      l1_entry_q <= '0;
      l1_tag_q <= a_tag_q;
      l1_final_q <= 1'b1;
      l1_error_q <= 1'b0;
      l1_single_q <= 1'b1;
      l1_part_q <= 1'b0;
      l1_end_q <= 1'b1;
    end else if (rsp_take) begin
      l1_single_q <= 1'b0;
      l1_data_q <= rsp.data;
      l1_lanes_q[0] <= !rsp_entry0[ENTRY_W+1] && (rsp_entry0[ENTRY_W:0] <= (ENTRY_W + 1)'(rsp_ctx.last));
      l1_lanes_q[1] <= (rsp_entry0[ENTRY_W:0] + 1'b1) <= (ENTRY_W + 1)'(rsp_ctx.last);
      l1_entry_q <= rsp_entry0[ENTRY_W-1:0];
      l1_tag_q <= rsp_ctx.tag;
      l1_final_q <= rsp.last && (rsp_ctx.part || (rsp_ctx.last < ENTRY_W'(32)));
      l1_error_q <= rsp.error;
      l1_dest_q <= rsp_ctx.dest;
      l1_closes_q <= rsp_ctx.dest || !copy_q[rsp_ctx.tag];
      l1_part_q <= rsp_ctx.part;
      l1_end_q <= rsp.last;
    end
  end

  // LIST DECODE AND STORE
  logic [            1:0][       63:0] lane_lba;
  logic [            1:0]              lane_bad;
  logic [            1:0][ENTRY_W-1:0] lane_entry;
  logic [            1:0]              lane_joins;  // continues the previous entry's run
  logic                                prev_valid_q;
  logic [ LBA_WORD_W-1:0]              prev_word_q;
  logic [MAX_ENTRIES-1:0]              run_acc_q;
  logic [MAX_ENTRIES-1:0]              run_bits;
  logic                                error_acc_q;

  function automatic logic lba_bad(input logic [63:LBA_W] upper, input logic [CH_W-1:0] group,
                                   input logic [LUN_W-1:0] pu, input logic [SECTOR_W-1:0] sector);
    return (upper != '0)
        || (32'(group) >= NUM_CHANNELS)
        || (32'(pu) >= DIES_PER_CHANNEL)
        || (32'(sector) >= SECTORS_PER_CHUNK);
  endfunction

  // same chunk and the next sector, both in range
  function automatic logic lba_follows(input logic [LBA_WORD_W-1:0] prev,
                                       input logic [LBA_WORD_W-1:0] next);
    return !prev[LBA_W] && !next[LBA_W]
        && (prev[LBA_W-1:SECTOR_W] == next[LBA_W-1:SECTOR_W])
        && ((prev[SECTOR_W-1:0] + 1'b1) == next[SECTOR_W-1:0]);
  endfunction

  logic [1:0][LBA_WORD_W-1:0] lane_word;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_lba[lane] = l1_data_q[64*lane+:64];
      lane_bad[lane] = lba_bad(
        lane_lba[lane][63:LBA_W],
        lane_lba[lane][LBA_W-1-:CH_W],
        lane_lba[lane][SECTOR_W+CHUNK_W+:LUN_W],
        lane_lba[lane][SECTOR_W-1:0]
      );
      lane_word[lane] = {lane_bad[lane], lane_lba[lane][LBA_W-1:0]};
      lane_entry[lane] = l1_entry_q + ENTRY_W'(lane);
    end
    lane_joins[0] = prev_valid_q && lba_follows(prev_word_q, lane_word[0]);
    lane_joins[1] = l1_lanes_q[0] ? lba_follows(lane_word[0], lane_word[1]) :
        (prev_valid_q && lba_follows(prev_word_q, lane_word[1]));
    run_bits = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (l1_lanes_q[lane] && lane_joins[lane]) begin
        run_bits[lane_entry[lane]] = 1'b1;
      end
    end
  end

  // The two reads of a long list meet at entries 31 and 32, which the beat
  // at the seam carries in both. Each read stores only the entries of its
  // own half, so no list word is written by both.
  logic [1:0] lane_owned;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_owned[lane] = l1_lanes_q[lane] && (lane_entry[lane][ENTRY_W-1] == l1_part_q);
    end
  end

  assign list_wr_valid = l1_valid_q;
  assign list_wr_addr = {l1_dest_q, l1_tag_q, lane_entry[0]};
  assign list_wr_lanes = lane_owned;
  assign list_wr_words = lane_word;
  assign list_wr_end = l1_end_q;
  assign list_wr_take = inject_taken || rsp_take;

  assign run_wr_en = l1_valid_q && l1_final_q;
  assign run_wr_addr = {l1_dest_q, l1_tag_q};
  assign run_wr_data = l1_single_q ? '0 : (run_acc_q | run_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      run_acc_q    <= '0;
      error_acc_q  <= 1'b0;
    end else if (l1_valid_q && !l1_single_q) begin
      if (l1_final_q) begin
        prev_valid_q <= 1'b0;
        run_acc_q    <= '0;
        error_acc_q  <= 1'b0;
      end else begin
        prev_valid_q <= prev_valid_q || (|l1_lanes_q);
        run_acc_q    <= run_acc_q | run_bits;
        error_acc_q  <= error_acc_q || l1_error_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_q && !l1_single_q && (|l1_lanes_q)) begin
      prev_word_q <= l1_lanes_q[1] ? lane_word[1] : lane_word[0];
    end
  end

  // TAG FLAGS
  // Admission keeps the flags of its queue heads in registers, so it takes
  // the flags' next values. A tag taken in this cycle is in no admission
  // queue, so its clearing is left out of them to keep the SQE handshake off
  // admission's paths.
  logic          [NUM_TAGS-1:0]            list_ready_q;
  logic          [NUM_TAGS-1:0]            list_error_q;
  logic          [NUM_TAGS-1:0]            aborted_q;
  logic          [NUM_TAGS-1:0]            requested_q;
  logic          [NUM_TAGS-1:0]            admitted_q;
  logic          [NUM_TAGS-1:0][QID_W-1:0] sqid_q;
  logic          [NUM_TAGS-1:0][     15:0] cid_q;
  logic                                    abort_q;
  logic          [   QID_W-1:0]            abort_sqid_q;
  logic                                    abort_done_q;

  // ABORT BY COMMAND IDENTIFIER
  // The request is compared with every tag in one cycle and marks the
  // matches in the next. Admission reads the marks a cycle after that, so a
  // tag it takes in the marking cycle goes on unaborted. The answer is
  // therefore formed one cycle later still, from the marked tags that were
  // not admitted by then.
  logic                                    cmd_abort_busy_q;
  logic                                    cmd_abort_match_valid_q;
  logic                                    cmd_abort_mark_valid_q;
  logic                                    cmd_abort_answer_valid_q;
  sm_abort_req_t                           cmd_abort_q;
  logic          [NUM_TAGS-1:0]            cmd_abort_match_q;
  logic          [NUM_TAGS-1:0]            cmd_abort_marked_q;
  logic          [NUM_TAGS-1:0]            cmd_abort_mark;
  logic                                    cmd_abort_done_q;
  logic                                    cmd_abort_found_q;

  assign vector_admin_abort_ready = !cmd_abort_busy_q;
  assign cmd_abort_mark = cmd_abort_mark_valid_q ? (cmd_abort_match_q & busy_q & ~admitted_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_abort_busy_q         <= 1'b0;
      cmd_abort_match_valid_q  <= 1'b0;
      cmd_abort_mark_valid_q   <= 1'b0;
      cmd_abort_answer_valid_q <= 1'b0;
      cmd_abort_done_q         <= 1'b0;
      cmd_abort_found_q        <= 1'b0;
    end else begin
      if (admin_vector_abort_valid && vector_admin_abort_ready) begin
        cmd_abort_busy_q <= 1'b1;
      end else if (cmd_abort_done_q) begin
        cmd_abort_busy_q <= 1'b0;
      end
      cmd_abort_match_valid_q  <= admin_vector_abort_valid && vector_admin_abort_ready;
      cmd_abort_mark_valid_q   <= cmd_abort_match_valid_q;
      cmd_abort_answer_valid_q <= cmd_abort_mark_valid_q;
      cmd_abort_done_q         <= cmd_abort_answer_valid_q;
      if (cmd_abort_answer_valid_q) begin
        cmd_abort_found_q <= |(cmd_abort_marked_q & ~admitted_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vector_admin_abort_ready) begin
      cmd_abort_q <= admin_vector_abort;
    end
    if (cmd_abort_match_valid_q) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        cmd_abort_match_q[t] <= busy_q[t] && (sqid_q[t] == cmd_abort_q.sqid)
                             && (cid_q[t] == cmd_abort_q.cid);
      end
    end
    if (cmd_abort_mark_valid_q) begin
      cmd_abort_marked_q <= cmd_abort_mark;
    end
  end

  assign vector_admin_abort_done_valid = cmd_abort_done_q;
  assign vector_admin_abort_found      = cmd_abort_found_q;

  // SQ DELETION
  // An SQE still in the intake register holds no tag, so a deletion of its
  // queue is kept with it and marks its tag when the SQE is taken.
  logic sqe_aborted_q;
  logic sqe_abort;

  assign sqe_abort = sqe_aborted_q || (abort_q && (sqe_q.sqid == abort_sqid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_aborted_q <= 1'b0;
    end else begin
      sqe_aborted_q <= sqe_valid_q && !accept && sqe_abort;
    end
  end

  always_comb begin
    list_ready_next = list_ready_q;
    list_error_next = list_error_q;
    aborted_next    = aborted_q | cmd_abort_mark;
    requested_next  = requested_q | cmd_abort_mark;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (abort_q && busy_q[t] && !admitted_q[t] && (sqid_q[t] == abort_sqid_q)) begin
        aborted_next[t] = 1'b1;
      end
    end
    // A copy's source list only records its error. The destination list
    // that follows it makes the tag ready.
    if (l1_valid_q && l1_final_q) begin
      list_ready_next[l1_tag_q] = l1_closes_q;
      list_error_next[l1_tag_q] = list_error_q[l1_tag_q] || (!l1_single_q && (error_acc_q || l1_error_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_ready_q <= '0;
      list_error_q <= '0;
      aborted_q    <= '0;
      requested_q  <= '0;
      admitted_q   <= '0;
      abort_q      <= 1'b0;
      abort_sqid_q <= '0;
      abort_done_q <= 1'b0;
    end else begin
      list_ready_q <= list_ready_next;
      list_error_q <= list_error_next;
      aborted_q    <= aborted_next;
      requested_q  <= requested_next;
      abort_q      <= queue_vector_abort_sq_valid;
      abort_done_q <= abort_q;
      abort_sqid_q <= queue_vector_abort_sq;
      if (admitted_valid) begin
        admitted_q[admitted_tag] <= 1'b1;
      end
      if (accept) begin
        list_ready_q[free_tag_q] <= 1'b0;
        list_error_q[free_tag_q] <= 1'b0;
        aborted_q[free_tag_q]    <= sqe_abort;
        requested_q[free_tag_q]  <= 1'b0;
        admitted_q[free_tag_q]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sqid_q[free_tag_q] <= sqe_q.sqid;
      cid_q[free_tag_q]  <= sqe_cid;
      copy_q[free_tag_q] <= sqe_copy;
    end
  end

  assign vector_queue_abort_sq_done = abort_done_q;

endmodule
