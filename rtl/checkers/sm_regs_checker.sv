// Handshake rules and controller state invariants of sm_regs.
module sm_regs_checker
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // HOST REGISTER PORT
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // UNIT HANDSHAKES
    input logic                     regs_queue_db_valid,
    input sm_doorbell_t             regs_queue_db,
    input logic                     queue_regs_db_ready,
    input logic                     queue_regs_irq_valid,
    input logic         [VEC_W-1:0] queue_regs_irq_vector,
    input logic                     regs_queue_irq_ready,
    input logic                     regs_queue_msi_valid,
    input sm_msi_t                  regs_queue_msi,
    input logic                     queue_regs_msi_ready,

    // CONTROLLER STATE
    input sm_ctrl_t                   regs_all_ctrl,
    input logic                       rdy,
    input logic     [            1:0] shst,
    input logic                       all_idle,
    input logic                       doorbell_open,
    input logic                       table_start,
    input logic                       table_ready,
    input logic     [NUM_VECTORS-1:0] mask,
    input logic                       msg_idle,
    input logic                       chunk_regs_scan_done
);

  logic scan_started_q;

  // RESET
  // No transfer is accepted while the port is in reset. The check starts at
  // the second edge in reset, because the first one is where the flops clear.
  assert property (@(posedge clk)
                   !rst_n |=> rst_n || (!s_axil_awready && !s_axil_wready && !s_axil_arready
                                        && !s_axil_bvalid && !s_axil_rvalid))
  else $error("regs: register port active in reset");

  // HANDSHAKES
  sm_hs_checker #(
      .WIDTH(2),
      .NAME ("s_axil_b")
  ) u_hs_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  sm_hs_checker #(
      .WIDTH(34),
      .NAME ("s_axil_r")
  ) u_hs_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload({s_axil_rresp, s_axil_rdata})
  );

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

  // CONTROL OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   (regs_all_ctrl.fetch || regs_all_ctrl.cancel || rdy) |-> regs_all_ctrl.enabled)
  else $error("regs: fetch, cancel or RDY while not enabled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(regs_all_ctrl.fetch && regs_all_ctrl.cancel))
  else $error("regs: fetch while cancelling");

  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_all_ctrl.drop_cqe |-> regs_all_ctrl.cancel)
  else $error("regs: completions dropped outside a drain");

  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_all_ctrl.unsafe_disable |-> (regs_all_ctrl.cancel && !regs_all_ctrl.fetch))
  else $error("regs: unsafe disable outside the start of a drain");

  assert property (@(posedge clk) disable iff (!rst_n) shst != 2'b11)
  else $error("regs: reserved shutdown status");

  assert property (@(posedge clk) disable iff (!rst_n) regs_all_ctrl.queues_clear |-> all_idle)
  else $error("regs: queues cleared before the units were idle");

  assert property (@(posedge clk) disable iff (!rst_n) regs_queue_db_valid |-> doorbell_open)
  else $error("regs: doorbell passed on while the controller is not ready");

  // The chunk table is rebuilt once after rst_n.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_started_q <= 1'b0;
    end else if (regs_all_ctrl.scan_start) begin
      scan_started_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) regs_all_ctrl.scan_start |-> !scan_started_q)
  else $error("regs: second scan start after reset");

  // A drain never ends in the middle of the rebuild.
  logic cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= regs_all_ctrl.cancel;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   (cancel_q && !regs_all_ctrl.cancel) |-> (chunk_regs_scan_done || !scan_started_q))
  else $error("regs: drain ended before the chunk table rebuild finished");

  // Padding starts only after every fetched command has ended.
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_all_ctrl.pad_start |-> (all_idle && !regs_all_ctrl.fetch && !regs_all_ctrl.cancel))
  else $error("regs: padding started while units were busy or fetching");

  // MSI-X
  assert property (@(posedge clk) disable iff (!rst_n) table_start |-> table_ready)
  else $error("regs: table access started while the table was busy or not yet cleared");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (queue_regs_irq_valid && regs_queue_irq_ready && mask[queue_regs_irq_vector])
                   |=> msg_idle)
  else
    $error("regs: a request on masked vector %0d started a message", $past(queue_regs_irq_vector));

endmodule

bind sm_regs sm_regs_checker u_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wready        (s_axil_wready),
    .s_axil_arready       (s_axil_arready),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .regs_queue_db_valid  (regs_queue_db_valid),
    .regs_queue_db        (regs_queue_db),
    .queue_regs_db_ready  (queue_regs_db_ready),
    .queue_regs_irq_valid (queue_regs_irq_valid),
    .queue_regs_irq_vector(queue_regs_irq_vector),
    .regs_queue_irq_ready (regs_queue_irq_ready),
    .regs_queue_msi_valid (regs_queue_msi_valid),
    .regs_queue_msi       (regs_queue_msi),
    .queue_regs_msi_ready (queue_regs_msi_ready),
    .regs_all_ctrl        (regs_all_ctrl),
    .rdy                  (rdy_q),
    .shst                 (shst_q),
    .all_idle             (all_idle_q),
    .doorbell_open        (cc_q.en && rdy_q),
    .table_start          (table_start),
    .table_ready          (table_ready),
    .mask                 (u_msix.mask_q | {NUM_VECTORS{u_msix.function_mask}}),
    .msg_idle             (u_msix.msg_idle),
    .chunk_regs_scan_done (chunk_regs_scan_done)
);
