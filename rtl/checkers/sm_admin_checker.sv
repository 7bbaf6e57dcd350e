// Protocol and invariant checks on the admin command processor's ports.
module sm_admin_checker
  import sm_pkg::*;
(
    // The checker sees every port of the unit, and not every port has a rule.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input sm_ctrl_t regs_all_ctrl,
    input logic admin_regs_idle,
    input logic queue_admin_cmd_valid,
    input sm_sqe_t queue_admin_cmd,
    input logic admin_queue_cmd_ready,
    input logic admin_queue_cqe_valid,
    input sm_cqe_req_t admin_queue_cqe,
    input logic queue_admin_cqe_ready,
    input logic admin_queue_qop_valid,
    input sm_qop_t admin_queue_qop,
    input logic queue_admin_qop_ready,
    input logic queue_admin_qop_done_valid,
    input logic [STATUS_W-1:0] queue_admin_qop_status,
    input sm_arb_cfg_t admin_queue_arb,
    input logic admin_dma_req_valid,
    input sm_admin_xfer_t admin_dma_req,
    input logic dma_admin_req_ready,
    input logic admin_dma_data_valid,
    input logic [HOST_DATA_W-1:0] admin_dma_data,
    input logic admin_dma_data_last,
    input logic dma_admin_data_ready,
    input logic dma_admin_done_valid,
    input logic dma_admin_done_error,
    input logic admin_chunk_rd_valid,
    input logic [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    input logic chunk_admin_rd_ready,
    input logic chunk_admin_rd_valid,
    input sm_chunk_info_t chunk_admin_rd,
    input logic admin_vector_abort_valid,
    input sm_abort_req_t admin_vector_abort,
    input logic vector_admin_abort_ready,
    input logic vector_admin_abort_done_valid,
    input logic admin_log_page_valid,
    input sm_log_page_req_t admin_log_page,
    input logic log_admin_page_ready,
    input logic log_admin_beat_valid,
    input logic [HOST_DATA_W-1:0] log_admin_beat,
    input logic admin_log_beat_ready,
    input logic aer_park,  // a request parked instead of completed
    input logic cqe_aer,  // the completion port serves parked requests
    input logic log_in_valid,  // log beat slice output
    input logic log_in_ready,
    input logic [HOST_DATA_W-1:0] log_in_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH($bits(sm_sqe_t)),
      .NAME ("admin_cmd")
  ) u_hs_admin_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (queue_admin_cmd_valid),
      .ready  (admin_queue_cmd_ready),
      .payload(queue_admin_cmd)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_cqe_req_t)),
      .NAME ("admin_cqe")
  ) u_hs_admin_cqe (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_queue_cqe_valid),
      .ready  (queue_admin_cqe_ready),
      .payload(admin_queue_cqe)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_qop_t)),
      .NAME ("admin_qop")
  ) u_hs_admin_qop (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_queue_qop_valid),
      .ready  (queue_admin_qop_ready),
      .payload(admin_queue_qop)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_admin_xfer_t)),
      .NAME ("admin_dma_req")
  ) u_hs_admin_dma_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_dma_req_valid),
      .ready  (dma_admin_req_ready),
      .payload(admin_dma_req)
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W + 1),
      .NAME ("admin_dma_data")
  ) u_hs_admin_dma_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_dma_data_valid),
      .ready  (dma_admin_data_ready),
      .payload({admin_dma_data, admin_dma_data_last})
  );

  sm_hs_checker #(
      .WIDTH(CHUNK_IDX_W),
      .NAME ("admin_chunk_rd")
  ) u_hs_admin_chunk_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_chunk_rd_valid),
      .ready  (chunk_admin_rd_ready),
      .payload(admin_chunk_rd_idx)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_abort_req_t)),
      .NAME ("admin_vector_abort")
  ) u_hs_admin_vector_abort (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_vector_abort_valid),
      .ready  (vector_admin_abort_ready),
      .payload(admin_vector_abort)
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_log_page_req_t)),
      .NAME ("admin_log_page")
  ) u_hs_admin_log_page (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (admin_log_page_valid),
      .ready  (log_admin_page_ready),
      .payload(admin_log_page)
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W),
      .NAME ("log_admin_beat")
  ) u_hs_log_admin_beat (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (log_admin_beat_valid),
      .ready  (admin_log_beat_ready),
      .payload(log_admin_beat)
  );

  sm_hs_checker #(
      .WIDTH(HOST_DATA_W),
      .NAME ("admin_log_slice")
  ) u_hs_admin_log_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (log_in_valid),
      .ready  (log_in_ready),
      .payload(log_in_data)
  );

  // ONE COMMAND AT A TIME
  // Between taking a command and its completion entry, or its parking as an
  // event request, nothing else is taken, and each command asks for at most
  // one queue operation, transfer or abort.
  logic       busy_q;
  logic       asked_q;
  logic [2:0] rows_q;
  logic [2:0] parked_q;
  logic       abort_open_q;
  logic       main_cqe_taken;
  logic       aer_cqe_taken;
  logic       abort_taken;

  assign main_cqe_taken = admin_queue_cqe_valid && queue_admin_cqe_ready && !cqe_aer;
  assign aer_cqe_taken  = admin_queue_cqe_valid && queue_admin_cqe_ready && cqe_aer;
  assign abort_taken    = admin_vector_abort_valid && vector_admin_abort_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      asked_q      <= 1'b0;
      rows_q       <= '0;
      parked_q     <= '0;
      abort_open_q <= 1'b0;
    end else begin
      if (queue_admin_cmd_valid && admin_queue_cmd_ready) begin
        busy_q  <= 1'b1;
        asked_q <= 1'b0;
      end else if (main_cqe_taken || aer_park) begin
        busy_q <= 1'b0;
      end
      if ((admin_queue_qop_valid && queue_admin_qop_ready) || (admin_dma_req_valid && dma_admin_req_ready)
          || abort_taken) begin
        asked_q <= 1'b1;
      end
      parked_q <= parked_q + 3'(aer_park) - 3'(aer_cqe_taken);
      abort_open_q <= (abort_open_q || abort_taken) && !vector_admin_abort_done_valid;
      rows_q <= rows_q + 3'(admin_chunk_rd_valid && chunk_admin_rd_ready) - 3'(chunk_admin_rd_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) admin_queue_cmd_ready |-> !busy_q)
  else $error("sm_admin: a second command taken before the first completed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (admin_queue_qop_valid || admin_dma_req_valid || admin_vector_abort_valid)
                   |-> (busy_q && !asked_q))
  else $error("sm_admin: queue operation, transfer or abort outside one command");

  assert property (@(posedge clk) disable iff (!rst_n) (admin_queue_cqe_valid && !cqe_aer) |-> busy_q)
  else $error("sm_admin: completion entry with no command");

  // PARKED EVENT REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n) parked_q <= 3'd4)
  else $error("sm_admin: more than four event requests parked");

  assert property (@(posedge clk) disable iff (!rst_n) (admin_queue_cqe_valid && cqe_aer) |-> (parked_q != '0))
  else $error("sm_admin: event request completed with none parked");

  assert property (@(posedge clk) disable iff (!rst_n) aer_park |-> busy_q)
  else $error("sm_admin: event request parked outside a command");

  // ABORT
  assert property (@(posedge clk) disable iff (!rst_n) admin_vector_abort_valid |-> !abort_open_q)
  else $error("sm_admin: second abort while one is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
                   vector_admin_abort_done_valid |-> (abort_open_q || abort_taken))
  else $error("sm_admin: abort answer with none outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
                   admin_queue_cqe_valid |-> (admin_queue_cqe.sqid == '0 && !admin_queue_cqe.has_tag
                                             && admin_queue_cqe.dw1 == '0))
  else $error("sm_admin: completion entry not for the admin queue");

  assert property (@(posedge clk) disable iff (!rst_n) rows_q <= 3'd4)
  else $error("sm_admin: chunk rows asked beyond the row queue");

  assert property (@(posedge clk) disable iff (!rst_n) admin_regs_idle |-> !busy_q)
  else $error("sm_admin: idle while a command is in progress");

endmodule

bind sm_admin sm_admin_checker u_admin_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .regs_all_ctrl                (regs_all_ctrl),
    .admin_regs_idle              (admin_regs_idle),
    .queue_admin_cmd_valid        (queue_admin_cmd_valid),
    .queue_admin_cmd              (queue_admin_cmd),
    .admin_queue_cmd_ready        (admin_queue_cmd_ready),
    .admin_queue_cqe_valid        (admin_queue_cqe_valid),
    .admin_queue_cqe              (admin_queue_cqe),
    .queue_admin_cqe_ready        (queue_admin_cqe_ready),
    .admin_queue_qop_valid        (admin_queue_qop_valid),
    .admin_queue_qop              (admin_queue_qop),
    .queue_admin_qop_ready        (queue_admin_qop_ready),
    .queue_admin_qop_done_valid   (queue_admin_qop_done_valid),
    .queue_admin_qop_status       (queue_admin_qop_status),
    .admin_queue_arb              (admin_queue_arb),
    .admin_dma_req_valid          (admin_dma_req_valid),
    .admin_dma_req                (admin_dma_req),
    .dma_admin_req_ready          (dma_admin_req_ready),
    .admin_dma_data_valid         (admin_dma_data_valid),
    .admin_dma_data               (admin_dma_data),
    .admin_dma_data_last          (admin_dma_data_last),
    .dma_admin_data_ready         (dma_admin_data_ready),
    .dma_admin_done_valid         (dma_admin_done_valid),
    .dma_admin_done_error         (dma_admin_done_error),
    .admin_chunk_rd_valid         (admin_chunk_rd_valid),
    .admin_chunk_rd_idx           (admin_chunk_rd_idx),
    .chunk_admin_rd_ready         (chunk_admin_rd_ready),
    .chunk_admin_rd_valid         (chunk_admin_rd_valid),
    .chunk_admin_rd               (chunk_admin_rd),
    .admin_vector_abort_valid     (admin_vector_abort_valid),
    .admin_vector_abort           (admin_vector_abort),
    .vector_admin_abort_ready     (vector_admin_abort_ready),
    .vector_admin_abort_done_valid(vector_admin_abort_done_valid),
    .admin_log_page_valid         (admin_log_page_valid),
    .admin_log_page               (admin_log_page),
    .log_admin_page_ready         (log_admin_page_ready),
    .log_admin_beat_valid         (log_admin_beat_valid),
    .log_admin_beat               (log_admin_beat),
    .admin_log_beat_ready         (admin_log_beat_ready),
    .aer_park                     (aer_park),
    .cqe_aer                      (cqe_aer),
    .log_in_valid                 (log_in_valid),
    .log_in_ready                 (log_in_ready),
    .log_in_data                  (log_in_data)
);
