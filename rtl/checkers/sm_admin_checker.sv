// Protocol and invariant checks on the admin command processor's ports.
module sm_admin_checker
  import sm_pkg::*;
(
    // The checker sees every port of the unit, and not every port has a rule.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk,
    input logic                             rst_n,
    input sm_ctrl_t                         regs_all_ctrl,
    input logic                             admin_regs_idle,
    input logic                             queue_admin_cmd_valid,
    input sm_sqe_t                          queue_admin_cmd,
    input logic                             admin_queue_cmd_ready,
    input logic                             admin_queue_cqe_valid,
    input sm_cqe_req_t                      admin_queue_cqe,
    input logic                             queue_admin_cqe_ready,
    input logic                             admin_queue_qop_valid,
    input sm_qop_t                          admin_queue_qop,
    input logic                             queue_admin_qop_ready,
    input logic                             queue_admin_qop_done_valid,
    input logic           [   STATUS_W-1:0] queue_admin_qop_status,
    input sm_arb_cfg_t                      admin_queue_arb,
    input logic                             admin_dma_req_valid,
    input sm_admin_xfer_t                   admin_dma_req,
    input logic                             dma_admin_req_ready,
    input logic                             admin_dma_data_valid,
    input logic           [HOST_DATA_W-1:0] admin_dma_data,
    input logic                             admin_dma_data_last,
    input logic                             dma_admin_data_ready,
    input logic                             dma_admin_done_valid,
    input logic                             dma_admin_done_error,
    input logic                             admin_chunk_rd_valid,
    input logic           [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    input logic                             chunk_admin_rd_ready,
    input logic                             chunk_admin_rd_valid,
    input sm_chunk_info_t                   chunk_admin_rd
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

  // ONE COMMAND AT A TIME
  // Between taking a command and its completion entry nothing else is taken,
  // and each command asks for at most one queue operation or one transfer.
  logic busy_q;
  logic asked_q;
  logic [2:0] rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      asked_q <= 1'b0;
      rows_q  <= '0;
    end else begin
      if (queue_admin_cmd_valid && admin_queue_cmd_ready) begin
        busy_q  <= 1'b1;
        asked_q <= 1'b0;
      end else if (admin_queue_cqe_valid && queue_admin_cqe_ready) begin
        busy_q <= 1'b0;
      end
      if ((admin_queue_qop_valid && queue_admin_qop_ready) || (admin_dma_req_valid && dma_admin_req_ready)) begin
        asked_q <= 1'b1;
      end
      rows_q <= rows_q + 3'(admin_chunk_rd_valid && chunk_admin_rd_ready) - 3'(chunk_admin_rd_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) admin_queue_cmd_ready |-> !busy_q)
  else $error("sm_admin: a second command taken before the first completed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (admin_queue_qop_valid || admin_dma_req_valid) |-> (busy_q && !asked_q))
  else $error("sm_admin: queue operation or transfer outside one command");

  assert property (@(posedge clk) disable iff (!rst_n) admin_queue_cqe_valid |-> busy_q)
  else $error("sm_admin: completion entry with no command");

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
    .clk                       (clk),
    .rst_n                     (rst_n),
    .regs_all_ctrl             (regs_all_ctrl),
    .admin_regs_idle           (admin_regs_idle),
    .queue_admin_cmd_valid     (queue_admin_cmd_valid),
    .queue_admin_cmd           (queue_admin_cmd),
    .admin_queue_cmd_ready     (admin_queue_cmd_ready),
    .admin_queue_cqe_valid     (admin_queue_cqe_valid),
    .admin_queue_cqe           (admin_queue_cqe),
    .queue_admin_cqe_ready     (queue_admin_cqe_ready),
    .admin_queue_qop_valid     (admin_queue_qop_valid),
    .admin_queue_qop           (admin_queue_qop),
    .queue_admin_qop_ready     (queue_admin_qop_ready),
    .queue_admin_qop_done_valid(queue_admin_qop_done_valid),
    .queue_admin_qop_status    (queue_admin_qop_status),
    .admin_queue_arb           (admin_queue_arb),
    .admin_dma_req_valid       (admin_dma_req_valid),
    .admin_dma_req             (admin_dma_req),
    .dma_admin_req_ready       (dma_admin_req_ready),
    .admin_dma_data_valid      (admin_dma_data_valid),
    .admin_dma_data            (admin_dma_data),
    .admin_dma_data_last       (admin_dma_data_last),
    .dma_admin_data_ready      (dma_admin_data_ready),
    .dma_admin_done_valid      (dma_admin_done_valid),
    .dma_admin_done_error      (dma_admin_done_error),
    .admin_chunk_rd_valid      (admin_chunk_rd_valid),
    .admin_chunk_rd_idx        (admin_chunk_rd_idx),
    .chunk_admin_rd_ready      (chunk_admin_rd_ready),
    .chunk_admin_rd_valid      (chunk_admin_rd_valid),
    .chunk_admin_rd            (chunk_admin_rd)
);
