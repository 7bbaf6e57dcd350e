// Die operation scheduler: op table, per-die queues and channel offers.
module sm_sched
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only cancel and the read guard matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t       regs_all_ctrl,
    input  sm_vendor_cfg_t regs_all_vendor,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           sched_regs_idle,

    // OP IDS AND OPS FROM VECTOR
    output logic              sched_vector_opid_valid,
    output logic   [OP_W-1:0] sched_vector_opid,
    input  logic              vector_sched_opid_ready,
    output logic              sched_vector_credit,
    input  logic              vector_sched_op_valid,
    input  sm_op_t            vector_sched_op,
    output logic              sched_vector_op_ready,

    // SCAN OPS AND FILL NOTICES
    input logic chunk_sched_scan_valid,
    input sm_op_t chunk_sched_scan,
    output logic sched_chunk_scan_ready,
    input logic chunk_sched_mark_free_valid,
    input logic [CHUNK_IDX_W-1:0] chunk_sched_mark_free,
    output logic sched_chunk_mark_free_ready,
    output logic sched_chunk_mark_done_valid,  // the die queue has dropped the mark
    output logic [CHUNK_IDX_W-1:0] sched_chunk_mark_done,
    input logic wbuf_sched_fill_valid,
    input sm_fill_done_t wbuf_sched_fill,
    output logic sched_wbuf_fill_ready,

    // CHANNELS
    output logic           [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op_valid,
    output sm_op_t         [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_op,
    output sm_op_pair_t    [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] sched_chan_pair,
    input  logic           [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] chan_sched_op_ready,
    input  logic           [NUM_CHANNELS-1:0]                       chan_sched_done_valid,
    input  sm_op_done_t    [NUM_CHANNELS-1:0]                       chan_sched_done,
    output logic           [NUM_CHANNELS-1:0]                       sched_chan_done_ready,
    // The lun of a pair start is for the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_pair_start_t [NUM_CHANNELS-1:0]                       chan_sched_pair_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // RECOVER
    output logic                  sched_recover_start_valid,
    output sm_op_t                sched_recover_start,
    input  logic                  recover_sched_start_ready,
    output logic                  sched_recover_end_valid,
    output sm_op_end_t            sched_recover_end,
    input  logic                  recover_sched_end_ready,
    input  logic                  recover_sched_free_valid,
    input  logic       [OP_W-1:0] recover_sched_free,
    output logic                  sched_recover_free_ready,
    input  logic                  recover_sched_retry_valid,
    input  sm_op_t                recover_sched_retry,
    output logic                  sched_recover_retry_ready,

    // TWO-PLANE COUNTS
    output logic [31:0] sched_regs_pair_programs,
    output logic [31:0] sched_regs_pair_erases
);

  localparam int D = DIES_PER_CHANNEL;
  localparam int NUM_DIES = NUM_CHANNELS * D;
  localparam int DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int CH_IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int QSEL_W = $clog2(2 * D);
  localparam int OP_BITS = $bits(sm_op_t);

  // Dies are numbered densely here, channel major.
  function automatic logic [DIE_IDX_W-1:0] die_index(input logic [DIE_W-1:0] die);
    logic [ CH_W-1:0] channel;
    logic [LUN_W-1:0] lun;
    channel = die[DIE_W-1:LUN_W];
    lun     = die[LUN_W-1:0];
    if (D > 1) begin
      return DIE_IDX_W'(channel) * DIE_IDX_W'(D) + DIE_IDX_W'(lun);
    end
    return DIE_IDX_W'(channel);
  endfunction

  function automatic logic is_read_kind(input sm_op_kind_e kind);
    return kind inside {OPK_READ, OPK_SCAN_MARKER, OPK_SCAN_PAGE, OPK_SCAN_DECODE, OPK_SCAN_PAD};
  endfunction

  // PER-DIE SIGNALS
  logic [NUM_DIES-1:0] enq_valid;
  logic [NUM_DIES-1:0] die_next_wr_valid;
  logic [NUM_DIES-1:0][OP_W-1:0] die_next_wr_addr;
  logic [NUM_DIES-1:0][OP_W-1:0] die_next_wr_data;
  logic [NUM_DIES-1:0] die_bucket;
  logic [NUM_DIES-1:0] read_free;
  logic [NUM_DIES-1:0] hold;
  logic [NUM_DIES-1:0] block;
  logic [NUM_DIES-1:0][1:0] refill_req;
  logic [NUM_DIES-1:0][1:0][OP_W-1:0] refill_addr;
  logic [NUM_DIES-1:0][1:0] drop_req;
  sm_drop_cause_e [NUM_DIES-1:0] die_drop_cause;
  sm_op_t [NUM_DIES-1:0][1:0] pf_op;
  logic [NUM_DIES-1:0][1:0] refill_issue;
  logic [NUM_DIES-1:0][1:0] drop_issue;
  logic [NUM_DIES-1:0] refill_done;
  logic [NUM_DIES-1:0] read_pending;
  logic [NUM_DIES-1:0] offer_valid;
  sm_op_t [NUM_DIES-1:0] offer_op;
  sm_op_pair_t [NUM_DIES-1:0] offer_pair;
  sm_op_t [NUM_DIES-1:0] offer_partner;
  logic [NUM_CHANNELS-1:0][D-1:0] take;  // one element per channel, written by its own offer

  // ID ALLOCATION
  logic scan_id_valid;
  logic [OP_W-1:0] scan_id;
  logic read_free_valid;
  logic [DIE_IDX_W-1:0] read_free_die;
  logic read_free_bucket;
  logic fill_valid;
  logic [OP_W-1:0] fill_id;
  logic fill_failed;
  logic [1:0][OP_W-1:0] lookup_id;
  logic [1:0] lookup_done;
  logic [1:0] lookup_failed;
  logic alloc_idle;
  logic [1:0] lookup_copy;  // the failed fill was a copy source's
  logic fill_copy;

  // CONTROL INPUTS
  // Registered here, so the offer path starts from local flops.
  logic cancel_q;
  logic [3:0] read_guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q     <= 1'b0;
      read_guard_q <= '0;
    end else begin
      cancel_q     <= regs_all_ctrl.cancel;
      read_guard_q <= regs_all_vendor.read_guard;
    end
  end

  // RETRY INPUT
  // A retry waits in a register, so the queue state it depends on is never
  // on a path from recover's handshake. The empty register takes the retry
  // bus every cycle, to keep the valid off the wide capture enable.
  logic                   retry_valid_q;
  sm_op_t                 retry_q;
  logic   [DIE_IDX_W-1:0] retry_die_q;
  logic                   take_retry;

  assign sched_recover_retry_ready = !retry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid_q <= 1'b0;
      retry_die_q   <= '0;
    end else if (!retry_valid_q) begin
      retry_valid_q <= recover_sched_retry_valid;
      retry_die_q   <= die_index(recover_sched_retry.die);
    end else if (take_retry) begin
      retry_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!retry_valid_q) begin
      retry_q <= recover_sched_retry;
    end
  end

  // SCAN AND VECTOR INPUT SLICES
  // Both enter through a register slice, so their readies come from flops
  // and not from the arbitration below.
  logic   take_scan;
  logic   take_vector;
  logic   scan_valid;
  sm_op_t scan_in;
  logic   vector_valid;
  sm_op_t vector_op;

  sm_skid #(
      .WIDTH(OP_BITS)
  ) u_scan_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_sched_scan_valid),
      .in_ready (sched_chunk_scan_ready),
      .in_data  (chunk_sched_scan),
      .out_valid(scan_valid),
      .out_ready(take_scan),
      .out_data (scan_in)
  );

  sm_skid #(
      .WIDTH(OP_BITS)
  ) u_vector_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_sched_op_valid),
      .in_ready (sched_vector_op_ready),
      .in_data  (vector_sched_op),
      .out_valid(vector_valid),
      .out_ready(take_vector),
      .out_data (vector_op)
  );

  // ENQUEUE STAGE 0
  // Retries first, then scan ops, then ops from vector. A retry waits while
  // its die's read head is being refilled, so the insert never meets a refill.
  sm_op_t scan_op;

  assign take_retry  = retry_valid_q && !read_pending[retry_die_q];
  assign take_scan   = !take_retry && scan_valid && scan_id_valid;
  assign take_vector = !take_retry && !take_scan && vector_valid;

  always_comb begin
    scan_op    = scan_in;
    scan_op.id = scan_id;
  end

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      hold[d] = retry_valid_q && (retry_die_q == DIE_IDX_W'(d));
    end
  end

  // ENQUEUE STAGE 1
  // The die is also kept one-hot, so each queue's enqueue and retry block
  // come straight from a flop.
  logic                   e1_valid_q;
  logic                   e1_retry_q;
  logic                   e1_credit_q;
  sm_op_t                 e1_op_q;
  logic   [DIE_IDX_W-1:0] e1_die_q;
  logic   [ NUM_DIES-1:0] e1_enq_q;
  logic   [ NUM_DIES-1:0] e1_block_q;
  logic   [DIE_IDX_W-1:0] e0_die;

  always_comb begin
    if (take_retry) begin
      e0_die = retry_die_q;
    end else if (take_scan) begin
      e0_die = die_index(scan_in.die);
    end else begin
      e0_die = die_index(vector_op.die);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q  <= 1'b0;
      e1_retry_q  <= 1'b0;
      e1_credit_q <= 1'b0;
      e1_die_q    <= '0;
      e1_enq_q    <= '0;
      e1_block_q  <= '0;
    end else begin
      e1_valid_q  <= take_retry || take_scan || take_vector;
      e1_retry_q  <= take_retry;
      e1_credit_q <= take_vector;
      e1_die_q    <= e0_die;
      for (int d = 0; d < NUM_DIES; d++) begin
        e1_enq_q[d]   <= (take_retry || take_scan || take_vector) && (e0_die == DIE_IDX_W'(d));
        e1_block_q[d] <= take_retry && (retry_die_q == DIE_IDX_W'(d));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_retry) begin
      e1_op_q <= retry_q;
    end else if (take_scan) begin
      e1_op_q <= scan_op;
    end else if (take_vector) begin
      e1_op_q <= vector_op;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      enq_valid[d] = e1_enq_q[d];
      block[d]     = e1_block_q[d];
      read_free[d] = read_free_valid && (read_free_die == DIE_IDX_W'(d));
    end
  end

  // OP TABLE AND NEXT POINTERS
  logic              table_rd_en;
  logic   [OP_W-1:0] table_rd_addr;
  sm_op_t            table_rd_data;
  logic              report_rd_valid;
  logic   [OP_W-1:0] report_rd_id;
  logic              refill_issue_any;
  logic   [OP_W-1:0] refill_issue_addr;
  logic   [OP_W-1:0] next_rd_data;
  logic              next_wr_en;
  logic   [OP_W-1:0] next_wr_addr;
  logic   [OP_W-1:0] next_wr_data;

  assign table_rd_en   = report_rd_valid || refill_issue_any;
  assign table_rd_addr = report_rd_valid ? report_rd_id : refill_issue_addr;

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH(OP_BITS)
  ) u_table (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data),
      .wr_en  (e1_valid_q),
      .wr_addr(e1_op_q.id),
      .wr_data(e1_op_q)
  );

  assign next_wr_en   = die_next_wr_valid[e1_die_q] && e1_valid_q;
  assign next_wr_addr = die_next_wr_addr[e1_die_q];
  assign next_wr_data = die_next_wr_data[e1_die_q];

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH(OP_W)
  ) u_next (
      .clk    (clk),
      .rd_en  (refill_issue_any),
      .rd_addr(refill_issue_addr),
      .rd_data(next_rd_data),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data)
  );

  // FREE LIST AND FILL FLAGS
  sm_sched_alloc #(
      .DIE_IDX_W(DIE_IDX_W)
  ) u_alloc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_vector_opid_valid (sched_vector_opid_valid),
      .sched_vector_opid       (sched_vector_opid),
      .vector_sched_opid_ready (vector_sched_opid_ready),
      .sched_vector_credit     (sched_vector_credit),
      .scan_id_valid           (scan_id_valid),
      .scan_id                 (scan_id),
      .scan_id_take            (take_scan),
      .info_wr_valid           (e1_valid_q && !e1_retry_q),
      .info_wr_id              (e1_op_q.id),
      .info_wr_die             (e1_die_q),
      .info_wr_read            (is_read_kind(e1_op_q.kind)),
      .info_wr_bucket          (die_bucket[e1_die_q]),
      .info_wr_credit          (e1_credit_q),
      .recover_sched_free_valid(recover_sched_free_valid),
      .recover_sched_free      (recover_sched_free),
      .sched_recover_free_ready(sched_recover_free_ready),
      .wbuf_sched_fill_valid   (wbuf_sched_fill_valid),
      .wbuf_sched_fill         (wbuf_sched_fill),
      .sched_wbuf_fill_ready   (sched_wbuf_fill_ready),
      .read_free_valid         (read_free_valid),
      .read_free_die           (read_free_die),
      .read_free_bucket        (read_free_bucket),
      .fill_valid              (fill_valid),
      .fill_id                 (fill_id),
      .fill_failed             (fill_failed),
      .lookup_id               (lookup_id),
      .lookup_done             (lookup_done),
      .lookup_failed           (lookup_failed),
      .lookup_copy             (lookup_copy),
      .fill_copy               (fill_copy),
      .idle                    (alloc_idle)
  );

  // HEAD REFILL RETURN
  logic                 refill_valid_q;
  logic [DIE_IDX_W-1:0] refill_die_q;
  logic                 refill_queue_q;
  logic [     OP_W-1:0] refill_id_q;

  assign lookup_id[0] = e1_op_q.id;
  assign lookup_id[1] = refill_id_q;

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      refill_done[d] = refill_valid_q && (refill_die_q == DIE_IDX_W'(d));
    end
  end

  // CHANNEL DONES SEEN BY THE DIES
  // Each die compares the id with the program it has on the die.
  logic [NUM_CHANNELS-1:0]           done_seen_q;
  logic [NUM_CHANNELS-1:0][OP_W-1:0] done_seen_id_q;
  logic [NUM_CHANNELS-1:0]           done_seen_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= '0;
    end else begin
      done_seen_q <= chan_sched_done_valid & sched_chan_done_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (sched_chan_done_ready[ch]) begin
        done_seen_id_q[ch]     <= chan_sched_done[ch].id;
        done_seen_failed_q[ch] <= (chan_sched_done[ch].status == OPST_FAIL);
      end
    end
  end

  // MARK FREE
  // One free is taken a cycle and applied by its die in the next. The answer
  // leaves a cycle later, once the mark is gone.
  logic                   mark_free_valid_q;
  logic [  DIE_IDX_W-1:0] mark_free_die_q;
  logic [    CHUNK_W-1:0] mark_free_chunk_q;
  logic [CHUNK_IDX_W-1:0] mark_free_index_q;

  assign sched_chunk_mark_free_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_free_valid_q           <= 1'b0;
      sched_chunk_mark_done_valid <= 1'b0;
    end else begin
      mark_free_valid_q           <= chunk_sched_mark_free_valid;
      sched_chunk_mark_done_valid <= mark_free_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_sched_mark_free_valid) begin
      mark_free_die_q   <= die_index(chunk_sched_mark_free[CHUNK_IDX_W-1:CHUNK_W]);
      mark_free_chunk_q <= chunk_sched_mark_free[CHUNK_W-1:0];
      mark_free_index_q <= chunk_sched_mark_free;
    end
    if (mark_free_valid_q) begin
      sched_chunk_mark_done <= mark_free_index_q;
    end
  end

  // DIE QUEUES
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
    localparam int CHANNEL = d / D;
    localparam int LUN = d % D;

    sm_sched_die u_die (
        .clk               (clk),
        .rst_n             (rst_n),
        .cancel            (cancel_q),
        .read_guard        (read_guard_q),
        .enq_valid         (enq_valid[d]),
        .enq_retry         (e1_retry_q),
        .enq_op            (e1_op_q),
        .enq_fill_done     (lookup_done[0] || (e1_op_q.dest == DEST_MEDIA)),
        .enq_fill_failed   (lookup_failed[0] && (e1_op_q.dest != DEST_MEDIA)),
        .enq_fill_copy     (lookup_copy[0] && (e1_op_q.dest != DEST_MEDIA)),
        .next_wr_valid     (die_next_wr_valid[d]),
        .next_wr_addr      (die_next_wr_addr[d]),
        .next_wr_data      (die_next_wr_data[d]),
        .bucket            (die_bucket[d]),
        .read_free_valid   (read_free[d]),
        .read_free_bucket  (read_free_bucket),
        .fill_valid        (fill_valid),
        .fill_id           (fill_id),
        .fill_failed       (fill_failed),
        .fill_copy         (fill_copy),
        .done_valid        (done_seen_q[CHANNEL]),
        .done_id           (done_seen_id_q[CHANNEL]),
        .done_failed       (done_seen_failed_q[CHANNEL]),
        .mark_free_valid   (mark_free_valid_q && (mark_free_die_q == DIE_IDX_W'(d))),
        .mark_free_chunk   (mark_free_chunk_q),
        .hold              (hold[d]),
        .refill_req        (refill_req[d]),
        .refill_addr       (refill_addr[d]),
        .drop_req          (drop_req[d]),
        .drop_cause        (die_drop_cause[d]),
        .pf_op             (pf_op[d]),
        .refill_issue      (refill_issue[d]),
        .drop_issue        (drop_issue[d]),
        .refill_done       (refill_done[d]),
        .refill_queue      (refill_queue_q),
        .refill_op         (table_rd_data),
        .refill_next       (next_rd_data),
        .refill_fill_done  (lookup_done[1] || (table_rd_data.dest == DEST_MEDIA)),
        .refill_fill_failed(lookup_failed[1] && (table_rd_data.dest != DEST_MEDIA)),
        .refill_fill_copy  (lookup_copy[1] && (table_rd_data.dest != DEST_MEDIA)),
        .read_pending      (read_pending[d]),
        .block             (block[d]),
        .offer_valid       (offer_valid[d]),
        .offer_op          (offer_op[d]),
        .offer_pair        (offer_pair[d]),
        .offer_partner     (offer_partner[d]),
        .take              (take[CHANNEL][LUN])
    );
  end

  // HEAD SERVICE
  // Refills and drops of queue heads are picked in two registered steps, one
  // queue per channel and then one channel, and issue in the cycle after the
  // second. The die's request is checked only at the issue, so a stale pick
  // costs a cycle. A queue is kept out of the first step while it is picked
  // or issuing, so one request is not picked twice, and the first step's
  // priority moves past the queue that the second step took.
  logic           [NUM_CHANNELS-1:0][      2*D-1:0] svc_request;
  logic           [NUM_CHANNELS-1:0][      2*D-1:0] svc_mask_q;  // queues above the last one taken
  logic           [NUM_CHANNELS-1:0][   QSEL_W-1:0] svc_index;
  logic           [NUM_CHANNELS-1:0]                svc_valid_q;
  logic           [NUM_CHANNELS-1:0][   QSEL_W-1:0] svc_index_q;
  logic           [NUM_CHANNELS-1:0][      2*D-1:0] svc_pick;  // taken by the second step, one-hot
  logic           [NUM_CHANNELS-1:0][      2*D-1:0] issue_select_q;
  logic           [NUM_CHANNELS-1:0]                svc_grant;
  logic           [    CH_IDX_W-1:0]                svc_grant_index;
  logic                                             svc_grant_any;
  logic           [NUM_CHANNELS-1:0][DIE_IDX_W-1:0] svc_die;
  logic           [NUM_CHANNELS-1:0]                svc_queue;
  logic                                             drop_ok;
  logic                                             drop_valid;
  sm_op_t                                           drop_op;
  sm_drop_cause_e                                   drop_cause;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_svc
    logic [2*D-1:0] masked;
    logic [2*D-1:0] first;

    always_comb begin
      for (int lun = 0; lun < D; lun++) begin
        for (int q = 0; q < 2; q++) begin
          svc_request[ch][2*lun+q] = refill_req[ch*D+lun][q] || drop_req[ch*D+lun][q];
        end
      end
      svc_request[ch] = svc_request[ch] & ~svc_pick[ch] & ~issue_select_q[ch];
      masked = svc_request[ch] & svc_mask_q[ch];
      first = (masked != '0) ? (masked & ~(masked - 1'b1)) : (svc_request[ch] & ~(svc_request[ch] - 1'b1));
      svc_index[ch] = '0;
      for (int i = 0; i < 2 * D; i++) begin
        if (first[i]) begin
          svc_index[ch] = QSEL_W'(i);
        end
      end
    end

    if (D > 1) begin : g_lun
      assign svc_die[ch] = DIE_IDX_W'(ch * D) + DIE_IDX_W'(svc_index_q[ch][QSEL_W-1:1]);
    end else begin : g_one
      assign svc_die[ch] = DIE_IDX_W'(ch);
    end
    assign svc_queue[ch] = svc_index_q[ch][0];
    assign svc_pick[ch]  = svc_grant[ch] ? ((2 * D)'(1) << svc_index_q[ch]) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_valid_q <= '0;
      svc_index_q <= '0;
      svc_mask_q  <= '1;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        svc_valid_q[ch] <= (svc_request[ch] != '0);
        if (svc_grant[ch]) begin
          svc_mask_q[ch] <= ~((svc_pick[ch] << 1) - 1'b1);
        end
      end
      svc_index_q <= svc_index;
    end
  end

  sm_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_svc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (svc_valid_q),
      .advance    (svc_grant_any),
      .grant      (svc_grant),
      .grant_index(svc_grant_index),
      .grant_valid(svc_grant_any)
  );

  // ISSUE
  // The picked queue is also kept one-hot, so that each die decides its own
  // refill or drop without a wide compare in front of its head state.
  logic [DIE_IDX_W-1:0] issue_die_q;
  logic                 issue_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_die_q    <= '0;
      issue_queue_q  <= 1'b0;
      issue_select_q <= '0;
    end else begin
      issue_die_q    <= svc_die[svc_grant_index];
      issue_queue_q  <= svc_queue[svc_grant_index];
      issue_select_q <= svc_pick;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int lun = 0; lun < D; lun++) begin
        for (int q = 0; q < 2; q++) begin
          refill_issue[ch*D+lun][q] = issue_select_q[ch][2*lun+q] && refill_req[ch*D+lun][q]
                                   && !report_rd_valid;
          drop_issue[ch*D+lun][q]   = issue_select_q[ch][2*lun+q] && !refill_req[ch*D+lun][q]
                                   && drop_req[ch*D+lun][q] && drop_ok;
        end
      end
    end
  end

  assign refill_issue_any  = (refill_issue != '0);
  assign refill_issue_addr = refill_addr[issue_die_q][issue_queue_q];
  assign drop_valid        = (drop_issue != '0);
  assign drop_op           = pf_op[issue_die_q][issue_queue_q];
  assign drop_cause        = issue_queue_q ? die_drop_cause[issue_die_q] : DROP_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_valid_q <= 1'b0;
      refill_die_q   <= '0;
      refill_queue_q <= 1'b0;
    end else begin
      refill_valid_q <= refill_issue_any;
      refill_die_q   <= issue_die_q;
      refill_queue_q <= issue_queue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_issue_any) begin
      refill_id_q <= refill_issue_addr;
    end
  end

  // OFFERS TO THE CHANNELS
  // An op leaves its die's queue into the die's offer register and waits
  // there until the channel accepts it. One die of a channel is loaded a
  // cycle, the lowest free one, and only while the channel's start report
  // register is free. A die is free when it was ready in the last cycle with
  // no offer pending, so the channel's ready reaches neither the offer nor
  // the queues in the same cycle.
  logic        [NUM_CHANNELS-1:0][D-1:0] offer_valid_q;
  sm_op_t      [NUM_CHANNELS-1:0][D-1:0] offer_op_q;
  sm_op_pair_t [NUM_CHANNELS-1:0][D-1:0] offer_pair_q;
  logic        [NUM_CHANNELS-1:0][D-1:0] die_free_q;  // ready last cycle, nothing offered
  logic        [NUM_CHANNELS-1:0]        take_valid;
  sm_op_t      [NUM_CHANNELS-1:0]        take_op;
  logic        [NUM_CHANNELS-1:0]        take_pair;
  sm_op_t      [NUM_CHANNELS-1:0]        take_partner;
  logic        [NUM_CHANNELS-1:0]        start_busy;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_offer
    logic [D-1:0] candidate;
    logic [D-1:0] pick;

    always_comb begin
      for (int lun = 0; lun < D; lun++) begin
        candidate[lun] = offer_valid[ch*D+lun] && die_free_q[ch][lun] && !offer_valid_q[ch][lun];
      end
      pick = candidate & ~(candidate - 1'b1);
      if (start_busy[ch]) begin
        pick = '0;
      end
    end

    always_comb begin
      take_op[ch]      = offer_op[ch*D];
      take_pair[ch]    = 1'b0;
      take_partner[ch] = offer_partner[ch*D];
      for (int lun = 0; lun < D; lun++) begin
        take[ch][lun] = pick[lun];
        if (pick[lun]) begin
          take_op[ch]      = offer_op[ch*D+lun];
          take_pair[ch]    = offer_pair[ch*D+lun].valid;
          take_partner[ch] = offer_partner[ch*D+lun];
        end
      end
    end

    assign take_valid[ch] = (pick != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
      offer_pair_q  <= '0;
      die_free_q    <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int lun = 0; lun < D; lun++) begin
          die_free_q[ch][lun] <= chan_sched_op_ready[ch][lun] && !offer_valid_q[ch][lun];
          if (take[ch][lun]) begin
            offer_valid_q[ch][lun] <= 1'b1;
            offer_pair_q[ch][lun]  <= offer_pair[ch*D+lun];
          end else if (chan_sched_op_ready[ch][lun]) begin
            offer_valid_q[ch][lun] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int lun = 0; lun < D; lun++) begin
        if (take[ch][lun]) begin
          offer_op_q[ch][lun] <= offer_op[ch*D+lun];
        end
      end
    end
  end

  assign sched_chan_op_valid = offer_valid_q;
  assign sched_chan_op       = offer_op_q;
  assign sched_chan_pair     = offer_pair_q;

  // REPORTS TO RECOVER
  logic report_idle;

  sm_sched_report u_report (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .take_valid               (take_valid),
      .take_op                  (take_op),
      .take_pair                (take_pair),
      .take_partner             (take_partner),
      .start_busy               (start_busy),
      .sched_recover_start_valid(sched_recover_start_valid),
      .sched_recover_start      (sched_recover_start),
      .recover_sched_start_ready(recover_sched_start_ready),
      .chan_sched_done_valid    (chan_sched_done_valid),
      .chan_sched_done          (chan_sched_done),
      .sched_chan_done_ready    (sched_chan_done_ready),
      .table_rd_valid           (report_rd_valid),
      .table_rd_id              (report_rd_id),
      .table_rd_data            (table_rd_data),
      .drop_ok                  (drop_ok),
      .drop_valid               (drop_valid),
      .drop_op                  (drop_op),
      .drop_cause               (drop_cause),
      .sched_recover_end_valid  (sched_recover_end_valid),
      .sched_recover_end        (sched_recover_end),
      .recover_sched_end_ready  (recover_sched_end_ready),
      .idle                     (report_idle)
  );

  // PAIR COUNTS
  // A pair counts when the channel reports that its final confirm went to
  // the die, not when the channel takes it, because an offline die fails a
  // queued pair without a bus cycle. Pairs reported in a cycle are summed in
  // a second stage, to keep the population count and the add apart.
  localparam int PAIRS_W = $clog2(NUM_CHANNELS + 1);

  logic [NUM_CHANNELS-1:0] pair_program_q;
  logic [NUM_CHANNELS-1:0] pair_erase_q;
  logic [     PAIRS_W-1:0] pair_program_sum_q;
  logic [     PAIRS_W-1:0] pair_erase_sum_q;
  logic [            31:0] pair_programs_q;
  logic [            31:0] pair_erases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_program_q     <= '0;
      pair_erase_q       <= '0;
      pair_program_sum_q <= '0;
      pair_erase_sum_q   <= '0;
      pair_programs_q    <= '0;
      pair_erases_q      <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        pair_program_q[ch] <= chan_sched_pair_start[ch].valid && !chan_sched_pair_start[ch].erase;
        pair_erase_q[ch]   <= chan_sched_pair_start[ch].valid && chan_sched_pair_start[ch].erase;
      end
      pair_program_sum_q <= PAIRS_W'($countones(pair_program_q));
      pair_erase_sum_q   <= PAIRS_W'($countones(pair_erase_q));
      pair_programs_q    <= pair_programs_q + 32'(pair_program_sum_q);
      pair_erases_q      <= pair_erases_q + 32'(pair_erase_sum_q);
    end
  end

  assign sched_regs_pair_programs = pair_programs_q;
  assign sched_regs_pair_erases   = pair_erases_q;

  // IDLE
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= alloc_idle && report_idle && !e1_valid_q && !scan_valid;
    end
  end

  assign sched_regs_idle = idle_q;

endmodule
