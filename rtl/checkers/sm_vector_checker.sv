// Assertions on sm_vector's handshakes, tag life and dispatch order.
module sm_vector_checker
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic vector_regs_idle,

    input logic                         queue_vector_cmd_valid,
    input sm_sqe_t                      queue_vector_cmd,
    input logic                         vector_queue_cmd_ready,
    input logic                         queue_vector_tag_free_valid,
    input logic            [ TAG_W-1:0] queue_vector_tag_free,
    input logic                         vector_recover_cmd_valid,
    input sm_cmd_hdr_t                  vector_recover_cmd,
    input logic                         recover_vector_cmd_ready,
    input logic                         vector_recover_err_valid,
    input sm_entry_err_t                vector_recover_err,
    input logic                         recover_vector_err_ready,
    input logic                         vector_dma_rd_valid,
    input sm_host_rd_req_t              vector_dma_rd,
    input logic                         dma_vector_rd_ready,
    input logic                         dma_vector_rsp_valid,
    input sm_host_rd_rsp_t              dma_vector_rsp,
    input logic                         vector_dma_rsp_ready,
    input logic                         vector_dma_prp_valid,
    input sm_prp_req_t                  vector_dma_prp,
    input logic                         dma_vector_prp_ready,
    input logic                         vector_dma_fill_valid,
    input sm_fill_req_t                 vector_dma_fill,
    input logic                         dma_vector_fill_ready,
    input logic                         vector_dma_bufrd_valid,
    input sm_bufrd_req_t                vector_dma_bufrd,
    input logic                         dma_vector_bufrd_ready,
    input logic                         vector_chunk_chk_valid,
    input sm_check_req_t                vector_chunk_chk,
    input logic                         chunk_vector_chk_ready,
    input logic                         vector_wbuf_lookup_valid,
    input sm_lookup_req_t               vector_wbuf_lookup,
    input logic                         wbuf_vector_lookup_ready,
    input logic                         wbuf_vector_slot_valid,
    input logic            [SLOT_W-1:0] wbuf_vector_slot,
    input logic                         vector_wbuf_slot_ready,
    input logic                         vector_wbuf_reserve_valid,
    input sm_reserve_t                  vector_wbuf_reserve,
    input logic                         wbuf_vector_reserve_ready,
    input logic                         sched_vector_opid_valid,
    input logic            [  OP_W-1:0] sched_vector_opid,
    input logic                         vector_sched_opid_ready,
    input logic                         vector_sched_op_valid,
    input sm_op_t                       vector_sched_op,
    input logic                         sched_vector_op_ready,
    input logic                         admin_vector_abort_valid,
    input logic                         vector_admin_abort_ready,
    input logic                         vector_admin_abort_done_valid,
    input logic                         vector_admin_abort_found,

    // internal
    input logic [  NUM_TAGS-1:0] tag_busy,
    input logic [      OP_W+2:0] credit_sum,
    input logic                  answer_push,
    input logic                  answer_expected,
    input logic                  answer_room,
    input logic                  hit_push,
    input logic                  hit_room,
    input logic                  lookup_push,
    input logic                  lookup_room,
    input logic                  fill_push,
    input logic                  fill_room,
    input logic                  entries_empty,
    input logic                  read_head_valid,
    input logic                  read_second_valid,
    input logic                  read_queued,
    input logic                  write_head_valid,
    input logic                  write_second_valid,
    input logic                  write_queued,
    input logic [    SLOT_W+1:0] slots_promised,
    input logic [FILL_CNT_W-1:0] fill_promised,
    input logic                  taken_valid,
    input logic [     TAG_W-1:0] taken_tag,
    input logic [  STATUS_W-1:0] taken_status,
    input logic                  taken_reserved,
    input logic [  NUM_TAGS-1:0] tag_requested,
    input logic                  id_held,
    input logic                  id_wanted,
    input logic                  slot_valid,
    input logic [    SLOT_W-1:0] slot,
    input logic                  slot_take
);

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_sqe_t)),
      .NAME ("queue_vector_cmd")
  ) u_cmd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(queue_vector_cmd_valid),
      .ready(vector_queue_cmd_ready),
      .payload(queue_vector_cmd)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_cmd_hdr_t)),
      .NAME ("vector_recover_cmd")
  ) u_hdr_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_recover_cmd_valid),
      .ready(recover_vector_cmd_ready),
      .payload(vector_recover_cmd)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_entry_err_t)),
      .NAME ("vector_recover_err")
  ) u_err_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_recover_err_valid),
      .ready(recover_vector_err_ready),
      .payload(vector_recover_err)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_req_t)),
      .NAME ("vector_dma_rd")
  ) u_rd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_dma_rd_valid),
      .ready(dma_vector_rd_ready),
      .payload(vector_dma_rd)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_rsp_t)),
      .NAME ("dma_vector_rsp")
  ) u_rsp_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_vector_rsp_valid),
      .ready(vector_dma_rsp_ready),
      .payload(dma_vector_rsp)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_prp_req_t)),
      .NAME ("vector_dma_prp")
  ) u_prp_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_dma_prp_valid),
      .ready(dma_vector_prp_ready),
      .payload(vector_dma_prp)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_fill_req_t)),
      .NAME ("vector_dma_fill")
  ) u_fill_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_dma_fill_valid),
      .ready(dma_vector_fill_ready),
      .payload(vector_dma_fill)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_bufrd_req_t)),
      .NAME ("vector_dma_bufrd")
  ) u_bufrd_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_dma_bufrd_valid),
      .ready(dma_vector_bufrd_ready),
      .payload(vector_dma_bufrd)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_check_req_t)),
      .NAME ("vector_chunk_chk")
  ) u_chk_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_chunk_chk_valid),
      .ready(chunk_vector_chk_ready),
      .payload(vector_chunk_chk)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_lookup_req_t)),
      .NAME ("vector_wbuf_lookup")
  ) u_lookup_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_wbuf_lookup_valid),
      .ready(wbuf_vector_lookup_ready),
      .payload(vector_wbuf_lookup)
  );
  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("wbuf_vector_slot")
  ) u_slot_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wbuf_vector_slot_valid),
      .ready(vector_wbuf_slot_ready),
      .payload(wbuf_vector_slot)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_reserve_t)),
      .NAME ("vector_wbuf_reserve")
  ) u_reserve_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_wbuf_reserve_valid),
      .ready(wbuf_vector_reserve_ready),
      .payload(vector_wbuf_reserve)
  );
  sm_hs_checker #(
      .WIDTH(OP_W),
      .NAME ("sched_vector_opid")
  ) u_opid_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sched_vector_opid_valid),
      .ready(vector_sched_opid_ready),
      .payload(sched_vector_opid)
  );
  sm_hs_checker #(
      .WIDTH($bits(sm_op_t)),
      .NAME ("vector_sched_op")
  ) u_op_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vector_sched_op_valid),
      .ready(sched_vector_op_ready),
      .payload(vector_sched_op)
  );

  // slot queue inside dispatch
  sm_hs_checker #(
      .WIDTH(SLOT_W),
      .NAME ("slot queue")
  ) u_slot_queue_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(slot_valid),
      .ready(slot_take),
      .payload(slot)
  );

  // An op id is taken only for an op that dispatch is forming and holds no
  // id for, and it is held only while that op still wants it, so none is
  // held while sm_vector is idle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_vector_opid_valid && vector_sched_opid_ready |-> id_wanted && !id_held)
  else $error("op id %0d taken and not wanted", sched_vector_opid);

  assert property (@(posedge clk) disable iff (!rst_n) id_held |-> id_wanted)
  else $error("op id held with no op wanting it");

  assert property (@(posedge clk) disable iff (!rst_n) vector_regs_idle |-> !id_held)
  else $error("op id held while idle");

  // TAG LIFE
  // Every message of a tag follows its header, and host transfers follow its PRPs.
  logic [NUM_TAGS-1:0] header_sent_q;
  logic [NUM_TAGS-1:0] prp_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_sent_q <= '0;
      prp_sent_q    <= '0;
    end else begin
      if (vector_recover_cmd_valid && recover_vector_cmd_ready) begin
        header_sent_q[vector_recover_cmd.tag] <= 1'b1;
      end
      if (vector_dma_prp_valid && dma_vector_prp_ready) begin
        prp_sent_q[vector_dma_prp.tag] <= 1'b1;
      end
      if (queue_vector_tag_free_valid) begin
        header_sent_q[queue_vector_tag_free] <= 1'b0;
        prp_sent_q[queue_vector_tag_free]    <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_vector_tag_free_valid |-> tag_busy[queue_vector_tag_free])
  else $error("tag %0d freed while not in use", queue_vector_tag_free);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_recover_cmd_valid |-> !header_sent_q[vector_recover_cmd.tag])
  else $error("second header for tag %0d", vector_recover_cmd.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_recover_err_valid |-> header_sent_q[vector_recover_err.tag])
  else $error("entry error before the header of tag %0d", vector_recover_err.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_chunk_chk_valid |-> header_sent_q[vector_chunk_chk.tag])
  else $error("check before the header of tag %0d", vector_chunk_chk.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_sched_op_valid |-> header_sent_q[vector_sched_op.tag])
  else $error("op before the header of tag %0d", vector_sched_op.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_dma_fill_valid |-> prp_sent_q[vector_dma_fill.tag])
  else $error("fill before the PRPs of tag %0d", vector_dma_fill.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_dma_bufrd_valid |-> prp_sent_q[vector_dma_bufrd.tag])
  else $error("buffer read before the PRPs of tag %0d", vector_dma_bufrd.tag);

  // A copy source read from the buffer settles its units with no status.
  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_recover_err_valid |-> (vector_recover_err.failed == (vector_recover_err.status != ST_SUCCESS)))
  else $error("entry error without a status");

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_recover_err_valid |-> ((vector_recover_err.unit_count == 4'(CW_PER_SECTOR))
                                                 || (vector_recover_err.unit_count == 4'(2 * CW_PER_SECTOR))))
  else $error("entry error settles %0d units", vector_recover_err.unit_count);

  assert property (@(posedge clk) disable iff (!rst_n) vector_regs_idle |-> entries_empty)
  else $error("idle with entries in flight");

  // CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) !credit_sum[OP_W+2])
  else $error("op credits taken that were not there");

  // ADMISSION
  // A command waits in a queue's FIFO only behind a full register, and the
  // head register is never empty for two cycles while one is waiting.
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_queued |-> read_head_valid || read_second_valid)
  else $error("read queue holds commands with empty registers");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !read_head_valid && read_second_valid |=> read_head_valid)
  else $error("read queue head stays empty");

  assert property (@(posedge clk) disable iff (!rst_n)
                   write_queued |-> write_head_valid || write_second_valid)
  else $error("write queue holds commands with empty registers");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !write_head_valid && write_second_valid |=> write_head_valid)
  else $error("write queue head stays empty");

  assert property (@(posedge clk) disable iff (!rst_n) slots_promised <= (SLOT_W + 2)'(NUM_SLOTS))
  else $error("%0d slots promised", slots_promised);

  assert property (@(posedge clk) disable iff (!rst_n) fill_promised <= FILL_CNT_W'(FILL_DEPTH))
  else $error("%0d fills promised", fill_promised);

  // ANSWER QUEUES
  // The chunk table and the buffer answer without a ready, so their queues
  // must always have room.
  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_expected && answer_room)
  else $error("check answer without a request or without room");

  assert property (@(posedge clk) disable iff (!rst_n) hit_push |-> hit_room)
  else $error("lookup answer without room");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_push |-> lookup_room)
  else $error("lookup queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_room)
  else $error("fill queue overflow");

  // OPS
  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_sched_op_valid && (vector_sched_op.kind == OPK_READ)
                   |-> (vector_sched_op.nsectors != '0)
                    && ((4'(vector_sched_op.sector) + 4'(vector_sched_op.nsectors)) <= 4'(SECTORS_PER_PAGE)))
  else $error("read op leaves its page");

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_sched_op_valid |-> (vector_sched_op.kind inside {OPK_READ, OPK_PROGRAM, OPK_ERASE}))
  else $error("vector op of kind %0d", vector_sched_op.kind);

  // Reservations come twelve to a word line, in index order, all on one op.
  logic [     3:0] reserve_next_q;
  logic [OP_W-1:0] reserve_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_next_q <= '0;
      reserve_op_q   <= '0;
    end else if (vector_wbuf_reserve_valid && wbuf_vector_reserve_ready) begin
      reserve_next_q <= (vector_wbuf_reserve.index == 4'(SECTORS_PER_WL - 1)) ? '0
                                                                            : vector_wbuf_reserve.index + 1'b1;
      reserve_op_q <= vector_wbuf_reserve.op;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_wbuf_reserve_valid |-> (vector_wbuf_reserve.index == reserve_next_q)
                    && ((reserve_next_q == '0) || (vector_wbuf_reserve.op == reserve_op_q)))
  else
    $error(
        "reservation out of order: index %0d, expected %0d",
        vector_wbuf_reserve.index,
        reserve_next_q
    );

  // ABORT BY COMMAND IDENTIFIER
  localparam int ABORT_LIMIT = 8;  // cycles from request to answer

  logic       abort_open_q;
  logic [3:0] abort_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open_q <= 1'b0;
      abort_age_q  <= '0;
    end else if (admin_vector_abort_valid && vector_admin_abort_ready) begin
      abort_open_q <= 1'b1;
      abort_age_q  <= '0;
    end else if (vector_admin_abort_done_valid) begin
      abort_open_q <= 1'b0;
    end else if (abort_open_q) begin
      abort_age_q <= abort_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) abort_open_q |-> !vector_admin_abort_ready)
  else $error("second abort taken while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) vector_admin_abort_done_valid |-> abort_open_q)
  else $error("abort answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) abort_open_q |-> (abort_age_q < 4'(ABORT_LIMIT)))
  else $error("abort not answered within %0d cycles", ABORT_LIMIT);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_admin_abort_done_valid |-> !$isunknown(
      vector_admin_abort_found
  ))
  else $error("abort answer unknown");

  // A tag that an Abort marked leaves admission with the abort status and
  // no resources, and only such a tag carries that status.
  assert property (@(posedge clk) disable iff (!rst_n)
                   taken_valid && tag_requested[taken_tag]
                   |-> (taken_status == ST_ABORT_REQUESTED) && !taken_reserved)
  else $error("tag %0d marked by an abort admitted with status %0h", taken_tag, taken_status);

  assert property (@(posedge clk) disable iff (!rst_n)
                   taken_valid && (taken_status == ST_ABORT_REQUESTED) |-> tag_requested[taken_tag])
  else $error("tag %0d admitted as aborted without an abort", taken_tag);

endmodule

bind sm_vector sm_vector_checker u_vector_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vector_regs_idle(vector_regs_idle),
    .queue_vector_cmd_valid(queue_vector_cmd_valid),
    .queue_vector_cmd(queue_vector_cmd),
    .vector_queue_cmd_ready(vector_queue_cmd_ready),
    .queue_vector_tag_free_valid(queue_vector_tag_free_valid),
    .queue_vector_tag_free(queue_vector_tag_free),
    .vector_recover_cmd_valid(vector_recover_cmd_valid),
    .vector_recover_cmd(vector_recover_cmd),
    .recover_vector_cmd_ready(recover_vector_cmd_ready),
    .vector_recover_err_valid(vector_recover_err_valid),
    .vector_recover_err(vector_recover_err),
    .recover_vector_err_ready(recover_vector_err_ready),
    .vector_dma_rd_valid(vector_dma_rd_valid),
    .vector_dma_rd(vector_dma_rd),
    .dma_vector_rd_ready(dma_vector_rd_ready),
    .dma_vector_rsp_valid(dma_vector_rsp_valid),
    .dma_vector_rsp(dma_vector_rsp),
    .vector_dma_rsp_ready(vector_dma_rsp_ready),
    .vector_dma_prp_valid(vector_dma_prp_valid),
    .vector_dma_prp(vector_dma_prp),
    .dma_vector_prp_ready(dma_vector_prp_ready),
    .vector_dma_fill_valid(vector_dma_fill_valid),
    .vector_dma_fill(vector_dma_fill),
    .dma_vector_fill_ready(dma_vector_fill_ready),
    .vector_dma_bufrd_valid(vector_dma_bufrd_valid),
    .vector_dma_bufrd(vector_dma_bufrd),
    .dma_vector_bufrd_ready(dma_vector_bufrd_ready),
    .vector_chunk_chk_valid(vector_chunk_chk_valid),
    .vector_chunk_chk(vector_chunk_chk),
    .chunk_vector_chk_ready(chunk_vector_chk_ready),
    .vector_wbuf_lookup_valid(vector_wbuf_lookup_valid),
    .vector_wbuf_lookup(vector_wbuf_lookup),
    .wbuf_vector_lookup_ready(wbuf_vector_lookup_ready),
    .wbuf_vector_slot_valid(wbuf_vector_slot_valid),
    .wbuf_vector_slot(wbuf_vector_slot),
    .vector_wbuf_slot_ready(vector_wbuf_slot_ready),
    .vector_wbuf_reserve_valid(vector_wbuf_reserve_valid),
    .vector_wbuf_reserve(vector_wbuf_reserve),
    .wbuf_vector_reserve_ready(wbuf_vector_reserve_ready),
    .sched_vector_opid_valid(sched_vector_opid_valid),
    .sched_vector_opid(sched_vector_opid),
    .vector_sched_opid_ready(vector_sched_opid_ready),
    .vector_sched_op_valid(vector_sched_op_valid),
    .vector_sched_op(vector_sched_op),
    .sched_vector_op_ready(sched_vector_op_ready),
    .admin_vector_abort_valid(admin_vector_abort_valid),
    .vector_admin_abort_ready(vector_admin_abort_ready),
    .vector_admin_abort_done_valid(vector_admin_abort_done_valid),
    .vector_admin_abort_found(vector_admin_abort_found),
    .tag_busy(u_front.busy_q),
    .credit_sum(u_admit.credits_sum),
    .answer_push(u_dispatch.answer_valid_q),
    .answer_expected(u_dispatch.info_valid),
    .answer_room(u_dispatch.rsp_in_ready),
    .hit_push(u_dispatch.hit_valid_q),
    .hit_room(u_dispatch.hit_in_ready),
    .lookup_push(u_dispatch.lookup_push),
    .lookup_room(u_dispatch.lookup_in_ready),
    .fill_push(u_dispatch.u_fill.fill_push),
    .fill_room(u_dispatch.u_fill.fill_in_ready),
    .entries_empty((u_dispatch.entry_count == '0) && !u_dispatch.head_valid_q),
    .read_head_valid(u_admit.read_valid_q),
    .read_second_valid(u_admit.read_second_valid_q),
    .read_queued(u_admit.read_body_valid),
    .write_head_valid(u_admit.write_valid_q),
    .write_second_valid(u_admit.write_second_valid_q),
    .write_queued(u_admit.write_body_valid),
    .slots_promised(u_admit.slots_promised_q),
    .fill_promised(u_admit.fill_promised_q),
    .taken_valid(u_admit.taken_valid),
    .taken_tag(u_admit.taken_tag),
    .taken_status(u_admit.take.status),
    .taken_reserved(u_admit.take.reserved),
    .tag_requested(u_front.requested_q),
    .id_held(u_dispatch.id_valid_q),
    .id_wanted(u_dispatch.id_wanted),
    .slot_valid(u_dispatch.slot_ok),
    .slot(u_dispatch.slot),
    .slot_take(u_dispatch.take_slot)
);
