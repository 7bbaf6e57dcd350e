// Proof harness of CQE posting: phase tags, order, full queues and progress.
module sm_queue_post_formal
  import sm_pkg::*;
#(
    localparam int BASE_W = 52
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                              admin_queue_cqe_valid,
    input sm_cqe_req_t                       admin_queue_cqe,
    input logic                              recover_queue_cqe_valid,
    input sm_cqe_req_t                       recover_queue_cqe,
    input logic        [NUM_QUEUES-1:0][9:0] sq_head,
    input logic        [NUM_QUEUES-1:0][9:0] consume,
    input logic                              dma_queue_wr_ready,
    input logic                              dma_queue_wr_ack_valid,
    input logic                              dma_queue_wr_ack_error,
    input logic                              regs_queue_msi_valid,
    input sm_msi_t                           regs_queue_msi,
    input logic                              watch_admin,
    input logic                              watch_recover,

    // QUEUE SET-UP, TAKEN IN THE FIRST STEP
    input logic [NUM_QUEUES-1:0][ QID_W-1:0] cqid_choice,
    input logic [NUM_QUEUES-1:0][       9:0] size_choice,
    input logic [NUM_QUEUES-1:0][BASE_W-1:0] base_choice,
    input logic [NUM_QUEUES-1:0]             ien_choice,
    input logic [NUM_QUEUES-1:0][ VEC_W-1:0] vector_choice
);

  localparam int SEQ_W = 4;  // request sequence numbers, well above the requests in flight
  localparam int AGE_W = 6;
