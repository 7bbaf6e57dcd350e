// SQE fetch: burst sizing, host read requests and SQE delivery.
module sm_queue_fetch
  import sm_pkg::*;
#(
    localparam int BASE_W = 52  // queue base, 4 KiB aligned
) (
    input logic clk,
    input logic rst_n,

    // WINNER FROM THE ARBITER
    input  logic                  winner_valid,
    input  logic [     QID_W-1:0] winner_index,
    input  logic [           2:0] winner_class,
    input  logic [           2:0] winner_limit,  // entries the grant may fetch
    output logic                  advance,
    output logic [NUM_QUEUES-1:0] busy,

    // QUEUE STATE
    input  logic [QUEUE_SLOTS-1:0][      9:0] sq_size,
    input  logic [QUEUE_SLOTS-1:0][      9:0] sq_fetch,
    input  logic [QUEUE_SLOTS-1:0][      9:0] sq_tail,
    input  logic [QUEUE_SLOTS-1:0][QID_W-1:0] sq_cqid,
    input  logic [QUEUE_SLOTS-1:0]            sq_open,       // created and not being deleted
    input  logic [QUEUE_SLOTS-1:0][      9:0] cq_credit,
    input  logic [        TAG_W:0]            tag_credit,
    input  logic                              admin_ok,
    input  logic                              fetch_enable,
    output logic                              base_rd_en,
    output logic [      QID_W-1:0]            base_rd_addr,
    input  logic [     BASE_W-1:0]            base_rd_data,

    // FETCH EVENTS
    output logic             issue_valid,    // a burst is requested in this cycle
    output logic [QID_W-1:0] issue_sq,
    output logic [      2:0] issue_count,
    output logic             issued_valid,   // the same burst, a cycle later
    output logic [QID_W-1:0] issued_sq,
    output logic [QID_W-1:0] issued_cq,
    output logic [      2:0] issued_count,
    output logic [      9:0] issued_fetch,   // fetch pointer after the burst
    output logic             refund_valid,   // a grant left the pipeline
    output logic [      2:0] refund_class,
    output logic [      2:0] refund_count,   // entries it reserved and did not fetch
    output logic             grant_pending,  // a grant is in the pipeline or refunding
    output logic             receive_valid,  // one SQE arrived, or failed
    output logic [QID_W-1:0] receive_sq,
    output logic             receive_error,
    output logic             admin_taken,
    output logic             quiet,          // no SQE read or SQE held

    // HOST MEMORY
    output logic            queue_dma_rd_valid,
    output sm_host_rd_req_t queue_dma_rd,
    input  logic            dma_queue_rd_ready,
    input  logic            dma_queue_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The read context carries the SQ id alone, so its upper bits are unused.
    input  sm_host_rd_rsp_t dma_queue_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            queue_dma_rsp_ready,

    // COMMANDS
    output logic    queue_vector_cmd_valid,
    output sm_sqe_t queue_vector_cmd,
    input  logic    vector_queue_cmd_ready,
    output logic    queue_admin_cmd_valid,
    output sm_sqe_t queue_admin_cmd,
    input  logic    admin_queue_cmd_ready
);

  localparam int SQE_BYTES = 64;
  localparam int MAX_BURST = 4;  // SQEs a read, 256 bytes
  localparam int BEATS_PER_SQE = SQE_BYTES / (HOST_DATA_W / 8);
  localparam int OUTSTANDING_W = TAG_W + 1;  // one read per I/O SQE at most, and the admin one

  // CONTEXT STAGE
  logic ctx_valid_q;
  logic [QID_W-1:0] ctx_sq_q;
  logic [2:0] ctx_class_q;
  logic [2:0] ctx_grant_q;
  logic [9:0] ctx_size_q;
  logic [9:0] ctx_fetch_q;
  logic [9:0] ctx_tail_q;
  logic [QID_W-1:0] ctx_cq_q;

  // SIZING STAGE
  logic size_valid_q;
  logic [QID_W-1:0] size_sq_q;
  logic [2:0] size_class_q;
  logic [2:0] size_grant_q;
  logic [QID_W-1:0] size_cq_q;
  logic [2:0] size_limit_q;  // SQEs the queue can give, up to four
  logic [MAX_BURST-1:0][9:0] size_next_q;  // fetch pointer after a burst of one to four
  logic [MAX_BURST-1:0][9:0] next_fetch;
  logic [HOST_ADDR_W-1:0] size_addr_q;
  logic [4:0] page_low;
  logic [BASE_W-5:0] base_high_next;
  logic [BASE_W-1:0] sqe_page;
  logic [10:0] entries;
  logic [10:0] available;
  logic [10:0] to_wrap;
  logic [6:0] to_page;
  logic [2:0] queue_limit;

  // ISSUE STAGE
  logic [9:0] credit_now;
  logic issued_valid_q;
  logic [QID_W-1:0] issued_sq_q;
  logic [QID_W-1:0] issued_cq_q;
  logic [2:0] issued_count_q;
  logic [9:0] issued_fetch_q;
  logic [9:0] credit_after_q;  // credit of issued_cq_q after the last burst
  logic [2:0] tag_limit;
  logic [2:0] other_limit;  // every limit but the credit
  logic credit_enough;
  logic [2:0] count;
  logic issue;
  logic retire;
  logic [2:0] unfetched;
  logic refund_valid_q;
  logic [2:0] refund_class_q;
  logic [2:0] refund_count_q;
  logic rd_valid_q;
  sm_host_rd_req_t rd_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  // RESPONSE PATH
  logic [1:0] beat_q;
  logic [2:0][HOST_DATA_W-1:0] beats_q;
  logic rsp_take;
  logic sqe_end;
  logic sqe_valid_q;
  sm_sqe_t sqe_q;
  logic sqe_is_admin;
  logic sqe_taken;

  function automatic logic [2:0] cap4(input logic [10:0] value);
    return (value >= 11'(MAX_BURST)) ? 3'(MAX_BURST) : value[2:0];
  endfunction

  function automatic logic [2:0] min3(input logic [2:0] a, input logic [2:0] b);
    return (a < b) ? a : b;
  endfunction

  assign advance = !rd_valid_q || dma_queue_rd_ready;

  // BUSY QUEUES
  always_comb begin
    busy = '0;
    if (winner_valid) begin
      busy[winner_index] = 1'b1;
    end
    if (ctx_valid_q) begin
      busy[ctx_sq_q] = 1'b1;
    end
    if (size_valid_q) begin
      busy[size_sq_q] = 1'b1;
    end
    if (issued_valid_q) begin
      busy[issued_sq_q] = 1'b1;
    end
  end

  // CONTEXT
  // The winner's pointers are sampled here. An SQ is in the pipeline once,
  // so only this pipeline moves its fetch pointer before the issue stage.
  assign base_rd_en   = advance && winner_valid;
  assign base_rd_addr = winner_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
    end else if (advance) begin
      ctx_valid_q <= winner_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && winner_valid) begin
      ctx_sq_q    <= winner_index;
      ctx_class_q <= winner_class;
      ctx_grant_q <= winner_limit;
      ctx_size_q  <= sq_size[winner_index];
      ctx_fetch_q <= sq_fetch[winner_index];
      ctx_tail_q  <= sq_tail[winner_index];
      ctx_cq_q    <= sq_cqid[winner_index];
    end
  end

  // SIZING
  // A burst stops at the wrap of the queue and at a 4 KiB page, because the
  // base is page aligned and 64 SQEs fill a page. It never passes the grant,
  // which the arbiter sized from the Arbitration Burst and the class credit.
  assign entries = {1'b0, ctx_size_q} + 1'b1;
  assign available   = (ctx_tail_q >= ctx_fetch_q) ? {1'b0, ctx_tail_q - ctx_fetch_q}
                                                   : entries - {1'b0, ctx_fetch_q - ctx_tail_q};
  assign to_wrap = entries - {1'b0, ctx_fetch_q};
  assign to_page = 7'd64 - {1'b0, ctx_fetch_q[5:0]};
  assign queue_limit = min3(
      min3(cap4(available), cap4(to_wrap)), min3(cap4({4'd0, to_page}), ctx_grant_q)
  );

  // SQE PAGE
  // Carry select, so the fetch pointer only steers the mux behind the
  // incrementer.
  assign page_low = {1'b0, base_rd_data[3:0]} + {1'b0, ctx_fetch_q[9:6]};
  assign base_high_next = base_rd_data[BASE_W-1:4] + 1'b1;
  assign sqe_page = {page_low[4] ? base_high_next : base_rd_data[BASE_W-1:4], page_low[3:0]};

  // NEXT FETCH POINTERS
  // Worked out here for every burst size, so the issue only picks one by its
  // count.
  always_comb begin
    for (int c = 0; c < MAX_BURST; c++) begin
      logic [10:0] sum;
      sum = {1'b0, ctx_fetch_q} + 11'(c + 1);
      next_fetch[c] = (sum >= entries) ? 10'(sum - entries) : sum[9:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid_q <= 1'b0;
    end else if (advance) begin
      size_valid_q <= ctx_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && ctx_valid_q) begin
      size_sq_q    <= ctx_sq_q;
      size_class_q <= ctx_class_q;
      size_grant_q <= ctx_grant_q;
      size_cq_q    <= ctx_cq_q;
      size_limit_q <= queue_limit;
      size_next_q  <= next_fetch;
      size_addr_q  <= {sqe_page, ctx_fetch_q[5:0], 6'd0};
    end
  end

  // ISSUE
  // Credits are read live here, so two SQs sharing one CQ never promise the
  // same free entry.
  //
  // The contexts take a burst a cycle late, to keep the credit adders off
  // this path. A burst on the CQ of the previous one reads the credit that
  // burst left instead, which may miss a credit returned meanwhile but never
  // promises one twice.
  //
  // The credit is compared once against the other limits, and the count and
  // the credit left both follow from that compare, so that no adder waits on
  // the count.
  assign credit_now = (issued_valid_q && (issued_cq_q == size_cq_q)) ? credit_after_q : cq_credit[size_cq_q];
  assign tag_limit = (size_sq_q == '0) ? 3'(MAX_BURST) : cap4(11'(tag_credit));
  assign other_limit = min3(size_limit_q, tag_limit);
  assign credit_enough = (credit_now >= 10'(other_limit));
  assign count = credit_enough ? other_limit : credit_now[2:0];
  assign issue        = advance && size_valid_q && fetch_enable && sq_open[size_sq_q]
                     && ((size_sq_q != '0) || admin_ok) && (count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q    <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (issue) begin
        rd_valid_q <= 1'b1;
      end else if (dma_queue_rd_ready) begin
        rd_valid_q <= 1'b0;
      end
      if (issue && !(rsp_take && dma_queue_rsp.last)) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!issue && rsp_take && dma_queue_rsp.last) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rd_q.addr   <= size_addr_q;
      rd_q.nbytes <= 9'(count) << 6;
      rd_q.ctx    <= 16'(size_sq_q);
    end
  end

  assign queue_dma_rd_valid = rd_valid_q;
  assign queue_dma_rd = rd_q;

  assign issue_valid = issue;
  assign issue_sq = size_sq_q;
  assign issue_count = count;

  // ISSUED BURST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= 1'b0;
    end else begin
      issued_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_sq_q <= size_sq_q;
      issued_cq_q <= size_cq_q;
      issued_count_q <= count;
      issued_fetch_q <= size_next_q[2'(count-1'b1)];
      credit_after_q <= credit_enough ? credit_now - 10'(other_limit) : '0;
    end
  end

  assign issued_valid = issued_valid_q;
  assign issued_sq = issued_sq_q;
  assign issued_cq = issued_cq_q;
  assign issued_count = issued_count_q;
  assign issued_fetch = issued_fetch_q;

  // GRANT REFUND
  // Every grant leaves the sizing stage exactly once, fetched or not, and
  // hands back to its class the entries it reserved at the pick and did not
  // fetch.
  assign retire = advance && size_valid_q;
  assign unfetched = size_grant_q - count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_valid_q <= 1'b0;
    end else begin
      refund_valid_q <= retire;
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      refund_class_q <= size_class_q;
      refund_count_q <= issue ? unfetched : size_grant_q;
    end
  end

  assign refund_valid = refund_valid_q;
  assign refund_class = refund_class_q;
  assign refund_count = refund_count_q;
  assign grant_pending = ctx_valid_q || size_valid_q || refund_valid_q;

  // SQE ASSEMBLY
  // Three beats wait in a buffer and the fourth completes the SQE, so the
  // stream only stops while a finished SQE is still waiting to be taken.
  // The fourth beat waits for the cycle after the take rather than the take
  // itself, so that the response ready comes from flops alone.
  assign sqe_end = (beat_q == 2'(BEATS_PER_SQE - 1));
  assign sqe_is_admin = (sqe_q.sqid == '0);
  assign sqe_taken = sqe_valid_q && (sqe_is_admin ? admin_queue_cmd_ready : vector_queue_cmd_ready);
  assign queue_dma_rsp_ready = !(sqe_end && sqe_valid_q);
  assign rsp_take = dma_queue_rsp_valid && queue_dma_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      sqe_valid_q <= 1'b0;
    end else begin
      if (rsp_take) begin
        beat_q <= beat_q + 1'b1;
      end
      if (rsp_take && sqe_end && !dma_queue_rsp.error) begin
        sqe_valid_q <= 1'b1;
      end else if (sqe_taken) begin
        sqe_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BEATS_PER_SQE - 1; b++) begin
      if (rsp_take && (beat_q == 2'(b))) begin
        beats_q[b] <= dma_queue_rsp.data;
      end
    end
    if (rsp_take && sqe_end && !dma_queue_rsp.error) begin
      sqe_q.sqid <= dma_queue_rsp.ctx[QID_W-1:0];
      sqe_q.sqe  <= {dma_queue_rsp.data, beats_q[2], beats_q[1], beats_q[0]};
    end
  end

  assign queue_vector_cmd_valid = sqe_valid_q && !sqe_is_admin;
  assign queue_vector_cmd = sqe_q;
  assign queue_admin_cmd_valid = sqe_valid_q && sqe_is_admin;
  assign queue_admin_cmd = sqe_q;

  // RECEIVE EVENTS
  // A failed SQE is counted as received so that the SQ head still moves and
  // the credits it held come back.
  assign receive_valid = rsp_take && sqe_end;
  assign receive_sq = dma_queue_rsp.ctx[QID_W-1:0];
  assign receive_error = dma_queue_rsp.error;
  assign admin_taken = sqe_taken && sqe_is_admin;
  assign quiet         = (outstanding_q == '0) && !rd_valid_q && !sqe_valid_q
                      && !ctx_valid_q && !size_valid_q && !issued_valid_q && !winner_valid;

endmodule
