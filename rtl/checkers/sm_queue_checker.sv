// Handshake rules and queue invariants of sm_queue.
module sm_queue_checker
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PORT HANDSHAKES
    input logic                        regs_queue_db_valid,
    input sm_doorbell_t                regs_queue_db,
    input logic                        queue_regs_db_ready,
    input logic                        queue_regs_irq_valid,
    input logic            [VEC_W-1:0] queue_regs_irq_vector,
    input logic                        regs_queue_irq_ready,
    input logic                        regs_queue_msi_valid,
    input sm_msi_t                     regs_queue_msi,
    input logic                        queue_regs_msi_ready,
    input logic                        queue_dma_rd_valid,
    input sm_host_rd_req_t             queue_dma_rd,
    input logic                        dma_queue_rd_ready,
    input logic                        dma_queue_rsp_valid,
    input sm_host_rd_rsp_t             dma_queue_rsp,
    input logic                        queue_dma_rsp_ready,
    input logic                        queue_dma_wr_valid,
    input sm_host_wr_req_t             queue_dma_wr,
    input logic                        dma_queue_wr_ready,
    input logic                        queue_vector_cmd_valid,
    input sm_sqe_t                     queue_vector_cmd,
    input logic                        vector_queue_cmd_ready,
    input logic                        queue_admin_cmd_valid,
    input sm_sqe_t                     queue_admin_cmd,
    input logic                        admin_queue_cmd_ready,
    input logic                        admin_queue_cqe_valid,
    input sm_cqe_req_t                 admin_queue_cqe,
    input logic                        queue_admin_cqe_ready,
    input logic                        recover_queue_cqe_valid,
    input sm_cqe_req_t                 recover_queue_cqe,
    input logic                        queue_recover_cqe_ready,
    input logic                        admin_queue_qop_valid,
    input sm_qop_t                     admin_queue_qop,
    input logic                        queue_admin_qop_ready,
    input logic                        queue_admin_qop_done_valid,
    input logic                        dma_queue_wr_ack_valid,

    // INTERNAL STATE
    input logic                           queues_clear,
    input logic                           fetch,
    input logic                           queue_regs_idle,
    input logic [       TAG_W:0]          tag_credit,
    input logic [NUM_QUEUES-1:0]          sq_valid,
    input logic [NUM_QUEUES-1:0][    9:0] sq_size,
    input logic [NUM_QUEUES-1:0][    9:0] sq_fetch,
    input logic [NUM_QUEUES-1:0][    9:0] sq_head,
    input logic [NUM_QUEUES-1:0][TAG_W:0] sq_inflight,
    input logic [NUM_QUEUES-1:0]          cq_valid,
    input logic [NUM_QUEUES-1:0][    9:0] cq_size,
    input logic [NUM_QUEUES-1:0][    9:0] cq_head,
    input logic [NUM_QUEUES-1:0][    9:0] cq_tail,
    input logic [NUM_QUEUES-1:0][    9:0] cq_credit,
    input logic                           issue_valid,
    input logic [     QID_W-1:0]          issue_sq,
    input logic [           2:0]          issue_count,
    input logic                           post_valid,
    input logic [     QID_W-1:0]          post_cq,
    input logic [           9:0]          post_tail,
    input logic                           ack_pending,
    input logic                           look_full,

    // PORT REGISTERS
    input logic msi_held,  // an MSI-X message waits for the write stage
    input logic msi_write,  // and takes it
    input logic cqe_load,  // a CQE takes the write stage
    input logic sqe_held,
    input logic sqe_end,
    input logic fatal_event,
    input logic queue_regs_fatal,

    // POSTING FIFOS
    input logic       admin_in_valid,
    input logic       admin_in_ready,
    input logic       admin_out_valid,
    input logic       admin_out_ready,
    input logic [1:0] admin_count,
    input logic       recover_in_valid,
    input logic       recover_in_ready,
    input logic       recover_out_valid,
    input logic       recover_out_ready,
    input logic [1:0] recover_count,
    input logic       ack_in_valid,
    input logic       ack_in_ready,
    input logic       ack_out_ready,
    input logic [4:0] ack_count,

    // CQE SHADOW
    input logic [NUM_QUEUES-1:0][QID_W-1:0] sq_cqid,
    input logic                             cq_base_wr_en,
    input logic [     QID_W-1:0]            cq_base_wr_addr,
    input logic [          51:0]            cq_base_wr_data,

    // COALESCING AND ERROR EVENTS
    input logic [            7:0]      coal_threshold,
    input logic                        coal_flush,
    input logic [NUM_VECTORS-1:0]      coal_counted,
    input logic [NUM_VECTORS-1:0]      coal_pending,
    input logic [NUM_VECTORS-1:0]      coal_masked,
    input logic [NUM_VECTORS-1:0]      coal_fire,
    input logic [NUM_VECTORS-1:0]      coal_loaded,
    input logic [NUM_VECTORS-1:0]      coal_bounced,
    input logic [NUM_VECTORS-1:0][7:0] coal_owed,
    input logic [NUM_VECTORS-1:0][7:0] coal_count,
    input logic [NUM_VECTORS-1:0][7:0] coal_ticks,
    input logic                        queue_log_cqe_error_valid,
    input logic [   STATUS_W-1:0]      cqe_error_status,

    // ARBITRATION
    input logic            arb_clear,     // controller disabled
    input logic            arb_take,      // a grant is picked
    input logic            arb_reload,    // and starts a round
    input logic [2:0]      arb_class,
    input logic [2:0]      arb_ready,     // high, medium and low have a ready SQ
    input logic [2:0]      arb_limit,
    input logic [2:0][8:0] arb_credit,    // high, medium, low
    input logic [2:0][7:0] arb_weight,
    input logic [2:0]      arb_burst,     // Arbitration Burst, log2
    input logic [2:0]      issue_grant,   // entries reserved by the grant that issues
    input logic            issued_valid,
    input logic [2:0]      issued_count,
    input logic            refund_valid,
    input logic [2:0]      refund_class,
    input logic [2:0]      refund_count
);

  localparam int ACK_DEPTH = 16;

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_doorbell_t)),
      .NAME ("regs_queue_db")
  ) u_hs_db (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (regs_queue_db_valid),
      .ready  (queue_regs_db_ready),
      .payload(regs_queue_db)
  );

  sm_hs_checker #(
      .WIDTH(VEC_W),
      .NAME ("queue_regs_irq")
  ) u_hs_irq (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_regs_irq_valid),
      .ready  (regs_queue_irq_ready),
      .payload(queue_regs_irq_vector)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_msi_t)),
      .NAME ("regs_queue_msi")
  ) u_hs_msi (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (regs_queue_msi_valid),
      .ready  (queue_regs_msi_ready),
      .payload(regs_queue_msi)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_req_t)),
      .NAME ("queue_dma_rd")
  ) u_hs_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_dma_rd_valid),
      .ready  (dma_queue_rd_ready),
      .payload(queue_dma_rd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_rd_rsp_t)),
      .NAME ("dma_queue_rsp")
  ) u_hs_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (dma_queue_rsp_valid),
      .ready  (queue_dma_rsp_ready),
      .payload(dma_queue_rsp)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_host_wr_req_t)),
      .NAME ("queue_dma_wr")
  ) u_hs_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_dma_wr_valid),
      .ready  (dma_queue_wr_ready),
      .payload(queue_dma_wr)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_sqe_t)),
      .NAME ("queue_vector_cmd")
  ) u_hs_vcmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_vector_cmd_valid),
      .ready  (vector_queue_cmd_ready),
      .payload(queue_vector_cmd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_sqe_t)),
      .NAME ("queue_admin_cmd")
  ) u_hs_acmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_admin_cmd_valid),
      .ready  (admin_queue_cmd_ready),
      .payload(queue_admin_cmd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cqe_req_t)),
      .NAME ("admin_queue_cqe")
  ) u_hs_acqe (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_queue_cqe_valid),
      .ready  (queue_admin_cqe_ready),
      .payload(admin_queue_cqe)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cqe_req_t)),
      .NAME ("recover_queue_cqe")
  ) u_hs_rcqe (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (recover_queue_cqe_valid),
      .ready  (queue_recover_cqe_ready),
      .payload(recover_queue_cqe)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_qop_t)),
      .NAME ("admin_queue_qop")
  ) u_hs_qop (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_queue_qop_valid),
      .ready  (queue_admin_qop_ready),
      .payload(admin_queue_qop)
  );


  // FIFOS
  sm_fifo_checker #(
      .DEPTH(2),
      .CNT_W(2)
  ) u_admin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_in_valid),
      .in_ready (admin_in_ready),
      .out_valid(admin_out_valid),
      .out_ready(admin_out_ready),
      .count    (admin_count)
  );

  sm_fifo_checker #(
      .DEPTH(2),
      .CNT_W(2)
  ) u_recover_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recover_in_valid),
      .in_ready (recover_in_ready),
      .out_valid(recover_out_valid),
      .out_ready(recover_out_ready),
      .count    (recover_count)
  );

  sm_fifo_checker #(
      .DEPTH(ACK_DEPTH),
      .CNT_W(5)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_in_valid),
      .in_ready (ack_in_ready),
      .out_valid(ack_pending),
      .out_ready(ack_out_ready),
      .count    (ack_count)
  );

  // A write is only started with room to record it.
  assert property (@(posedge clk) disable iff (!rst_n) ack_in_valid |-> ack_in_ready)
  else $error("queue: host write started with the acknowledgement FIFO full");

  // REQUEST SHAPES
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_dma_rd_valid |-> (queue_dma_rd.nbytes != '0) && (queue_dma_rd.nbytes <= 9'd256)
                   && (queue_dma_rd.addr[11:0] + 13'(queue_dma_rd.nbytes) <= 13'd4096))
  else
    $error(
        "queue: SQE read of %0d bytes at %h leaves its page", queue_dma_rd.nbytes, queue_dma_rd.addr
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_dma_wr_valid |-> (queue_dma_wr.is_msi ? (queue_dma_wr.nbytes == 5'd4)
                                                               : ((queue_dma_wr.nbytes == 5'd16)
                                                                  && (queue_dma_wr.addr[3:0] == '0))))
  else $error("queue: host write of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_admin_cmd_valid |-> (queue_admin_cmd.sqid == '0))
  else $error("queue: admin command from an I/O SQ");

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_vector_cmd_valid |-> (queue_vector_cmd.sqid != '0))
  else $error("queue: I/O command from the admin SQ");

  // CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) tag_credit <= (TAG_W + 1)'(NUM_TAGS))
  else $error("queue: tag credit %0d above the tag count", tag_credit);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (issue_valid && (issue_sq != '0)) |-> ((TAG_W + 1)'(issue_count) <= tag_credit))
  else $error("queue: I/O fetch of %0d SQEs with %0d tags left", issue_count, tag_credit);

  assert property (@(posedge clk) disable iff (!rst_n) dma_queue_wr_ack_valid |-> ack_pending)
  else $error("queue: write acknowledgement with no write outstanding");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [10:0] occupied;
    logic [10:0] fetched;

    assign occupied = (cq_tail[q] >= cq_head[q]) ? 11'(cq_tail[q] - cq_head[q])
                                                 : 11'(cq_size[q]) + 1'b1 - 11'(cq_head[q] - cq_tail[q]);
    assign fetched  = (sq_fetch[q] >= sq_head[q]) ? 11'(sq_fetch[q] - sq_head[q])
                                                  : 11'(sq_size[q]) + 1'b1 - 11'(sq_head[q] - sq_fetch[q]);

    // An entry is promised to every command in flight, so the credit and the
    // posted entries never add up to more than the CQ holds.
    assert property (@(posedge clk) disable iff (!rst_n)
                     cq_valid[q] |-> (11'(cq_credit[q]) + occupied <= 11'(cq_size[q])))
    else
      $error(
          "queue: CQ %0d credit %0d with %0d posted exceeds size %0d",
          q,
          cq_credit[q],
          occupied,
          cq_size[q]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
                     sq_valid[q] |-> (fetched <= 11'(sq_inflight[q])))
    else $error("queue: SQ %0d has SQEs in flight that are not counted", q);
  end

  // POSTING
  // The tail never catches up with the head, which would make a full CQ read as empty.
  assert property (@(posedge clk) disable iff (!rst_n)
                   post_valid |-> (post_tail != cq_head[post_cq]))
  else $error("queue: CQE posted into a full CQ %0d", post_cq);

  // A completion never finds its CQ full, as its entry was reserved at the fetch.
  assert property (@(posedge clk) disable iff (!rst_n) !look_full)
  else $error("queue: completion waits on a full CQ");

  // PORT REGISTERS
  // The MSI-X ready, the SQE response ready and the fatal report come from
  // flops, so each rule below acts a cycle after the event behind it.
  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_msi_ready == !msi_held)
  else $error("queue: MSI-X ready while a message is held");

  assert property (@(posedge clk) disable iff (!rst_n) (msi_held && !msi_write) |=> msi_held)
  else $error("queue: held MSI-X message lost before its write");

  assert property (@(posedge clk) disable iff (!rst_n) !(msi_held && cqe_load))
  else $error("queue: CQE written ahead of a held MSI-X message");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (dma_queue_rsp_valid && queue_dma_rsp_ready && sqe_end) |-> !sqe_held)
  else $error("queue: SQE completed over one still held");

  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_fatal == $past(
      rst_n && fatal_event
  ))
  else $error("queue: fatal report does not follow its host port error");

  // CONTROL
  // Idle is registered, so it is checked only once fetching has stopped.
  assert property (@(posedge clk) disable iff (!rst_n)
                   queues_clear |-> (tag_credit == (TAG_W + 1)'(NUM_TAGS)) && (sq_inflight == '0))
  else $error("queue: queues cleared with commands in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (queue_regs_idle && !fetch)
                   |-> (sq_inflight[NUM_QUEUES-1:1] == '0) && !queue_dma_rd_valid && !queue_dma_wr_valid)
  else $error("queue: idle with work outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) queue_admin_qop_done_valid |-> $past(
      !queue_admin_qop_ready
  ))
  else $error("queue: queue operation done with none running");

  // CQE SHADOW
  // Each CQ has a shadow of the slot and phase its next CQE takes, and the
  // completions taken for it in order. A CQE write must match the shadow.
  // The write must also come within a bound of its request when no cycle in
  // between broke the progress conditions: the host port took every write,
  // the acknowledgement FIFO had room, no MSI-X message followed another,
  // and no completion found its CQ full.
  localparam int RECORD_DEPTH = 16;
  localparam int RECORD_W = $clog2(RECORD_DEPTH);
  localparam int PROGRESS_LIMIT = 15;  // cycles from the request handshake to the CQE write

  typedef struct packed {
    logic [QID_W-1:0]    sqid;
    logic [15:0]         cid;
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
  } cqe_entry_t;

  typedef struct packed {
    cqe_entry_t  entry;
    logic [31:0] taken_at;
    logic [31:0] stalls_at;
  } cqe_record_t;

  logic        [NUM_QUEUES-1:0][         9:0] ring_tail_q;
  logic        [NUM_QUEUES-1:0]               ring_phase_q;
  logic        [NUM_QUEUES-1:0][        51:0] ring_base_q;
  cqe_record_t                                records_q       [NUM_QUEUES][RECORD_DEPTH];
  logic        [NUM_QUEUES-1:0][RECORD_W-1:0] record_rd_q;
  logic        [NUM_QUEUES-1:0][RECORD_W-1:0] record_wr_q;
  logic        [NUM_QUEUES-1:0][  RECORD_W:0] record_count_q;
  logic        [          31:0]               cycle_q;
  logic        [          31:0]               stalls_q;
  logic                                       msi_taken_q;
  logic                                       stall;
  logic                                       admin_take;
  logic                                       recover_take;
  cqe_entry_t                                 admin_entry;
  cqe_entry_t                                 recover_entry;
  logic        [     QID_W-1:0]               admin_cq;
  logic        [     QID_W-1:0]               recover_cq;
  logic                                       cqe_write;
  logic        [     QID_W-1:0]               write_sq;
  logic        [     QID_W-1:0]               write_cq;
  cqe_entry_t                                 write_entry;
  cqe_record_t                                write_record;
  logic        [          63:0]               write_slot_addr;
  logic        [          10:0]               write_unread;

  function automatic logic [QID_W-1:0] cq_of(input logic [QID_W-1:0] sqid);
    return (sqid == '0) ? '0 : sq_cqid[sqid];
  endfunction

  assign stall = (queue_dma_wr_valid && !dma_queue_wr_ready) || !ack_in_ready || look_full
              || (msi_write && msi_taken_q);

  assign admin_take = admin_queue_cqe_valid && queue_admin_cqe_ready;
  assign recover_take = recover_queue_cqe_valid && queue_recover_cqe_ready;
  assign admin_cq = cq_of(admin_queue_cqe.sqid);
  assign recover_cq = cq_of(recover_queue_cqe.sqid);
  assign admin_entry = '{
          sqid: admin_queue_cqe.sqid,
          cid: admin_queue_cqe.cid,
          status: admin_queue_cqe.status,
          dw0: admin_queue_cqe.dw0,
          dw1: admin_queue_cqe.dw1
      };
  assign recover_entry = '{
          sqid: recover_queue_cqe.sqid,
          cid: recover_queue_cqe.cid,
          status: recover_queue_cqe.status,
          dw0: recover_queue_cqe.dw0,
          dw1: recover_queue_cqe.dw1
      };

  assign cqe_write = queue_dma_wr_valid && dma_queue_wr_ready && !queue_dma_wr.is_msi;
  assign write_sq = queue_dma_wr.data[80+:QID_W];
  assign write_cq = cq_of(write_sq);
  assign write_entry = '{
          sqid: write_sq,
          cid: queue_dma_wr.data[111:96],
          status: queue_dma_wr.data[123:113],
          dw0: queue_dma_wr.data[31:0],
          dw1: queue_dma_wr.data[63:32]
      };
  assign write_record = records_q[write_cq][record_rd_q[write_cq]];
  assign write_slot_addr = {ring_base_q[write_cq], 12'd0} + {50'd0, ring_tail_q[write_cq], 4'd0};
  assign write_unread = (ring_tail_q[write_cq] >= cq_head[write_cq])
                      ? 11'(ring_tail_q[write_cq] - cq_head[write_cq])
                      : 11'(cq_size[write_cq]) + 1'b1 - 11'(cq_head[write_cq] - ring_tail_q[write_cq]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail_q    <= '0;
      ring_phase_q   <= '1;
      ring_base_q    <= '0;
      record_rd_q    <= '0;
      record_wr_q    <= '0;
      record_count_q <= '0;
      cycle_q        <= '0;
      stalls_q       <= '0;
      msi_taken_q    <= 1'b0;
    end else begin
      cycle_q     <= cycle_q + 1'b1;
      stalls_q    <= stalls_q + 32'(stall);
      msi_taken_q <= msi_write;

      for (int q = 0; q < NUM_QUEUES; q++) begin
        record_count_q[q] <= record_count_q[q] + (RECORD_W + 1)'(admin_take && (admin_cq == QID_W'(q)))
                           + (RECORD_W + 1)'(recover_take && (recover_cq == QID_W'(q)))
                           - (RECORD_W + 1)'(cqe_write && (write_cq == QID_W'(q)) && (record_count_q[q] != '0));
      end

      if (admin_take) begin
        records_q[admin_cq][record_wr_q[admin_cq]] <= '{
            entry: admin_entry,
            taken_at: cycle_q,
            stalls_at: stalls_q
        };
        record_wr_q[admin_cq] <= record_wr_q[admin_cq] + 1'b1;
      end
      if (recover_take) begin
        records_q[recover_cq][record_wr_q[recover_cq]] <= '{
            entry: recover_entry,
            taken_at: cycle_q,
            stalls_at: stalls_q
        };
        record_wr_q[recover_cq] <= record_wr_q[recover_cq] + 1'b1;
      end

      if (cqe_write) begin
        ring_tail_q[write_cq] <= (ring_tail_q[write_cq] == cq_size[write_cq]) ? '0 : ring_tail_q[write_cq] + 1'b1;
        if (ring_tail_q[write_cq] == cq_size[write_cq]) begin
          ring_phase_q[write_cq] <= !ring_phase_q[write_cq];
        end
        if (record_count_q[write_cq] != '0) begin
          record_rd_q[write_cq] <= record_rd_q[write_cq] + 1'b1;
        end
      end

      // A CQ starts at slot 0 with phase 1 when it is created or the
      // controller is enabled.
      if (cq_base_wr_en) begin
        ring_tail_q[cq_base_wr_addr]  <= '0;
        ring_phase_q[cq_base_wr_addr] <= 1'b1;
        ring_base_q[cq_base_wr_addr]  <= cq_base_wr_data;
      end
    end
  end

  // Messages print sampled values, because the shadow has moved on by the
  // time an action block runs.
  assert property (@(posedge clk) disable iff (!rst_n)
                   cq_base_wr_en |-> (record_count_q[cq_base_wr_addr] == '0))
  else
    $error(
        "queue: CQ %0d created again with completions still to write", $sampled(cq_base_wr_addr)
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   (admin_take |-> (record_count_q[admin_cq] < (RECORD_W + 1)'(RECORD_DEPTH)))
                   and (recover_take |-> (record_count_q[recover_cq] < (RECORD_W + 1)'(RECORD_DEPTH))))
  else $error("queue: more completions in flight than the CQE shadow holds");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_write |-> ({1'b0, write_sq} < (QID_W + 1)'(NUM_QUEUES)) && (record_count_q[write_cq] != '0))
  else $error("queue: CQE written for SQ %0d with no completion taken", $sampled(write_sq));

  assert property (@(posedge clk) disable iff (!rst_n) cqe_write |-> (queue_dma_wr.addr == write_slot_addr))
  else
    $error(
        "queue: CQE at %h, but CQ %0d's next slot is %0d",
        $sampled(
            queue_dma_wr.addr
        ),
        $sampled(
            write_cq
        ),
        $sampled(
            ring_tail_q[write_cq]
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_write |-> (queue_dma_wr.data[112] == ring_phase_q[write_cq]))
  else $error("queue: CQE phase is not CQ %0d's current phase", $sampled(write_cq));

  assert property (@(posedge clk) disable iff (!rst_n) cqe_write |-> (write_unread < 11'(cq_size[write_cq])))
  else $error("queue: CQE written into full CQ %0d", $sampled(write_cq));

  assert property (@(posedge clk) disable iff (!rst_n)
                   (cqe_write && (record_count_q[write_cq] != '0)) |-> (write_entry == write_record.entry))
  else $error("queue: CQE of CQ %0d is not the completion taken next for it", $sampled(write_cq));

  assert property (@(posedge clk) disable iff (!rst_n)
                   (cqe_write && (record_count_q[write_cq] != '0) && (write_record.stalls_at == stalls_q) && !stall)
                   |-> ((cycle_q - write_record.taken_at) <= 32'(PROGRESS_LIMIT)))
  else
    $error(
        "queue: CQE of CQ %0d written %0d cycles after its request",
        $sampled(
            write_cq
        ),
        $sampled(
            cycle_q - write_record.taken_at
        )
    );

  // COALESCING
  // A count never passes the threshold it was counted against.
  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_coal
    assert property (@(posedge clk) disable iff (!rst_n)
                     coal_counted[v] |=> (coal_count[v] <= $past(
        coal_threshold
    )))
    else $error("queue: vector %0d count %0d passes THR + 1", v, coal_count[v]);

    assert property (@(posedge clk) disable iff (!rst_n) (coal_masked[v] && $past(
        coal_masked[v]
    )) |-> (coal_owed[v] == '0))
    else $error("queue: masked vector %0d owes %0d messages", v, coal_owed[v]);

    assert property (@(posedge clk) disable iff (!rst_n) (coal_fire[v] && coal_masked[v]) |=> coal_pending[v])
    else $error("queue: message of masked vector %0d did not set its pending bit", v);

    // An unmasked vector owes what it owed, plus a new message and an
    // unmasked pending bit, less a request loaded. A masked one keeps all
    // of that in its pending bit.
    assert property (@(posedge clk) disable iff (!rst_n) (!coal_masked[v] && (coal_owed[v] < 8'd250))
                     |=> (coal_owed[v] == $past(
        coal_owed[v] + 8'(coal_fire[v]) + 8'(coal_pending[v]) - 8'(coal_loaded[v])
    )))
    else $error("queue: vector %0d owes %0d messages, not what its events gave", v, coal_owed[v]);

    assert property (@(posedge clk) disable iff (!rst_n) coal_masked[v] |=> (coal_pending[v] == $past(
        coal_pending[v] || coal_fire[v] || (coal_owed[v] != '0) || coal_bounced[v]
    )))
    else $error("queue: pending bit of masked vector %0d does not follow its events", v);

    assert property (@(posedge clk) disable iff (!rst_n) coal_owed[v] != '1)
    else $error("queue: vector %0d owes more messages than its count holds", v);

    assert property (@(posedge clk) disable iff (!rst_n) (coal_count[v] != '0) |-> (coal_ticks[v] != '0))
    else $error("queue: vector %0d counts with no timer", v);
  end

  assert property (@(posedge clk) disable iff (!rst_n) coal_count[0] == '0)
  else $error("queue: admin vector coalesced");

  assert property (@(posedge clk) disable iff (!rst_n) coal_flush |=> (coal_count == '0))
  else $error("queue: counts kept through a disable");

  // ERROR EVENTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_log_cqe_error_valid |-> (cqe_error_status != ST_SUCCESS))
  else $error("queue: error event for a successful completion");

  // WEIGHTED ROUNDS
  // A round starts at a credit reload with weight + 1 entries for each of
  // the high, medium and low classes. Entries fetched in the round, entries
  // reserved by grants still in the pipeline and the credit left must add up
  // to that budget at every cycle. A disable ends the round with no grant in
  // the pipeline.
  localparam logic [2:0] CLASS_HIGH = 3'd2;
  localparam logic [2:0] CLASS_LOW = 3'd4;
  localparam int WEIGHTED = 3;

  logic [WEIGHTED-1:0][7:0] weight_q;
  logic [         2:0]      burst_entries_q;  // min(4, 2^AB)
  logic [WEIGHTED-1:0][8:0] budget_q;
  logic [WEIGHTED-1:0][8:0] used_q;
  logic [WEIGHTED-1:0][8:0] reserved_q;
  logic [WEIGHTED-1:0]      picked;
  logic [WEIGHTED-1:0]      retired;

  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      picked[w]  = arb_take && (arb_class == CLASS_HIGH + 3'(w));
      retired[w] = refund_valid && (refund_class == CLASS_HIGH + 3'(w));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q        <= '0;
      burst_entries_q <= 3'd1;
      budget_q        <= '0;
      used_q          <= '0;
      reserved_q      <= '0;
    end else begin
      weight_q        <= arb_weight;
      burst_entries_q <= (arb_burst >= 3'd2) ? 3'd4 : (3'd1 << arb_burst);
      for (int w = 0; w < WEIGHTED; w++) begin
        if (arb_clear) begin
          budget_q[w] <= '0;
          used_q[w]   <= '0;
        end else if (arb_take && arb_reload) begin
          budget_q[w] <= 9'(weight_q[w]) + 1'b1;
          used_q[w]   <= '0;
        end else if (retired[w] && issued_valid) begin
          used_q[w] <= used_q[w] + 9'(issued_count);
        end
        reserved_q[w] <= reserved_q[w] + (picked[w] ? 9'(arb_limit) : '0)
                       - (retired[w] ? 9'(refund_count) + (issued_valid ? 9'(issued_count) : '0) : '0);
      end
    end
  end

  for (genvar w = 0; w < WEIGHTED; w++) begin : g_round
    assert property (@(posedge clk) disable iff (!rst_n)
                     picked[w] |-> (arb_limit != '0)
                     && (arb_limit <= burst_entries_q)
                     && (9'(arb_limit) <= (arb_reload ? 9'(weight_q[w]) + 1'b1 : arb_credit[w])))
    else
      $error("queue: grant of %0d entries exceeds the credit of class %0d", $sampled(arb_limit), w);

    assert property (@(posedge clk) disable iff (!rst_n)
                     (retired[w] && issued_valid) |-> (10'(used_q[w]) + 10'(issued_count) <= 10'(budget_q[w])))
    else
      $error(
          "queue: class %0d fetched %0d entries in a round of %0d",
          w,
          $sampled(
              used_q[w] + 9'(issued_count)
          ),
          $sampled(
              budget_q[w]
          )
      );

    assert property (@(posedge clk) disable iff (!rst_n)
                     10'(arb_credit[w]) + 10'(reserved_q[w]) + 10'(used_q[w]) == 10'(budget_q[w]))
    else
      $error(
          "queue: class %0d credit %0d, reserved %0d and fetched %0d do not make its round of %0d",
          w,
          $sampled(
              arb_credit[w]
          ),
          $sampled(
              reserved_q[w]
          ),
          $sampled(
              used_q[w]
          ),
          $sampled(
              budget_q[w]
          )
      );

    assert property (@(posedge clk) disable iff (!rst_n)
                     (arb_take && arb_reload) |-> (reserved_q[w] == '0) && !retired[w])
    else $error("queue: round reloaded with a grant of class %0d in the pipeline", w);

    assert property (@(posedge clk) disable iff (!rst_n) arb_clear |-> (reserved_q[w] == '0) && !retired[w])
    else $error("queue: controller disabled with a grant of class %0d in the pipeline", w);

    // A lower class is served only once a ready class can get no credit back
    assert property (@(posedge clk) disable iff (!rst_n)
                     (arb_take && arb_ready[w] && (arb_class > CLASS_HIGH + 3'(w)) && (arb_class <= CLASS_LOW))
                     |-> (arb_credit[w] == '0) && (reserved_q[w] == '0))
    else
      $error(
          "queue: class %0d passed over with credit %0d and %0d entries in flight",
          w,
          $sampled(
              arb_credit[w]
          ),
          $sampled(
              reserved_q[w]
          )
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> (issue_count <= issue_grant))
  else
    $error(
        "queue: fetch of %0d SQEs on a grant of %0d", $sampled(issue_count), $sampled(issue_grant)
    );

endmodule

bind sm_queue sm_queue_checker u_queue_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_queue_db_valid       (regs_queue_db_valid),
    .regs_queue_db             (regs_queue_db),
    .queue_regs_db_ready       (queue_regs_db_ready),
    .queue_regs_irq_valid      (queue_regs_irq_valid),
    .queue_regs_irq_vector     (queue_regs_irq_vector),
    .regs_queue_irq_ready      (regs_queue_irq_ready),
    .regs_queue_msi_valid      (regs_queue_msi_valid),
    .regs_queue_msi            (regs_queue_msi),
    .queue_regs_msi_ready      (queue_regs_msi_ready),
    .queue_dma_rd_valid        (queue_dma_rd_valid),
    .queue_dma_rd              (queue_dma_rd),
    .dma_queue_rd_ready        (dma_queue_rd_ready),
    .dma_queue_rsp_valid       (dma_queue_rsp_valid),
    .dma_queue_rsp             (dma_queue_rsp),
    .queue_dma_rsp_ready       (queue_dma_rsp_ready),
    .queue_dma_wr_valid        (queue_dma_wr_valid),
    .queue_dma_wr              (queue_dma_wr),
    .dma_queue_wr_ready        (dma_queue_wr_ready),
    .queue_vector_cmd_valid    (queue_vector_cmd_valid),
    .queue_vector_cmd          (queue_vector_cmd),
    .vector_queue_cmd_ready    (vector_queue_cmd_ready),
    .queue_admin_cmd_valid     (queue_admin_cmd_valid),
    .queue_admin_cmd           (queue_admin_cmd),
    .admin_queue_cmd_ready     (admin_queue_cmd_ready),
    .admin_queue_cqe_valid     (admin_queue_cqe_valid),
    .admin_queue_cqe           (admin_queue_cqe),
    .queue_admin_cqe_ready     (queue_admin_cqe_ready),
    .recover_queue_cqe_valid   (recover_queue_cqe_valid),
    .recover_queue_cqe         (recover_queue_cqe),
    .queue_recover_cqe_ready   (queue_recover_cqe_ready),
    .admin_queue_qop_valid     (admin_queue_qop_valid),
    .admin_queue_qop           (admin_queue_qop),
    .queue_admin_qop_ready     (queue_admin_qop_ready),
    .queue_admin_qop_done_valid(queue_admin_qop_done_valid),
    .dma_queue_wr_ack_valid    (dma_queue_wr_ack_valid),
    .queues_clear              (regs_all_ctrl.queues_clear),
    .fetch                     (regs_all_ctrl.fetch),
    .queue_regs_idle           (queue_regs_idle),
    .tag_credit                (tag_credit_q),
    .sq_valid                  (sq_valid_q),
    .sq_size                   (sq_size_q),
    .sq_fetch                  (sq_fetch_q),
    .sq_head                   (sq_head_q),
    .sq_inflight               (sq_inflight_q),
    .cq_valid                  (cq_valid_q),
    .cq_size                   (cq_size_q),
    .cq_head                   (cq_head_q),
    .cq_tail                   (cq_tail_q),
    .cq_credit                 (cq_credit_q),
    .issue_valid               (issue_valid),
    .issue_sq                  (issue_sq),
    .issue_count               (issue_count),
    .post_valid                (post_valid),
    .post_cq                   (post_cq),
    .post_tail                 (post_tail),
    .ack_pending               (u_post.ack_pending),
    .look_full                 (u_post.look_valid_q && u_post.cq_full),
    .msi_held                  (u_post.msi_valid_q),
    .msi_write                 (u_post.take_msi),
    .cqe_load                  (u_post.build_valid_q && u_post.build_move),
    .sqe_held                  (u_fetch.sqe_valid_q),
    .sqe_end                   (u_fetch.sqe_end),
    .fatal_event               (receive_fail || write_error),
    .queue_regs_fatal          (queue_regs_fatal),
    .admin_in_valid            (admin_queue_cqe_valid),
    .admin_in_ready            (queue_admin_cqe_ready),
    .admin_out_valid           (u_post.admin_valid),
    .admin_out_ready           (u_post.admin_take),
    .admin_count               (u_post.admin_count),
    .recover_in_valid          (recover_queue_cqe_valid),
    .recover_in_ready          (queue_recover_cqe_ready),
    .recover_out_valid         (u_post.recover_valid),
    .recover_out_ready         (u_post.recover_take),
    .recover_count             (u_post.recover_count),
    .ack_in_valid              (u_post.ack_push_valid),
    .ack_in_ready              (u_post.ack_room),
    .ack_out_ready             (dma_queue_wr_ack_valid),
    .ack_count                 (u_post.ack_count),
    .sq_cqid                   (sq_cqid_q),
    .cq_base_wr_en             (cq_base_wr_en),
    .cq_base_wr_addr           (cq_base_wr_addr),
    .cq_base_wr_data           (cq_base_wr_data),
    .coal_threshold            (admin_queue_coal.threshold),
    .coal_flush                (u_irq.flush),
    .coal_counted              (u_irq.counted),
    .coal_pending              (u_irq.pending_q),
    .coal_masked               (u_irq.masked),
    .coal_fire                 (u_irq.fire),
    .coal_loaded               (u_irq.loaded),
    .coal_bounced              (u_irq.bounced),
    .coal_owed                 (u_irq.owed_q),
    .coal_count                (u_irq.count_q),
    .coal_ticks                (u_irq.ticks_q),
    .queue_log_cqe_error_valid (queue_log_cqe_error_valid),
    .cqe_error_status          (queue_log_cqe_error.status),
    .arb_clear                 (u_arb.clear),
    .arb_take                  (u_arb.take),
    .arb_reload                (u_arb.credit_reload),
    .arb_class                 (u_arb.class_pick),
    .arb_ready                 (u_arb.class_any_q[4:2]),
    .arb_limit                 (u_arb.pick_limit),
    .arb_credit                (u_arb.credit_q),
    .arb_weight                (u_arb.weight),
    .arb_burst                 (admin_queue_arb.burst),
    .issue_grant               (u_fetch.size_grant_q),
    .issued_valid              (issued_valid),
    .issued_count              (issued_count),
    .refund_valid              (refund_valid),
    .refund_class              (refund_class),
    .refund_count              (refund_count)
);
