// Queue contexts, SQ fetch arbitration and CQ posting.
module sm_queue
  import sm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Scan and pad start are for other units. Completions are never
    // dropped, because every fetched command holds a free entry of its CQ.
    // CC.MPS is ignored because CAP allows 4 KiB pages only.
    input sm_ctrl_t            regs_all_ctrl,
    input sm_admin_queue_cfg_t regs_all_admin_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // DOORBELLS AND INTERRUPTS
    input logic regs_queue_db_valid,
    input sm_doorbell_t regs_queue_db,
    output logic queue_regs_db_ready,
    output logic queue_regs_irq_valid,
    output logic [VEC_W-1:0] queue_regs_irq_vector,
    input logic regs_queue_irq_ready,
    input logic [NUM_VECTORS-1:0] regs_queue_vector_mask,
    input logic regs_queue_function_mask,
    output logic [NUM_VECTORS-1:0] queue_regs_pending,
    input logic regs_queue_msi_valid,
    input sm_msi_t regs_queue_msi,
    output logic queue_regs_msi_ready,
    output logic queue_regs_idle,
    output logic queue_regs_fatal,  // SQE fetch or CQE write failed on the host port

    // HOST MEMORY
    output logic            queue_dma_rd_valid,
    output sm_host_rd_req_t queue_dma_rd,
    input  logic            dma_queue_rd_ready,
    input  logic            dma_queue_rsp_valid,
    input  sm_host_rd_rsp_t dma_queue_rsp,
    output logic            queue_dma_rsp_ready,
    output logic            queue_dma_wr_valid,
    output sm_host_wr_req_t queue_dma_wr,
    input  logic            dma_queue_wr_ready,
    input  logic            dma_queue_wr_ack_valid,
    input  logic            dma_queue_wr_ack_error,

    // COMMANDS
    output logic                queue_vector_cmd_valid,
    output sm_sqe_t             queue_vector_cmd,
    input  logic                vector_queue_cmd_ready,
    output logic                queue_vector_tag_free_valid,
    output logic    [TAG_W-1:0] queue_vector_tag_free,
    output logic                queue_vector_abort_sq_valid,
    output logic    [QID_W-1:0] queue_vector_abort_sq,
    input  logic                vector_queue_abort_sq_done,
    output logic                queue_admin_cmd_valid,
    output sm_sqe_t             queue_admin_cmd,
    input  logic                admin_queue_cmd_ready,

    // COMPLETIONS
    input  logic        admin_queue_cqe_valid,
    input  sm_cqe_req_t admin_queue_cqe,
    output logic        queue_admin_cqe_ready,
    input  logic        recover_queue_cqe_valid,
    input  sm_cqe_req_t recover_queue_cqe,
    output logic        queue_recover_cqe_ready,

    // QUEUE MANAGEMENT
    input logic admin_queue_qop_valid,
    input sm_qop_t admin_queue_qop,
    output logic queue_admin_qop_ready,
    output logic queue_admin_qop_done_valid,
    output logic [STATUS_W-1:0] queue_admin_qop_status,
    input sm_arb_cfg_t admin_queue_arb,
    input sm_coal_cfg_t admin_queue_coal,
    input logic [NUM_VECTORS-1:0] admin_queue_coal_off,  // coalescing disabled per vector

    // ERROR INFORMATION
    output logic          queue_log_db_error_valid,
    output sm_db_error_t  queue_log_db_error,
    output logic          queue_log_cqe_error_valid,
    output sm_cqe_error_t queue_log_cqe_error
);

  localparam int BASE_W = 52;  // queue base address bits [63:12]
  localparam int INFLIGHT_W = TAG_W + 1;

  // SQ CONTEXTS
  logic [NUM_QUEUES-1:0] sq_valid_q;
  logic [NUM_QUEUES-1:0] sq_deleting_q;
  logic [NUM_QUEUES-1:0][9:0] sq_size_q;
  logic [NUM_QUEUES-1:0][9:0] sq_fetch_q;  // next entry to request
  logic [NUM_QUEUES-1:0][9:0] sq_head_q;  // next entry to arrive
  logic [NUM_QUEUES-1:0][9:0] sq_tail_q;
  logic [NUM_QUEUES-1:0][QID_W-1:0] sq_cqid_q;
  logic [NUM_QUEUES-1:0][1:0] sq_prio_q;
  logic [NUM_QUEUES-1:0][INFLIGHT_W-1:0] sq_inflight_q;  // fetched, CQE not yet acknowledged

  // CQ CONTEXTS
  logic [NUM_QUEUES-1:0] cq_valid_q;
  logic [NUM_QUEUES-1:0][9:0] cq_size_q;
  logic [NUM_QUEUES-1:0][9:0] cq_head_q;
  logic [NUM_QUEUES-1:0][9:0] cq_tail_q;
  logic [NUM_QUEUES-1:0] cq_phase_q;
  logic [NUM_QUEUES-1:0] cq_ien_q;
  logic [NUM_QUEUES-1:0][VEC_W-1:0] cq_vector_q;
  logic [NUM_QUEUES-1:0][9:0] cq_credit_q;  // free entries not promised to a command
  logic [NUM_QUEUES-1:0][QID_W-1:0] cq_sqs_q;  // SQs attached

  logic [TAG_W:0] tag_credit_q;

  // CONTEXT COPIES
  // Units read the contexts through copies padded with zeros to QUEUE_SLOTS
  // entries, so that an index of QID_W bits never passes an array's end.
  logic [QUEUE_SLOTS-1:0] sq_valid_span;
  logic [QUEUE_SLOTS-1:0] sq_open_span;
  logic [QUEUE_SLOTS-1:0][9:0] sq_size_span;
  logic [QUEUE_SLOTS-1:0][9:0] sq_fetch_span;
  logic [QUEUE_SLOTS-1:0][9:0] sq_head_span;
  logic [QUEUE_SLOTS-1:0][9:0] sq_tail_span;
  logic [QUEUE_SLOTS-1:0][QID_W-1:0] sq_cqid_span;
  logic [QUEUE_SLOTS-1:0] cq_valid_span;
  logic [QUEUE_SLOTS-1:0] cq_has_credit_span;
  logic [QUEUE_SLOTS-1:0][9:0] cq_size_span;
  logic [QUEUE_SLOTS-1:0][9:0] cq_head_span;
  logic [QUEUE_SLOTS-1:0][9:0] cq_tail_span;
  logic [QUEUE_SLOTS-1:0] cq_phase_span;
  logic [QUEUE_SLOTS-1:0] cq_ien_span;
  logic [QUEUE_SLOTS-1:0][VEC_W-1:0] cq_vector_span;
  logic [QUEUE_SLOTS-1:0][9:0] cq_credit_span;

  // CONTROL
  logic enabled_q;
  logic admin_load;
  logic clear;
  logic arb_clear;  // arbiter rounds held at reset
  logic fatal_q;
  logic fatal_report_q;
  logic fetch_enable;
  logic admin_pending_q;
  logic [1:0] admin_cool_q;
  logic admin_ok;
  logic idle_q;

  // BASE ADDRESS RAMS
  logic sq_base_wr_en;
  logic [QID_W-1:0] sq_base_wr_addr;
  logic [BASE_W-1:0] sq_base_wr_data;
  logic sq_base_rd_en;
  logic [QID_W-1:0] sq_base_rd_addr;
  logic [BASE_W-1:0] sq_base_rd_data;
  logic cq_base_wr_en;
  logic [QID_W-1:0] cq_base_wr_addr;
  logic [BASE_W-1:0] cq_base_wr_data;
  logic cq_base_rd_en;
  logic [QID_W-1:0] cq_base_rd_addr;
  logic [BASE_W-1:0] cq_base_rd_data;

  // ARBITER AND FETCH
  logic [NUM_QUEUES-1:0] sq_open;
  logic [NUM_QUEUES-1:0] sq_ready;
  logic [NUM_QUEUES-1:0] cq_has_credit;
  logic [NUM_QUEUES-1:0] busy;
  logic advance;
  logic winner_valid;
  logic [QID_W-1:0] winner_index;
  logic [2:0] winner_class;
  logic [2:0] winner_limit;
  logic issue_valid;
  logic [QID_W-1:0] issue_sq;
  logic [2:0] issue_count;
  logic issued_valid;
  logic [QID_W-1:0] issued_sq;
  logic [QID_W-1:0] issued_cq;
  logic [2:0] issued_count;
  logic [9:0] issued_fetch;
  logic refund_valid;
  logic [2:0] refund_class;
  logic [2:0] refund_count;
  logic grant_pending;
  logic receive_valid;
  logic [QID_W-1:0] receive_sq;
  logic receive_error;
  logic [QID_W-1:0] receive_cq;
  logic receive_fail;
  logic admin_taken;
  logic fetch_quiet;

  // POSTING
  logic post_valid;
  logic [QID_W-1:0] post_cq;
  logic [9:0] post_tail;
  logic post_phase;
  logic ack_valid;
  logic [QID_W-1:0] ack_sq;
  logic ack_has_tag;
  logic write_error;
  logic post_idle;
  logic irq_done_valid;
  logic [VEC_W-1:0] irq_done_vector;
  logic irq_idle;

  // DOORBELLS
  logic apply_sq;
  logic apply_cq;
  logic [QID_W-1:0] apply_index;
  logic [9:0] apply_value;
  logic [9:0] apply_delta;

  // QUEUE OPERATIONS
  /* verilator lint_off UNUSEDSIGNAL */
  sm_qop_t qop;  // the operation kind is only read inside u_qop
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QID_W-1:0] qop_index;
  logic create_sq;
  logic create_cq;
  logic remove_sq;
  logic remove_cq;
  logic [QID_W-1:0] remove_sq_cq;
  logic mark_deleting;
  logic hold;

  // CONTROL
  // The admin queue is loaded when the controller is enabled, and every
  // queue is forgotten when the disable drain is over.
  assign admin_load = regs_all_ctrl.enabled && !enabled_q;
  assign clear      = regs_all_ctrl.queues_clear;
  assign arb_clear  = !enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q       <= 1'b0;
      fatal_q         <= 1'b0;
      fatal_report_q  <= 1'b0;
      admin_pending_q <= 1'b0;
      admin_cool_q    <= '0;
    end else begin
      enabled_q      <= regs_all_ctrl.enabled;
      fatal_report_q <= receive_fail || write_error;
      if (clear) begin
        fatal_q <= 1'b0;
      end else if (receive_fail || write_error) begin
        fatal_q <= 1'b1;
      end

      // sm_admin drops its ready a cycle after it takes a command, so the
      // next admin fetch waits two cycles before it trusts the ready again.
      if (issue_valid && (issue_sq == '0)) begin
        admin_pending_q <= 1'b1;
      end else if (admin_taken || (receive_fail && (receive_sq == '0))) begin
        admin_pending_q <= 1'b0;
      end
      if (admin_taken) begin
        admin_cool_q <= 2'd2;
      end else if (admin_cool_q != '0) begin
        admin_cool_q <= admin_cool_q - 1'b1;
      end
    end
  end

  // A fatal host error stops fetching until the controller is reset.
  assign fetch_enable       = regs_all_ctrl.fetch && !hold && !fatal_q;
  assign admin_ok           = admin_queue_cmd_ready && !admin_pending_q && (admin_cool_q == '0);
  assign receive_fail       = receive_valid && receive_error;

  // CONTEXT COPIES
  assign sq_valid_span      = QUEUE_SLOTS'(sq_valid_q);
  assign sq_open_span       = QUEUE_SLOTS'(sq_open);
  assign sq_size_span       = (QUEUE_SLOTS * 10)'(sq_size_q);
  assign sq_fetch_span      = (QUEUE_SLOTS * 10)'(sq_fetch_q);
  assign sq_head_span       = (QUEUE_SLOTS * 10)'(sq_head_q);
  assign sq_tail_span       = (QUEUE_SLOTS * 10)'(sq_tail_q);
  assign sq_cqid_span       = (QUEUE_SLOTS * QID_W)'(sq_cqid_q);
  assign cq_valid_span      = QUEUE_SLOTS'(cq_valid_q);
  assign cq_has_credit_span = QUEUE_SLOTS'(cq_has_credit);
  assign cq_size_span       = (QUEUE_SLOTS * 10)'(cq_size_q);
  assign cq_head_span       = (QUEUE_SLOTS * 10)'(cq_head_q);
  assign cq_tail_span       = (QUEUE_SLOTS * 10)'(cq_tail_q);
  assign cq_phase_span      = QUEUE_SLOTS'(cq_phase_q);
  assign cq_ien_span        = QUEUE_SLOTS'(cq_ien_q);
  assign cq_vector_span     = (QUEUE_SLOTS * VEC_W)'(cq_vector_q);
  assign cq_credit_span     = (QUEUE_SLOTS * 10)'(cq_credit_q);

  // FETCH ELIGIBILITY
  always_comb begin
    for (int c = 0; c < NUM_QUEUES; c++) begin
      cq_has_credit[c] = (cq_credit_q[c] != '0);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_open[q] = sq_valid_q[q] && !sq_deleting_q[q];
      sq_ready[q] = sq_open[q] && (sq_fetch_q[q] != sq_tail_q[q]) && cq_has_credit_span[sq_cqid_q[q]]
                 && ((q == 0) ? admin_ok : (tag_credit_q != '0));
    end
  end

  sm_queue_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (arb_clear),
      .ams          (regs_all_admin_cfg.ams),
      .weight_high  (admin_queue_arb.weight_high),
      .weight_medium(admin_queue_arb.weight_medium),
      .weight_low   (admin_queue_arb.weight_low),
      .burst        (admin_queue_arb.burst),
      .sq_ready     (sq_ready),
      .sq_prio      (sq_prio_q),
      .busy         (busy),
      .grant_enable (fetch_enable),
      .advance      (advance),
      .grant_pending(grant_pending),
      .refund_valid (refund_valid),
      .refund_class (refund_class),
      .refund_count (refund_count),
      .winner_valid (winner_valid),
      .winner_index (winner_index),
      .winner_class (winner_class),
      .winner_limit (winner_limit)
  );

  // SQE FETCH
  sm_queue_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .winner_valid          (winner_valid),
      .winner_index          (winner_index),
      .winner_class          (winner_class),
      .winner_limit          (winner_limit),
      .advance               (advance),
      .busy                  (busy),
      .sq_size               (sq_size_span),
      .sq_fetch              (sq_fetch_span),
      .sq_tail               (sq_tail_span),
      .sq_cqid               (sq_cqid_span),
      .sq_open               (sq_open_span),
      .cq_credit             (cq_credit_span),
      .tag_credit            (tag_credit_q),
      .admin_ok              (admin_ok),
      .fetch_enable          (fetch_enable),
      .base_rd_en            (sq_base_rd_en),
      .base_rd_addr          (sq_base_rd_addr),
      .base_rd_data          (sq_base_rd_data),
      .issue_valid           (issue_valid),
      .issue_sq              (issue_sq),
      .issue_count           (issue_count),
      .issued_valid          (issued_valid),
      .issued_sq             (issued_sq),
      .issued_cq             (issued_cq),
      .issued_count          (issued_count),
      .issued_fetch          (issued_fetch),
      .refund_valid          (refund_valid),
      .refund_class          (refund_class),
      .refund_count          (refund_count),
      .grant_pending         (grant_pending),
      .receive_valid         (receive_valid),
      .receive_sq            (receive_sq),
      .receive_error         (receive_error),
      .admin_taken           (admin_taken),
      .quiet                 (fetch_quiet),
      .queue_dma_rd_valid    (queue_dma_rd_valid),
      .queue_dma_rd          (queue_dma_rd),
      .dma_queue_rd_ready    (dma_queue_rd_ready),
      .dma_queue_rsp_valid   (dma_queue_rsp_valid),
      .dma_queue_rsp         (dma_queue_rsp),
      .queue_dma_rsp_ready   (queue_dma_rsp_ready),
      .queue_vector_cmd_valid(queue_vector_cmd_valid),
      .queue_vector_cmd      (queue_vector_cmd),
      .vector_queue_cmd_ready(vector_queue_cmd_ready),
      .queue_admin_cmd_valid (queue_admin_cmd_valid),
      .queue_admin_cmd       (queue_admin_cmd),
      .admin_queue_cmd_ready (admin_queue_cmd_ready)
  );

  // CQE POSTING
  sm_queue_post u_post (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .admin_queue_cqe_valid      (admin_queue_cqe_valid),
      .admin_queue_cqe            (admin_queue_cqe),
      .queue_admin_cqe_ready      (queue_admin_cqe_ready),
      .recover_queue_cqe_valid    (recover_queue_cqe_valid),
      .recover_queue_cqe          (recover_queue_cqe),
      .queue_recover_cqe_ready    (queue_recover_cqe_ready),
      .sq_cqid                    (sq_cqid_span),
      .sq_head                    (sq_head_span),
      .cq_size                    (cq_size_span),
      .cq_head                    (cq_head_span),
      .cq_tail                    (cq_tail_span),
      .cq_phase                   (cq_phase_span),
      .cq_ien                     (cq_ien_span),
      .cq_vector                  (cq_vector_span),
      .base_rd_en                 (cq_base_rd_en),
      .base_rd_addr               (cq_base_rd_addr),
      .base_rd_data               (cq_base_rd_data),
      .post_valid                 (post_valid),
      .post_cq                    (post_cq),
      .post_tail                  (post_tail),
      .post_phase                 (post_phase),
      .ack_valid                  (ack_valid),
      .ack_sq                     (ack_sq),
      .ack_has_tag                (ack_has_tag),
      .write_error                (write_error),
      .idle                       (post_idle),
      .irq_done_valid             (irq_done_valid),
      .irq_done_vector            (irq_done_vector),
      .error_valid                (queue_log_cqe_error_valid),
      .error                      (queue_log_cqe_error),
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

  // INTERRUPT COALESCING
  // A disable or an abrupt shutdown signals every count at once, so that no
  // completion of the drain waits for a timer.
  sm_queue_irq u_irq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .coal                 (admin_queue_coal),
      .coal_off             (admin_queue_coal_off),
      .flush                (regs_all_ctrl.cancel || !regs_all_ctrl.enabled),
      .vector_mask          (regs_queue_vector_mask),
      .function_mask        (regs_queue_function_mask),
      .done_valid           (irq_done_valid),
      .done_vector          (irq_done_vector),
      .queue_regs_irq_valid (queue_regs_irq_valid),
      .queue_regs_irq_vector(queue_regs_irq_vector),
      .regs_queue_irq_ready (regs_queue_irq_ready),
      .pending              (queue_regs_pending),
      .idle                 (irq_idle)
  );

  // BASE ADDRESSES
  sm_ram_1r1w #(
      .DEPTH(QUEUE_SLOTS),
      .WIDTH(BASE_W)
  ) u_sq_base (
      .clk    (clk),
      .rd_en  (sq_base_rd_en),
      .rd_addr(sq_base_rd_addr),
      .rd_data(sq_base_rd_data),
      .wr_en  (sq_base_wr_en),
      .wr_addr(sq_base_wr_addr),
      .wr_data(sq_base_wr_data)
  );

  sm_ram_1r1w #(
      .DEPTH(QUEUE_SLOTS),
      .WIDTH(BASE_W)
  ) u_cq_base (
      .clk    (clk),
      .rd_en  (cq_base_rd_en),
      .rd_addr(cq_base_rd_addr),
      .rd_data(cq_base_rd_data),
      .wr_en  (cq_base_wr_en),
      .wr_addr(cq_base_wr_addr),
      .wr_data(cq_base_wr_data)
  );

  assign sq_base_wr_en   = admin_load || create_sq;
  assign sq_base_wr_addr = admin_load ? '0 : qop.qid;
  assign sq_base_wr_data = admin_load ? regs_all_admin_cfg.asq[63:12] : qop.base[63:12];
  assign cq_base_wr_en   = admin_load || create_cq;
  assign cq_base_wr_addr = admin_load ? '0 : qop.qid;
  assign cq_base_wr_data = admin_load ? regs_all_admin_cfg.acq[63:12] : qop.base[63:12];

  // DOORBELL CHECK
  sm_queue_db u_db (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_queue_db_valid     (regs_queue_db_valid),
      .regs_queue_db           (regs_queue_db),
      .queue_regs_db_ready     (queue_regs_db_ready),
      .sq_valid                (sq_valid_span),
      .cq_valid                (cq_valid_span),
      .sq_size                 (sq_size_span),
      .cq_size                 (cq_size_span),
      .cq_head                 (cq_head_span),
      .cq_tail                 (cq_tail_span),
      .apply_sq                (apply_sq),
      .apply_cq                (apply_cq),
      .apply_index             (apply_index),
      .apply_value             (apply_value),
      .apply_delta             (apply_delta),
      .queue_log_db_error_valid(queue_log_db_error_valid),
      .queue_log_db_error      (queue_log_db_error)
  );

  // QUEUE OPERATIONS
  sm_queue_qop u_qop (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .qop_valid                  (admin_queue_qop_valid),
      .qop_in                     (admin_queue_qop),
      .qop_ready                  (queue_admin_qop_ready),
      .done_valid                 (queue_admin_qop_done_valid),
      .done_status                (queue_admin_qop_status),
      .iosqes                     (regs_all_admin_cfg.iosqes),
      .iocqes                     (regs_all_admin_cfg.iocqes),
      .sq_valid                   (sq_valid_q),
      .cq_valid                   (cq_valid_q),
      .sq_cqid                    (sq_cqid_q),
      .cq_sqs                     (cq_sqs_q),
      .sq_inflight                (sq_inflight_q),
      .fetch_quiet                (fetch_quiet),
      .qop                        (qop),
      .qop_index                  (qop_index),
      .create_sq                  (create_sq),
      .create_cq                  (create_cq),
      .remove_sq                  (remove_sq),
      .remove_cq                  (remove_cq),
      .remove_sq_cq               (remove_sq_cq),
      .mark_deleting              (mark_deleting),
      .hold                       (hold),
      .queue_vector_abort_sq_valid(queue_vector_abort_sq_valid),
      .queue_vector_abort_sq      (queue_vector_abort_sq),
      .vector_queue_abort_sq_done (vector_queue_abort_sq_done)
  );

  // TAG CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credit_q <= (TAG_W + 1)'(NUM_TAGS);
    end else begin
      tag_credit_q <= tag_credit_q
                    - ((issue_valid && (issue_sq != '0)) ? (TAG_W + 1)'(issue_count) : '0)
                    + (TAG_W + 1)'(ack_valid && ack_has_tag)
                    + (TAG_W + 1)'(receive_fail && (receive_sq != '0));
    end
  end

  // SQ STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q    <= '0;
      sq_deleting_q <= '0;
      sq_size_q     <= '0;
      sq_fetch_q    <= '0;
      sq_head_q     <= '0;
      sq_tail_q     <= '0;
      sq_cqid_q     <= '0;
      sq_prio_q     <= '0;
      sq_inflight_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sq_inflight_q[q] <= sq_inflight_q[q]
                          + ((issued_valid && (issued_sq == QID_W'(q))) ? INFLIGHT_W'(issued_count) : '0)
                          - INFLIGHT_W'(ack_valid && (ack_sq == QID_W'(q)))
                          - INFLIGHT_W'(receive_fail && (receive_sq == QID_W'(q)));
        if (issued_valid && (issued_sq == QID_W'(q))) begin
          sq_fetch_q[q] <= issued_fetch;
        end
        if (receive_valid && (receive_sq == QID_W'(q))) begin
          sq_head_q[q] <= (sq_head_q[q] == sq_size_q[q]) ? '0 : sq_head_q[q] + 1'b1;
        end
        if (apply_sq && (apply_index == QID_W'(q))) begin
          sq_tail_q[q] <= apply_value;
        end
        if (mark_deleting && (qop_index == QID_W'(q))) begin
          sq_deleting_q[q] <= 1'b1;
        end
        if (remove_sq && (qop_index == QID_W'(q))) begin
          sq_valid_q[q]    <= 1'b0;
          sq_deleting_q[q] <= 1'b0;
        end
        if (create_sq && (qop.qid == QID_W'(q))) begin
          sq_valid_q[q] <= 1'b1;
          sq_size_q[q]  <= qop.size;
          sq_fetch_q[q] <= '0;
          sq_head_q[q]  <= '0;
          sq_tail_q[q]  <= '0;
          sq_cqid_q[q]  <= qop.cqid;
          sq_prio_q[q]  <= qop.prio;
        end
      end

      if (admin_load) begin
        sq_valid_q[0] <= 1'b1;
        sq_size_q[0]  <= regs_all_admin_cfg.asqs[9:0];
        sq_fetch_q[0] <= '0;
        sq_head_q[0]  <= '0;
        sq_tail_q[0]  <= '0;
        sq_cqid_q[0]  <= '0;
        sq_prio_q[0]  <= '0;
      end

      if (clear) begin
        sq_valid_q    <= '0;
        sq_deleting_q <= '0;
      end
    end
  end

  // CQ STATE
  // Credit is the room a CQ has left for commands not yet fetched. Fetches
  // take it, head doorbells return what the host consumed, and a failed SQE
  // gives back the entry it held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_valid_q  <= '0;
      cq_size_q   <= '0;
      cq_head_q   <= '0;
      cq_tail_q   <= '0;
      cq_phase_q  <= '0;
      cq_ien_q    <= '0;
      cq_vector_q <= '0;
      cq_credit_q <= '0;
      cq_sqs_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        cq_credit_q[c] <= cq_credit_q[c]
                        - ((issued_valid && (issued_cq == QID_W'(c))) ? 10'(issued_count) : '0)
                        + ((apply_cq && (apply_index == QID_W'(c))) ? apply_delta : '0)
                        + 10'(receive_fail && (receive_cq == QID_W'(c)));
        if (post_valid && (post_cq == QID_W'(c))) begin
          cq_tail_q[c]  <= post_tail;
          cq_phase_q[c] <= post_phase;
        end
        if (apply_cq && (apply_index == QID_W'(c))) begin
          cq_head_q[c] <= apply_value;
        end
        if (create_sq && (qop.cqid == QID_W'(c))) begin
          cq_sqs_q[c] <= cq_sqs_q[c] + 1'b1;
        end
        if (remove_sq && (remove_sq_cq == QID_W'(c))) begin
          cq_sqs_q[c] <= cq_sqs_q[c] - 1'b1;
        end
        if (remove_cq && (qop.qid == QID_W'(c))) begin
          cq_valid_q[c] <= 1'b0;
        end
        if (create_cq && (qop.qid == QID_W'(c))) begin
          cq_valid_q[c]  <= 1'b1;
          cq_size_q[c]   <= qop.size;
          cq_head_q[c]   <= '0;
          cq_tail_q[c]   <= '0;
          cq_phase_q[c]  <= 1'b1;
          cq_ien_q[c]    <= qop.ien;
          cq_vector_q[c] <= qop.vector;
          cq_credit_q[c] <= qop.size;
          cq_sqs_q[c]    <= '0;
        end
      end

      if (admin_load) begin
        cq_valid_q[0]  <= 1'b1;
        cq_size_q[0]   <= regs_all_admin_cfg.acqs[9:0];
        cq_head_q[0]   <= '0;
        cq_tail_q[0]   <= '0;
        cq_phase_q[0]  <= 1'b1;
        cq_ien_q[0]    <= 1'b1;
        cq_vector_q[0] <= '0;
        cq_credit_q[0] <= regs_all_admin_cfg.acqs[9:0];
        cq_sqs_q[0]    <= QID_W'(1);
      end

      if (clear) begin
        cq_valid_q <= '0;
        cq_sqs_q   <= '0;
      end
    end
  end

  assign receive_cq = sq_cqid_span[receive_sq];

  // IDLE
  // Admin commands count only during a drain, because parked event requests
  // stay in flight through a normal shutdown. A drain completes them, and
  // their entries must be posted before the queues are cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= (sq_inflight_q[NUM_QUEUES-1:1] == '0) && (!regs_all_ctrl.cancel || (sq_inflight_q[0] == '0))
             && fetch_quiet && post_idle && irq_idle && !regs_queue_msi_valid;
    end
  end

  assign queue_regs_idle  = idle_q;
  assign queue_regs_fatal = fatal_report_q;

endmodule