`ifdef SM_FORMAL_PROGRESS
  localparam int PROGRESS_BOUND = 14;  // cycles from the one after a request's handshake to its CQE write
  localparam int MAX_SIZE = 3;  // progress does not depend on the CQ size, and small CQs keep it quick
`endif

  typedef logic [NUM_QUEUES-1:0][9:0] ring_array_t;

  // RESET AND SET-UP
  logic                                     first_q = 1'b1;
  logic                                     rst_n;
  logic        [NUM_QUEUES-1:0][ QID_W-1:0] sq_cqid;
  logic        [NUM_QUEUES-1:0][ QID_W-1:0] sq_cqid_q;
  ring_array_t                              cq_size;
  ring_array_t                              cq_size_q;
  logic        [NUM_QUEUES-1:0][BASE_W-1:0] cq_base;
  logic        [NUM_QUEUES-1:0][BASE_W-1:0] cq_base_q;
  logic        [NUM_QUEUES-1:0]             cq_ien;
  logic        [NUM_QUEUES-1:0]             cq_ien_q;
  logic        [NUM_QUEUES-1:0][ VEC_W-1:0] cq_vector;
  logic        [NUM_QUEUES-1:0][ VEC_W-1:0] cq_vector_q;

  always_ff @(posedge clk) begin
    first_q     <= 1'b0;
    sq_cqid_q   <= sq_cqid;
    cq_size_q   <= cq_size;
    cq_base_q   <= cq_base;
    cq_ien_q    <= cq_ien;
    cq_vector_q <= cq_vector;
  end

  assign rst_n     = !first_q;
  assign sq_cqid   = first_q ? cqid_choice : sq_cqid_q;
  assign cq_size   = first_q ? size_choice : cq_size_q;
  assign cq_base   = first_q ? base_choice : cq_base_q;
  assign cq_ien    = first_q ? ien_choice : cq_ien_q;
  assign cq_vector = first_q ? vector_choice : cq_vector_q;

  // The admin SQ posts to the admin CQ, and I/O SQs to I/O CQs.
  always_comb begin
    assume (sq_cqid[0] == '0);
    for (int q = 1; q < NUM_QUEUES; q++) begin
      assume ((sq_cqid[q] != '0) && ({1'b0, sq_cqid[q]} < (QID_W + 1)'(NUM_QUEUES)));
    end
    for (int c = 0; c < NUM_QUEUES; c++) begin
      assume (cq_size[c] != '0);
`ifdef SM_FORMAL_PROGRESS
      assume (cq_size[c] <= 10'(MAX_SIZE));
`endif
    end
  end

  function automatic logic [QID_W-1:0] cq_of(input logic [QID_W-1:0] sqid);
    return (sqid == '0) ? '0 : sq_cqid[sqid];
  endfunction

  function automatic logic [9:0] ring_add(input logic [9:0] index, input logic [9:0] count,
                                          input logic [9:0] size);
    logic [10:0] sum;
    sum = {1'b0, index} + {1'b0, count};
    return (sum > {1'b0, size}) ? 10'(sum - {1'b0, size} - 11'd1) : sum[9:0];
  endfunction

  function automatic logic [9:0] ring_gap(input logic [9:0] from, input logic [9:0] to,
                                          input logic [9:0] size);
    return (to >= from) ? to - from : 10'({1'b0, size} + 11'd1 - {1'b0, from - to});
  endfunction

  // UNIT
  logic queue_admin_cqe_ready;
  logic queue_recover_cqe_ready;
  ring_array_t cq_head;
  ring_array_t cq_tail;
  logic [NUM_QUEUES-1:0] cq_phase;
  logic base_rd_en;
  logic [QID_W-1:0] base_rd_addr;
  logic [BASE_W-1:0] base_rd_data;
  logic post_valid;
  logic [QID_W-1:0] post_cq;
  logic [9:0] post_tail;
  logic post_phase;
  logic queue_dma_wr_valid;
  sm_host_wr_req_t queue_dma_wr;
  logic queue_regs_msi_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ack_valid;  // acknowledgements, tags and interrupts are not part of the proof
  logic [QID_W-1:0] ack_sq;
  logic ack_has_tag;
  logic write_error;
  logic idle;
  logic queue_vector_tag_free_valid;
  logic [TAG_W-1:0] queue_vector_tag_free;
  logic irq_done_valid;
  logic [VEC_W-1:0] irq_done_vector;
  logic error_valid;
  sm_cqe_error_t error;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_queue_post u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .admin_queue_cqe_valid      (admin_queue_cqe_valid),
      .admin_queue_cqe            (admin_queue_cqe),
      .queue_admin_cqe_ready      (queue_admin_cqe_ready),
      .recover_queue_cqe_valid    (recover_queue_cqe_valid),
      .recover_queue_cqe          (recover_queue_cqe),
      .queue_recover_cqe_ready    (queue_recover_cqe_ready),
      .sq_cqid                    ((QUEUE_SLOTS * QID_W)'(sq_cqid)),
      .sq_head                    ((QUEUE_SLOTS * 10)'(sq_head)),
      .cq_size                    ((QUEUE_SLOTS * 10)'(cq_size)),
      .cq_head                    ((QUEUE_SLOTS * 10)'(cq_head)),
      .cq_tail                    ((QUEUE_SLOTS * 10)'(cq_tail)),
      .cq_phase                   (QUEUE_SLOTS'(cq_phase)),
      .cq_ien                     (QUEUE_SLOTS'(cq_ien)),
      .cq_vector                  ((QUEUE_SLOTS * VEC_W)'(cq_vector)),
      .base_rd_en                 (base_rd_en),
      .base_rd_addr               (base_rd_addr),
      .base_rd_data               (base_rd_data),
      .post_valid                 (post_valid),
      .post_cq                    (post_cq),
      .post_tail                  (post_tail),
      .post_phase                 (post_phase),
      .ack_valid                  (ack_valid),
      .ack_sq                     (ack_sq),
      .ack_has_tag                (ack_has_tag),
      .write_error                (write_error),
      .idle                       (idle),
      .irq_done_valid             (irq_done_valid),
      .irq_done_vector            (irq_done_vector),
      .error_valid                (error_valid),
      .error                      (error),
      .queue_dma_wr_valid         (queue_dma_wr_valid),
      .queue_dma_wr               (queue_dma_wr),
      .dma_queue_wr_ready         (dma_queue_wr_ready),
      .dma_queue_wr_ack_valid     (dma_queue_wr_ack_valid),
      .dma_queue_wr_ack_error     (dma_queue_wr_ack_error),
      .queue_vector_tag_free_valid(queue_vector_tag_free_valid),
      .queue_vector_tag_free      (queue_vector_tag_free),
      .regs_queue_msi_valid       (regs_queue_msi_valid),
      .regs_queue_msi             (regs_queue_msi),
      .queue_regs_msi_ready       (queue_regs_msi_ready)
  );

  // CQ CONTEXTS AND BASE ADDRESSES
  // As in sm_queue, a post moves the tail and phase, and the base RAM answers
  // one cycle after its read.
  ring_array_t                  context_tail_q;
  logic        [NUM_QUEUES-1:0] context_phase_q;
  logic        [    BASE_W-1:0] base_rd_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_tail_q  <= '0;
      context_phase_q <= '1;
    end else if (post_valid) begin
      context_tail_q[post_cq]  <= post_tail;
      context_phase_q[post_cq] <= post_phase;
    end
    if (base_rd_en) begin
      base_rd_data_q <= cq_base[base_rd_addr];
    end
  end

  assign cq_tail      = context_tail_q;
  assign cq_phase     = context_phase_q;
  assign base_rd_data = base_rd_data_q;

  // REFERENCE QUEUES
  // The slot and phase each CQ writes next, the host's head, and the count of
  // requests taken and written.
  ring_array_t                             ref_tail_q;
  logic        [NUM_QUEUES-1:0]            ref_phase_q;
  ring_array_t                             host_head_q;
  ring_array_t                             written;
  logic        [NUM_QUEUES-1:0][SEQ_W-1:0] taken_q;
  logic        [NUM_QUEUES-1:0][SEQ_W-1:0] done_q;
  logic        [NUM_QUEUES-1:0][SEQ_W-1:0] pending;

  // REQUESTS
  logic                                    admin_take;
  logic                                    recover_take;
  logic        [     QID_W-1:0]            admin_cq;
  logic        [     QID_W-1:0]            recover_cq;

  assign admin_take   = admin_queue_cqe_valid && queue_admin_cqe_ready;
  assign recover_take = recover_queue_cqe_valid && queue_recover_cqe_ready;
  assign admin_cq     = cq_of(admin_queue_cqe.sqid);
  assign recover_cq   = cq_of(recover_queue_cqe.sqid);

  // CQE WRITES
  // A write is placed in its CQ by the SQ ID it carries in DW2.
  logic                   cqe_write;
  logic [      QID_W-1:0] write_sq;
  logic [      QID_W-1:0] write_cq;
  logic [HOST_ADDR_W-1:0] expect_addr;

  assign cqe_write   = queue_dma_wr_valid && dma_queue_wr_ready && !queue_dma_wr.is_msi;
  assign write_sq    = queue_dma_wr.data[80+:QID_W];
  assign write_cq    = cq_of(write_sq);
  assign expect_addr = {cq_base[write_cq], 12'd0} + {50'd0, ref_tail_q[write_cq], 4'd0};

  always_comb begin
    for (int c = 0; c < NUM_QUEUES; c++) begin
      written[c] = ring_gap(host_head_q[c], ref_tail_q[c], cq_size[c]);
      pending[c] = taken_q[c] - done_q[c];
    end
  end

  assign cq_head = host_head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_tail_q  <= '0;
      ref_phase_q <= '1;
      host_head_q <= '0;
      taken_q     <= '0;
      done_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        host_head_q[c] <= ring_add(host_head_q[c], consume[c], cq_size[c]);
        taken_q[c] <= taken_q[c] + SEQ_W'(admin_take && (admin_cq == QID_W'(c)))
                    + SEQ_W'(recover_take && (recover_cq == QID_W'(c)));
      end
      if (cqe_write) begin
        ref_tail_q[write_cq] <= ring_add(ref_tail_q[write_cq], 10'd1, cq_size[write_cq]);
        if (ref_tail_q[write_cq] == cq_size[write_cq]) begin
          ref_phase_q[write_cq] <= !ref_phase_q[write_cq];
        end
        done_q[write_cq] <= done_q[write_cq] + 1'b1;
      end
    end
  end

  // WATCHED REQUEST
  // One request, picked freely when it is taken, is followed to its write.
  logic                    watch_armed_q;
  logic                    watch_done_q;
  logic        [QID_W-1:0] watch_cq_q;
  logic        [SEQ_W-1:0] watch_seq_q;
  sm_cqe_req_t             watch_req_q;
  logic        [AGE_W-1:0] watch_age_q;
  logic                    watch_write;

  assign watch_write = cqe_write && watch_armed_q && !watch_done_q && (write_cq == watch_cq_q)
                    && (done_q[write_cq] == watch_seq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_age_q   <= '0;
    end else begin
      if (!watch_armed_q && admin_take && watch_admin) begin
        watch_armed_q <= 1'b1;
        watch_cq_q    <= admin_cq;
        watch_seq_q   <= taken_q[admin_cq];
        watch_req_q   <= admin_queue_cqe;
      end else if (!watch_armed_q && recover_take && watch_recover) begin
        watch_armed_q <= 1'b1;
        watch_cq_q    <= recover_cq;
        watch_seq_q   <= taken_q[recover_cq];
        watch_req_q   <= recover_queue_cqe;
      end
      if (watch_write) begin
        watch_done_q <= 1'b1;
      end
      if (watch_armed_q && !watch_done_q && (watch_age_q != '1)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // INPUT CONTRACT
  // Valid and payload hold until taken. The admin unit completes admin
  // commands only, and sm_recover I/O commands only. The host consumes only
  // entries already written, and acknowledges only writes it has taken.
  logic                    admin_wait_q;
  sm_cqe_req_t             admin_held_q;
  logic                    recover_wait_q;
  sm_cqe_req_t             recover_held_q;
  logic                    msi_wait_q;
  sm_msi_t                 msi_held_q;
  logic        [SEQ_W+1:0] unacked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admin_wait_q   <= 1'b0;
      recover_wait_q <= 1'b0;
      msi_wait_q     <= 1'b0;
      unacked_q      <= '0;
    end else begin
      admin_wait_q <= admin_queue_cqe_valid && !queue_admin_cqe_ready;
      recover_wait_q <= recover_queue_cqe_valid && !queue_recover_cqe_ready;
      msi_wait_q <= regs_queue_msi_valid && !queue_regs_msi_ready;
      unacked_q      <= unacked_q + (SEQ_W + 2)'(queue_dma_wr_valid && dma_queue_wr_ready)
                      - (SEQ_W + 2)'(dma_queue_wr_ack_valid);
    end
    admin_held_q   <= admin_queue_cqe;
    recover_held_q <= recover_queue_cqe;
    msi_held_q     <= regs_queue_msi;
  end

  always_comb begin
    if (rst_n) begin
      if (admin_wait_q) begin
        assume (admin_queue_cqe_valid && (admin_queue_cqe == admin_held_q));
      end
      if (recover_wait_q) begin
        assume (recover_queue_cqe_valid && (recover_queue_cqe == recover_held_q));
      end
      if (msi_wait_q) begin
        assume (regs_queue_msi_valid && (regs_queue_msi == msi_held_q));
      end
      if (admin_queue_cqe_valid) begin
        assume (admin_queue_cqe.sqid == '0);
      end
      if (recover_queue_cqe_valid) begin
        assume ((recover_queue_cqe.sqid != '0) && ({1'b0, recover_queue_cqe.sqid} < (QID_W + 1)'(NUM_QUEUES)));
      end
      if (dma_queue_wr_ack_valid) begin
        assume (unacked_q != '0);
      end
      for (int c = 0; c < NUM_QUEUES; c++) begin
        assume (consume[c] <= written[c]);
      end
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        assume (consume[c] == '0);
      end
    end
  end

`ifdef SM_FORMAL_PROGRESS
  logic msi_last_q;  // a message was offered in the cycle before
  logic msi_write_q;  // a message took the write stage in the cycle before

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_last_q  <= 1'b0;
      msi_write_q <= 1'b0;
    end else begin
      msi_last_q  <= regs_queue_msi_valid;
      msi_write_q <= u_dut.take_msi;
    end
  end

  // PROGRESS CONTRACT
  // The host port takes every write and acknowledges it in the next cycle,
  // MSI-X messages never come back to back, and a request comes only with
  // room in its CQ, as the fetch credit promises. Progress does not depend
  // on the contents of a completion, so they are held at zero to keep the
  // proof small.
  always_comb begin
    if (rst_n) begin
      assume (dma_queue_wr_ready);
      assume (dma_queue_wr_ack_valid == (unacked_q != '0));
      assume (!(regs_queue_msi_valid && msi_last_q));
      assume ((admin_queue_cqe.cid == '0) && (admin_queue_cqe.status == '0) && (admin_queue_cqe.dw0 == '0)
              && (admin_queue_cqe.dw1 == '0) && (admin_queue_cqe.tag == '0));
      assume ((recover_queue_cqe.cid == '0) && (recover_queue_cqe.status == '0) && (recover_queue_cqe.dw0 == '0)
              && (recover_queue_cqe.dw1 == '0) && (recover_queue_cqe.tag == '0));
      assume ((regs_queue_msi == '0) && (sq_head == '0));
      if (admin_take) begin
        assume (10'(pending[admin_cq]) + written[admin_cq] < cq_size[admin_cq]);
      end
      if (recover_take) begin
        assume (10'(pending[recover_cq]) + written[recover_cq] < cq_size[recover_cq]);
      end
    end
  end
`endif

  // CQE CHECKS
  // Each write goes to the CQ's next slot with the CQ's current phase, which
  // flips when the tail wraps. It belongs to a request taken and not yet
  // written, and it never fills the CQ. The watched request is written in
  // its turn with its own contents.
  always_comb begin
    if (rst_n) begin
      if (cqe_write) begin
        assert ({1'b0, write_sq} < (QID_W + 1)'(NUM_QUEUES));
        assert (queue_dma_wr.addr == expect_addr);
        assert (queue_dma_wr.data[112] == ref_phase_q[write_cq]);
        assert (queue_dma_wr.nbytes == 5'd16);
        assert (pending[write_cq] != '0);
        assert (written[write_cq] < cq_size[write_cq]);
      end
      if (watch_write) begin
        assert (queue_dma_wr.data[111:96] == watch_req_q.cid);
        assert (queue_dma_wr.data[123:113] == watch_req_q.status);
        assert (queue_dma_wr.data[31:0] == watch_req_q.dw0);
        assert (queue_dma_wr.data[63:32] == watch_req_q.dw1);
        assert (write_sq == watch_req_q.sqid);
      end
      if (watch_armed_q) begin
        assert ({1'b0, watch_cq_q} < (QID_W + 1)'(NUM_QUEUES));
      end else begin
        assert (!watch_done_q && (watch_age_q == '0));
      end
      if (watch_armed_q && !watch_done_q) begin
        assert (SEQ_W'(watch_seq_q - done_q[watch_cq_q]) < pending[watch_cq_q]);
      end
    end
  end

  // PIPELINE INVARIANTS
  // The unit's stages are read by name so that induction can close. Every
  // request in flight sits in exactly one input queue entry or stage, in
  // order within its CQ. Stages that have posted hold the slot and phase the
  // reference gives them.
  localparam int NUM_STAGES = 8;
  localparam int STAGE_WRITE = 0;
  localparam int STAGE_BUILD = 1;
  localparam int STAGE_LOOK = 2;
  localparam int STAGE_REQ = 3;
  localparam int STAGE_ADMIN = 4;  // two entries
  localparam int STAGE_RECOVER = 6;  // two entries

  typedef struct packed {
    logic [QID_W-1:0]    sqid;
    logic [15:0]         cid;
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
  } entry_t;

  // The tag of a completion never reaches its CQE.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(input sm_cqe_req_t req);
    return '{sqid: req.sqid, cid: req.cid, status: req.status, dw0: req.dw0, dw1: req.dw1};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [NUM_STAGES-1:0]            stage_valid;
  entry_t      [NUM_STAGES-1:0]            stage_entry;
  logic        [NUM_STAGES-1:0][QID_W-1:0] stage_cq;
  logic        [NUM_STAGES-1:0][SEQ_W-1:0] stage_pos;
  logic        [NUM_QUEUES-1:0][SEQ_W-1:0] stage_count;
  ring_array_t                             posted;
  logic        [NUM_QUEUES-1:0]            posted_wrap;
  entry_t                                  watch_entry;
  logic        [     SEQ_W-1:0]            watch_pos;
  logic        [     QID_W-1:0]            build_cq;
  logic        [     QID_W-1:0]            write_stage_cq;
  logic                                    write_ahead;

  always_comb begin
    stage_valid[STAGE_WRITE] = u_dut.wr_valid_q && !u_dut.wr_q.is_msi;
    stage_entry[STAGE_WRITE] = '{
        sqid: u_dut.wr_q.data[80+:QID_W],
        cid: u_dut.wr_q.data[111:96],
        status: u_dut.wr_q.data[123:113],
        dw0: u_dut.wr_q.data[31:0],
        dw1: u_dut.wr_q.data[63:32]
    };
    stage_valid[STAGE_BUILD] = u_dut.build_valid_q;
    stage_entry[STAGE_BUILD] = entry_of(u_dut.build_req_q);
    stage_valid[STAGE_LOOK] = u_dut.look_valid_q;
    stage_entry[STAGE_LOOK] = entry_of(u_dut.look_req_q);
    stage_valid[STAGE_REQ] = u_dut.req_valid_q;
    stage_entry[STAGE_REQ] = entry_of(u_dut.req_q);
    for (int e = 0; e < 2; e++) begin
      stage_valid[STAGE_ADMIN+e] = u_dut.u_admin_in.count_q > 2'(e);
      stage_entry[STAGE_ADMIN+e] =
          entry_of(u_dut.u_admin_in.mem_q[u_dut.u_admin_in.rd_ptr_q^1'(e)]);
      stage_valid[STAGE_RECOVER+e] = u_dut.u_recover_in.count_q > 2'(e);
      stage_entry[STAGE_RECOVER+e] =
          entry_of(u_dut.u_recover_in.mem_q[u_dut.u_recover_in.rd_ptr_q^1'(e)]);
    end

    stage_count = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      stage_cq[s]  = cq_of(stage_entry[s].sqid);
      stage_pos[s] = stage_count[stage_cq[s]];
      if (stage_valid[s]) begin
        stage_count[stage_cq[s]] = stage_count[stage_cq[s]] + 1'b1;
      end
    end

    for (int c = 0; c < NUM_QUEUES; c++) begin
      posted[c] = 10'(stage_valid[STAGE_WRITE] && (stage_cq[STAGE_WRITE] == QID_W'(c)))
                + 10'(stage_valid[STAGE_BUILD] && (stage_cq[STAGE_BUILD] == QID_W'(c)));
      posted_wrap[c] = ({1'b0, ref_tail_q[c]} + {1'b0, posted[c]}) > {1'b0, cq_size[c]};
    end

    watch_entry    = entry_of(watch_req_q);
    watch_pos      = watch_seq_q - done_q[watch_cq_q];
    build_cq       = stage_cq[STAGE_BUILD];
    write_stage_cq = stage_cq[STAGE_WRITE];
    write_ahead    = stage_valid[STAGE_WRITE] && (write_stage_cq == build_cq);
  end

  always_comb begin
    if (rst_n) begin
      assert (u_dut.u_admin_in.count_q <= 2'd2);
      assert (u_dut.u_admin_in.wr_ptr_q == (u_dut.u_admin_in.rd_ptr_q ^ u_dut.u_admin_in.count_q[0]));
      assert (u_dut.u_recover_in.count_q <= 2'd2);
      assert (u_dut.u_recover_in.wr_ptr_q == (u_dut.u_recover_in.rd_ptr_q ^ u_dut.u_recover_in.count_q[0]));

      for (int s = 0; s < NUM_STAGES; s++) begin
        if (stage_valid[s]) begin
          assert ({1'b0, stage_entry[s].sqid} < (QID_W + 1)'(NUM_QUEUES));
          if ((s == STAGE_ADMIN) || (s == STAGE_ADMIN + 1)) begin
            assert (stage_entry[s].sqid == '0);
          end
          if ((s == STAGE_RECOVER) || (s == STAGE_RECOVER + 1)) begin
            assert (stage_entry[s].sqid != '0);
          end
          if (watch_armed_q && !watch_done_q && (stage_cq[s] == watch_cq_q) && (stage_pos[s] == watch_pos)) begin
            assert (stage_entry[s] == watch_entry);
          end
        end
      end

      for (int c = 0; c < NUM_QUEUES; c++) begin
        assert (pending[c] == stage_count[c]);
        assert (context_tail_q[c] == ring_add(ref_tail_q[c], posted[c], cq_size[c]));
        assert (context_phase_q[c] == (ref_phase_q[c] ^ posted_wrap[c]));
        assert ({1'b0, written[c]} + {1'b0, posted[c]} <= {1'b0, cq_size[c]});
        assert (ref_tail_q[c] <= cq_size[c]);
        assert (host_head_q[c] <= cq_size[c]);
      end

      if (u_dut.look_valid_q) begin
        assert (u_dut.look_cq_q == stage_cq[STAGE_LOOK]);
      end
      if (u_dut.build_valid_q) begin
        assert (u_dut.build_tail_q == ring_add(
            ref_tail_q[build_cq], 10'(write_ahead), cq_size[build_cq]
        ));
        assert (u_dut.build_phase_q == (ref_phase_q[build_cq]
                                        ^ (write_ahead && (ref_tail_q[build_cq] == cq_size[build_cq]))));
        assert (base_rd_data_q == cq_base[build_cq]);
      end
      if (stage_valid[STAGE_WRITE]) begin
        assert (u_dut.wr_q.addr == ({cq_base[write_stage_cq], 12'd0} + {50'd0, ref_tail_q[write_stage_cq], 4'd0}));
        assert (u_dut.wr_q.data[112] == ref_phase_q[write_stage_cq]);
        assert (u_dut.wr_q.nbytes == 5'd16);
      end
    end
  end

`ifdef SM_FORMAL_PROGRESS
  // PROGRESS
  // Every cycle without an MSI-X message moves each stage, and a message,
  // which waits a cycle in its own register, takes the write stage at most
  // every other cycle. The watched request still needs a known number of
  // such moves: one a stage down to the write stage, and from an input
  // queue the takes of the entries ahead of it, as the two queues
  // alternate. Twice that number, less one right after a message, bounds
  // the cycles it has left.
  logic [4:0] watch_moves;
  logic [AGE_W:0] watch_budget;

  always_comb begin
    watch_moves = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage_valid[s] && (stage_cq[s] == watch_cq_q) && (stage_pos[s] == watch_pos)) begin
        if (s < STAGE_ADMIN) begin
          watch_moves = 5'(s);
        end else if (s < STAGE_RECOVER) begin
          watch_moves = 5'd4 + 5'(2 * (s - STAGE_ADMIN)) + 5'(u_dut.last_admin_q);
        end else begin
          watch_moves = 5'd4 + 5'(2 * (s - STAGE_RECOVER)) + 5'(!u_dut.last_admin_q);
        end
      end
    end
    watch_budget = (AGE_W + 1)'(watch_age_q) + (AGE_W + 1)'({watch_moves, 1'b0}) - (AGE_W + 1)'(msi_write_q);
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        assert ({1'b0, written[c]} + 11'(pending[c]) <= {1'b0, cq_size[c]});
      end
      assert (unacked_q + (SEQ_W + 2)'(u_dut.wr_valid_q) == (SEQ_W + 2)'(u_dut.u_ack.count_q));
      assert (u_dut.u_ack.count_q <= 5'd2);
      assert (u_dut.msi_valid_q == msi_last_q);
      if (msi_write_q) begin
        assert (u_dut.wr_valid_q && u_dut.wr_q.is_msi && !u_dut.msi_valid_q);
      end
      if (watch_armed_q && !watch_done_q) begin
        assert (watch_age_q <= AGE_W'(PROGRESS_BOUND));
        assert (watch_budget <= (AGE_W + 1)'(PROGRESS_BOUND));
      end
    end
  end
`endif

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (cqe_write && (ref_tail_q[write_cq] == cq_size[write_cq]) && (write_cq != '0));
      cover (watch_write && watch_done_q == 1'b0 && (watch_cq_q != '0) && (watch_seq_q == SEQ_W'(2)));
    end
  end

endmodule
