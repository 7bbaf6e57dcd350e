// Checks of the failure marks of one die: starts against marks and mark updates.
module sm_sched_die_checker
  import sm_pkg::*;
#(
    parameter int MARKS = WINDOWS_PER_PU,
    parameter int MARK_IDX_W = 2,
    localparam int MARK_W = 1 + CHUNK_W + PAGE_W + $bits(sm_drop_cause_e)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk,
    input logic                              rst_n,
    input logic           [MARKS*MARK_W-1:0] marks,
    input logic                              mark_set,
    input logic                              mark_found,
    input logic           [  MARK_IDX_W-1:0] mark_next,
    input logic           [     CHUNK_W-1:0] mark_set_chunk,
    input logic           [      PAGE_W-1:0] mark_set_page,
    input sm_drop_cause_e                    mark_set_cause,
    input logic                              mark_free_valid,
    input logic           [     CHUNK_W-1:0] mark_free_chunk,
    input logic                              head_program,
    input sm_op_t                            head,
    input logic                              offer_valid,
    input sm_op_t                            offer_op,
    input sm_op_pair_t                       offer_pair,
    input sm_op_t                            offer_partner,
    input logic                              take
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic               valid;
    logic [CHUNK_W-1:0] chunk;
    logic [PAGE_W-1:0]  page;
    sm_drop_cause_e     cause;
  } mark_t;

  mark_t [MARKS-1:0] mark;
  logic              start;

  assign mark  = marks;
  assign start = take && offer_valid;

  // A mark below the page, or a program failure mark, on the chunk,
  // counting a mark set in this cycle
  function automatic logic marked_below(input logic [CHUNK_W-1:0] chunk,
                                        input logic [PAGE_W-1:0] page);
    logic below;
    below = mark_set && (mark_set_chunk == chunk) && (mark_set_page < page);
    for (int k = 0; k < MARKS; k++) begin
      below |= mark[k].valid && (mark[k].chunk == chunk) && (mark[k].page < page);
    end
    return below;
  endfunction

  function automatic logic marked_failed(input logic [CHUNK_W-1:0] chunk);
    logic failed;
    failed = mark_set && (mark_set_chunk == chunk) && (mark_set_cause == DROP_PROGRAM_FAIL);
    for (int k = 0; k < MARKS; k++) begin
      failed |= mark[k].valid && (mark[k].chunk == chunk) && (mark[k].cause == DROP_PROGRAM_FAIL);
    end
    return failed;
  endfunction

  // STARTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   start && (offer_op.kind == OPK_PROGRAM)
                   |-> !marked_below(
      offer_op.chunk, offer_op.page
  ) && !(offer_pair.valid && marked_below(
      offer_partner.chunk, offer_partner.page
  )))
  else
    $error(
        "sched die: program of chunk %0d page %0d starts above a failure mark",
        offer_op.chunk,
        offer_op.page
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   start && (offer_op.kind == OPK_ERASE)
                   |-> !marked_failed(
      offer_op.chunk
  ) && !(offer_pair.valid && marked_failed(
      offer_partner.chunk
  )))
  else $error("sched die: erase of chunk %0d starts after a program failure", offer_op.chunk);

  // MARK UPDATES
  // A mark leaves its slot only when its chunk drains, an erase of its
  // chunk starts, a program of its chunk at or below it reaches the head,
  // or a new chunk's mark replaces it in turn. A mark only moves down.
  logic [MARKS-1:0] freed;
  logic [MARKS-1:0] replaced;

  always_comb begin
    for (int k = 0; k < MARKS; k++) begin
      freed[k] = (mark_free_valid && (mark_free_chunk == mark[k].chunk))
              || (start && (offer_op.kind == OPK_ERASE)
                  && ((offer_op.chunk == mark[k].chunk)
                      || (offer_pair.valid && (offer_partner.chunk == mark[k].chunk))))
              || (head_program && (head.chunk == mark[k].chunk) && (head.page <= mark[k].page));
      replaced[k] = mark_set && !mark_found && (mark_next == MARK_IDX_W'(k));
    end
  end

  for (genvar m = 0; m < MARKS; m++) begin : g_mark
    assert property (@(posedge clk) disable iff (!rst_n)
                     mark[m].valid && !freed[m] && !replaced[m]
                     |=> mark[m].valid && (mark[m].chunk == $past(
        mark[m].chunk
    )) && (mark[m].page <= $past(
        mark[m].page
    )))
    else $error("sched die: failure mark %0d lost or moved up", m);
  end

endmodule

bind sm_sched_die sm_sched_die_checker #(
    .MARKS     (MARKS),
    .MARK_IDX_W(MARK_IDX_W)
) u_die_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .marks          (mark_q),
    .mark_set       (mark_set),
    .mark_found     (mark_found),
    .mark_next      (mark_next_q),
    .mark_set_chunk (mark_set_chunk),
    .mark_set_page  (mark_set_page),
    .mark_set_cause (mark_set_cause),
    .mark_free_valid(mark_free_valid),
    .mark_free_chunk(mark_free_chunk),
    .head_program   (head_program),
    .head           (pf_op_q[1]),
    .offer_valid    (offer_valid),
    .offer_op       (offer_op),
    .offer_pair     (offer_pair),
    .offer_partner  (offer_partner),
    .take           (take)
);
