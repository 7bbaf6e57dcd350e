// Proof harness of the failure marks of one die queue, as they meet the head.
module sm_sched_die_formal
  import sm_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input logic                        cancel,
    input logic           [       3:0] read_guard,
    input logic                        enq_valid,
    input logic                        enq_retry,
    input sm_op_t                      enq_op,
    input logic                        enq_fill_done,
    input logic                        enq_fill_failed,
    input logic                        enq_fill_copy,
    input logic                        read_free_valid,
    input logic                        read_free_bucket,
    input logic                        fill_valid,
    input logic           [  OP_W-1:0] fill_id,
    input logic                        fill_failed,
    input logic                        fill_copy,
    input logic                        done_valid,
    input logic           [  OP_W-1:0] done_id,
    input logic                        done_failed,
    input logic                        mark_free_valid,
    input logic           [CHUNK_W-1:0] mark_free_chunk,
    input logic                        hold,
    input logic           [       1:0] refill_issue,
    input logic           [       1:0] drop_issue,
    input sm_op_t                      refill_op,
    input logic           [  OP_W-1:0] refill_next,
    input logic                        refill_fill_done,
    input logic                        refill_fill_failed,
    input logic                        refill_fill_copy,
    input logic                        block,
    input logic                        take
);

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // UNIT
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   next_wr_valid;
  logic [       OP_W-1:0] next_wr_addr;
  logic [       OP_W-1:0] next_wr_data;
  logic                   bucket;
  logic [            1:0] refill_req;
  logic [1:0][  OP_W-1:0] refill_addr;
  logic [            1:0] drop_req;
  sm_drop_cause_e         drop_cause;
  sm_op_t [          1:0] pf_op;
  logic                   read_pending;
  logic                   offer_valid;
  sm_op_t                 offer_op;
  sm_op_pair_t            offer_pair;
  sm_op_t                 offer_partner;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic read_kind(input sm_op_kind_e kind);
    return kind inside {OPK_READ, OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD};
  endfunction

  // HEAD SERVICE
  // One refill or drop a cycle, each only when asked for, and a refill
  // answers in the next cycle with an op of its own queue's kind. Only a
  // read is retried. The channel takes only an offered op, the two ops of
  // a pair have their own ids, and each op on the die reports once.
  logic refill_done;
  logic refill_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_done  <= 1'b0;
      refill_queue <= 1'b0;
    end else begin
      refill_done  <= refill_issue != '0;
      refill_queue <= refill_issue[1];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ($countones({refill_issue, drop_issue}) <= 1);
      for (int q = 0; q < 2; q++) begin
        if (refill_issue[q]) begin
          assume (refill_req[q]);
        end
        if (drop_issue[q]) begin
          assume (drop_req[q] && !refill_req[q]);
        end
      end
      if (take) begin
        assume (offer_valid);
      end
      if (refill_done) begin
        assume (read_kind(refill_op.kind) == !refill_queue);
      end
      if (enq_valid && enq_retry) begin
        assume (enq_op.kind == OPK_READ);
      end
      if (take && offer_pair.valid) begin
        assume (offer_pair.id != offer_op.id);
      end
      for (int i = 0; i < 2; i++) begin
        if (u_dut.prog_valid_q[i] && u_dut.prog_done_q[i]) begin
          assume (!(done_valid && (done_id == u_dut.prog_id_q[i])));
        end
      end
    end
  end

  sm_sched_die u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cancel            (cancel),
      .read_guard        (read_guard),
      .enq_valid         (enq_valid),
      .enq_retry         (enq_retry),
      .enq_op            (enq_op),
      .enq_fill_done     (enq_fill_done),
      .enq_fill_failed   (enq_fill_failed),
      .enq_fill_copy     (enq_fill_copy),
      .next_wr_valid     (next_wr_valid),
      .next_wr_addr      (next_wr_addr),
      .next_wr_data      (next_wr_data),
      .bucket            (bucket),
      .read_free_valid   (read_free_valid),
      .read_free_bucket  (read_free_bucket),
      .fill_valid        (fill_valid),
      .fill_id           (fill_id),
      .fill_failed       (fill_failed),
      .fill_copy         (fill_copy),
      .done_valid        (done_valid),
      .done_id           (done_id),
      .done_failed       (done_failed),
      .mark_free_valid   (mark_free_valid),
      .mark_free_chunk   (mark_free_chunk),
      .hold              (hold),
      .refill_req        (refill_req),
      .refill_addr       (refill_addr),
      .drop_req          (drop_req),
      .drop_cause        (drop_cause),
      .pf_op             (pf_op),
      .refill_issue      (refill_issue),
      .drop_issue        (drop_issue),
      .refill_done       (refill_done),
      .refill_queue      (refill_queue),
      .refill_op         (refill_op),
      .refill_next       (refill_next),
      .refill_fill_done  (refill_fill_done),
      .refill_fill_failed(refill_fill_failed),
      .refill_fill_copy  (refill_fill_copy),
      .read_pending      (read_pending),
      .block             (block),
      .offer_valid       (offer_valid),
      .offer_op          (offer_op),
      .offer_pair        (offer_pair),
      .offer_partner     (offer_partner),
      .take              (take)
  );

  // PROPERTIES
  // A program that starts on the die lies at or below every mark of its
  // chunk, its partner has no mark, and an erase that starts has no
  // program failure marked on its chunk. A mark being set in the same
  // cycle counts as well.
  function automatic logic marked_below(input logic [CHUNK_W-1:0] chunk, input logic [PAGE_W-1:0] page);
    logic below;
    below = u_dut.mark_set && (u_dut.mark_set_chunk == chunk) && (u_dut.mark_set_page < page);
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      if (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == chunk)
          && (u_dut.mark_q[m].page < page)) begin
        below = 1'b1;
      end
    end
    return below;
  endfunction

  function automatic logic marked_failed(input logic [CHUNK_W-1:0] chunk);
    logic failed;
    failed = u_dut.mark_set && (u_dut.mark_set_chunk == chunk)
             && (u_dut.mark_set_cause == DROP_PROGRAM_FAIL);
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      if (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == chunk)
          && (u_dut.mark_q[m].cause == DROP_PROGRAM_FAIL)) begin
        failed = 1'b1;
      end
    end
    return failed;
  endfunction

  function automatic logic held_below(input logic [CHUNK_W-1:0] chunk, input logic [PAGE_W-1:0] page);
    logic below;
    below = 1'b0;
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      if (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == chunk) && (u_dut.mark_q[m].page < page)) begin
        below = 1'b1;
      end
    end
    return below;
  endfunction

  function automatic logic held_any(input logic [CHUNK_W-1:0] chunk);
    logic any;
    any = 1'b0;
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      if (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == chunk)) begin
        any = 1'b1;
      end
    end
    return any;
  endfunction

  function automatic logic held_failed(input logic [CHUNK_W-1:0] chunk);
    logic failed;
    failed = 1'b0;
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      if (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == chunk)
          && (u_dut.mark_q[m].cause == DROP_PROGRAM_FAIL)) begin
        failed = 1'b1;
      end
    end
    return failed;
  endfunction

  // HELPERS
  // The head and pair checks, registered a cycle earlier, still hold.
  /* verilator lint_off UNUSEDSIGNAL */
  sm_op_t head;
  sm_op_t second;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head   = u_dut.pf_op_q[1];
  assign second = u_dut.pf2_op_q;

  always_comb begin
    if (rst_n) begin
      assert (u_dut.pf_pending_q == (refill_done ? (refill_queue ? 2'b10 : 2'b01) : 2'b00));
      if (u_dut.pf_valid_q[0]) begin
        assert (read_kind(u_dut.pf_op_q[0].kind));
      end
      if (u_dut.pf_valid_q[1]) begin
        assert (!read_kind(head.kind));
      end
      if (u_dut.pf2_valid_q) begin
        assert (!read_kind(second.kind));
      end
      if (u_dut.program_ok_q) begin
        assert (u_dut.head_program && !held_below(head.chunk, head.page));
      end
      if (u_dut.erase_ok_q) begin
        assert (u_dut.head_erase && !held_failed(head.chunk));
      end
      if (u_dut.pair_match_q) begin
        assert (u_dut.pf_valid_q[1] && u_dut.pf2_valid_q && !held_any(second.chunk));
        assert ((second.kind == head.kind) && (second.kind inside {OPK_PROGRAM, OPK_ERASE}));
        if (second.kind == OPK_ERASE) begin
          assert (!held_any(head.chunk));
        end
      end
    end
  end

  logic start;

  assign start = take && offer_valid;

  always_comb begin
    if (rst_n && start) begin
      if (offer_op.kind == OPK_PROGRAM) begin
        assert (!marked_below(offer_op.chunk, offer_op.page));
        if (offer_pair.valid) begin
          assert (!marked_below(offer_partner.chunk, offer_partner.page));
        end
      end
      if (offer_op.kind == OPK_ERASE) begin
        assert (!marked_failed(offer_op.chunk));
        if (offer_pair.valid) begin
          assert (!marked_failed(offer_partner.chunk));
        end
      end
    end
  end

  // MARK UPDATES
  // A mark leaves its slot only when its chunk drains, an erase of its
  // chunk starts, a program of its chunk at or below it reaches the head,
  // or a new chunk's mark replaces it in turn. A mark of the same chunk
  // only moves down.
  typedef struct packed {
    logic               valid;
    logic [CHUNK_W-1:0] chunk;
    logic [PAGE_W-1:0]  page;
    sm_drop_cause_e     cause;
  } mark_t;

  mark_t  [WINDOWS_PER_PU-1:0] past_mark_q;
  logic   [WINDOWS_PER_PU-1:0] past_freed_q;
  logic   [WINDOWS_PER_PU-1:0] past_replaced_q;
  logic                        past_valid_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    for (int m = 0; m < WINDOWS_PER_PU; m++) begin
      past_mark_q[m] <= u_dut.mark_q[m];
      past_freed_q[m] <= (mark_free_valid && (mark_free_chunk == u_dut.mark_q[m].chunk))
          || (start && (offer_op.kind == OPK_ERASE)
              && ((offer_op.chunk == u_dut.mark_q[m].chunk)
                  || (offer_pair.valid && (offer_partner.chunk == u_dut.mark_q[m].chunk))))
          || (u_dut.head_program && (head.chunk == u_dut.mark_q[m].chunk)
              && (head.page <= u_dut.mark_q[m].page));
      past_replaced_q[m] <= u_dut.mark_set && !u_dut.mark_found && (u_dut.mark_next_q == $clog2(WINDOWS_PER_PU)'(m));
    end
  end

  always_comb begin
    if (rst_n && past_valid_q) begin
      for (int m = 0; m < WINDOWS_PER_PU; m++) begin
        if (past_mark_q[m].valid && !past_freed_q[m] && !past_replaced_q[m]) begin
          assert (u_dut.mark_q[m].valid && (u_dut.mark_q[m].chunk == past_mark_q[m].chunk)
                  && (u_dut.mark_q[m].page <= past_mark_q[m].page));
        end
      end
    end
  end

  // COVERS
  // A program failure marks its chunk, a later program of it is dropped,
  // and an erase of a chunk with a transfer error mark starts.
  always_comb begin
    if (rst_n) begin
      cover (u_dut.prog_failed_q != '0);
      cover (drop_issue[1] && u_dut.beyond_q && (drop_cause == DROP_PROGRAM_FAIL));
      cover (start && (offer_op.kind == OPK_PROGRAM) && offer_pair.valid);
      cover (start && (offer_op.kind == OPK_ERASE) && held_any(offer_op.chunk));
    end
  end

endmodule
