// CQE posting, host write acknowledgements and tag return.
module sm_queue_post
  import sm_pkg::*;
#(
    localparam int BASE_W = 52  // queue base, 4 KiB aligned
) (
    input logic clk,
    input logic rst_n,

    // COMPLETION REQUESTS
    input  logic        admin_queue_cqe_valid,
    input  sm_cqe_req_t admin_queue_cqe,
    output logic        queue_admin_cqe_ready,
    input  logic        recover_queue_cqe_valid,
    input  sm_cqe_req_t recover_queue_cqe,
    output logic        queue_recover_cqe_ready,

    // QUEUE STATE
    input  logic [QUEUE_SLOTS-1:0][QID_W-1:0] sq_cqid,
    input  logic [QUEUE_SLOTS-1:0][      9:0] sq_head,
    input  logic [QUEUE_SLOTS-1:0][      9:0] cq_size,
    input  logic [QUEUE_SLOTS-1:0][      9:0] cq_head,
    input  logic [QUEUE_SLOTS-1:0][      9:0] cq_tail,
    input  logic [QUEUE_SLOTS-1:0]            cq_phase,
    input  logic [QUEUE_SLOTS-1:0]            cq_ien,
    input  logic [QUEUE_SLOTS-1:0][VEC_W-1:0] cq_vector,
    output logic                              base_rd_en,
    output logic [      QID_W-1:0]            base_rd_addr,
    input  logic [     BASE_W-1:0]            base_rd_data,

    // POSTING EVENTS
    output logic             post_valid,   // CQ tail moves
    output logic [QID_W-1:0] post_cq,
    output logic [      9:0] post_tail,
    output logic             post_phase,
    output logic             ack_valid,    // CQE write acknowledged
    output logic [QID_W-1:0] ack_sq,
    output logic             ack_has_tag,
    output logic             write_error,
    output logic             idle,

    // INTERRUPT AND ERROR EVENTS
    output logic irq_done_valid,  // CQE acknowledged on a queue with interrupts
    output logic [VEC_W-1:0] irq_done_vector,
    output logic error_valid,  // CQE posted with a status other than success
    output sm_cqe_error_t error,

    // HOST WRITES
    output logic            queue_dma_wr_valid,
    output sm_host_wr_req_t queue_dma_wr,
    input  logic            dma_queue_wr_ready,
    input  logic            dma_queue_wr_ack_valid,
    input  logic            dma_queue_wr_ack_error,

    // TAGS AND MESSAGES
    output logic                queue_vector_tag_free_valid,
    output logic    [TAG_W-1:0] queue_vector_tag_free,
    input  logic                regs_queue_msi_valid,
    input  sm_msi_t             regs_queue_msi,
    output logic                queue_regs_msi_ready
);

  localparam int ACK_DEPTH = 16;  // host writes awaiting their response
  localparam int ACK_CNT_W = $clog2(ACK_DEPTH + 1);
  localparam int CQE_BYTES = 16;

  typedef struct packed {
    logic             is_msi;
    logic             has_tag;
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] sq;
    logic             ien;
    logic [VEC_W-1:0] vector;
  } ack_entry_t;

  // REQUEST STAGE
  logic                            admin_valid;
  logic                            admin_take;
  sm_cqe_req_t                     admin_req;
  logic                            recover_valid;
  logic                            recover_take;
  sm_cqe_req_t                     recover_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [          1:0] admin_count;  // occupancies, read by the bound checker
  logic            [          1:0] recover_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            from_admin;
  logic                            last_admin_q;
  logic                            take_request;
  logic                            req_valid_q;
  sm_cqe_req_t                     req_q;
  logic                            req_move;

  // LOOKUP STAGE
  logic                            look_valid_q;
  sm_cqe_req_t                     look_req_q;
  logic            [    QID_W-1:0] look_cq_q;
  logic            [          9:0] look_head_q;
  logic                            look_move;
  logic            [          9:0] tail_now;
  logic            [          9:0] tail_next;
  logic                            cq_full;
  logic                            look_post;

  // BUILD STAGE
  logic                            build_valid_q;
  sm_cqe_req_t                     build_req_q;
  logic            [          9:0] build_sq_head_q;
  logic            [          9:0] build_tail_q;
  logic                            build_phase_q;
  logic                            build_ien_q;
  logic            [    VEC_W-1:0] build_vector_q;
  logic                            build_move;
  logic            [         31:0] cqe_dw2;
  logic            [         31:0] cqe_dw3;

  // WRITE STAGE
  logic                            msi_load;
  logic                            msi_valid_q;
  sm_msi_t                         msi_q;
  logic                            wr_valid_q;
  sm_host_wr_req_t                 wr_q;
  logic                            wr_free;
  logic                            take_msi;
  ack_entry_t                      ack_push;
  logic                            ack_push_valid;
  ack_entry_t                      ack_head;
  logic                            ack_room;
  logic                            ack_pending;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ACK_CNT_W-1:0] ack_count;  // occupancy, read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            ack_cqe;

  // TAGS
  logic                            tag_free_valid_q;
  logic            [    TAG_W-1:0] tag_free_q;
  logic            [          2:0] page_low;
  logic            [   BASE_W-3:0] base_high_next;
  logic            [   BASE_W-1:0] cqe_page;

  // INPUT BUFFERS
  // Each source has two entries of its own, so its ready comes from a flop
  // and not from the CQ check further down.
  sm_fifo #(
      .WIDTH($bits(sm_cqe_req_t)),
      .DEPTH(2)
  ) u_admin_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admin_queue_cqe_valid),
      .in_ready (queue_admin_cqe_ready),
      .in_data  (admin_queue_cqe),
      .out_valid(admin_valid),
      .out_ready(admin_take),
      .out_data (admin_req),
      .count    (admin_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_cqe_req_t)),
      .DEPTH(2)
  ) u_recover_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recover_queue_cqe_valid),
      .in_ready (queue_recover_cqe_ready),
      .in_data  (recover_queue_cqe),
      .out_valid(recover_valid),
      .out_ready(recover_take),
      .out_data (recover_req),
      .count    (recover_count)
  );

  // REQUEST SELECTION
  // The two sources alternate when both wait.
  assign req_move     = look_move || !look_valid_q;
  assign from_admin   = admin_valid && (!recover_valid || !last_admin_q);
  assign take_request = (!req_valid_q || req_move) && (admin_valid || recover_valid);
  assign admin_take   = take_request && from_admin;
  assign recover_take = take_request && !from_admin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      last_admin_q <= 1'b0;
    end else begin
      if (take_request) begin
        req_valid_q  <= 1'b1;
        last_admin_q <= from_admin;
      end else if (req_move) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_request) begin
      req_q <= from_admin ? admin_req : recover_req;
    end
  end

  // CQ LOOKUP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else if (req_move) begin
      look_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req_move && req_valid_q) begin
      look_req_q  <= req_q;
      look_cq_q   <= (req_q.sqid == '0) ? '0 : sq_cqid[req_q.sqid];
      look_head_q <= sq_head[req_q.sqid];
    end
  end

  // SLOT CHECK
  // Every fetched command holds a free entry of its CQ, so a full CQ is never
  // seen here. The post still waits on one, so that a completion nobody
  // fetched cannot overwrite an entry the host has not read.
  assign tail_now     = cq_tail[look_cq_q];
  assign tail_next    = (tail_now == cq_size[look_cq_q]) ? '0 : tail_now + 1'b1;
  assign cq_full      = (tail_next == cq_head[look_cq_q]);
  assign build_move   = !build_valid_q || (!take_msi && wr_free && ack_room);
  assign look_post    = look_valid_q && !cq_full && build_move;
  assign look_move    = look_post;

  assign base_rd_en   = look_post;
  assign base_rd_addr = look_cq_q;

  assign post_valid   = look_post;
  assign post_cq      = look_cq_q;
  assign post_tail    = tail_next;
  assign post_phase   = (tail_next == '0) ? !cq_phase[look_cq_q] : cq_phase[look_cq_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_q <= 1'b0;
    end else if (look_post) begin
      build_valid_q <= 1'b1;
    end else if (build_move) begin
      build_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (look_post) begin
      build_req_q     <= look_req_q;
      build_sq_head_q <= look_head_q;
      build_tail_q    <= tail_now;
      build_phase_q   <= cq_phase[look_cq_q];
      build_ien_q     <= cq_ien[look_cq_q];
      build_vector_q  <= cq_vector[look_cq_q];
    end
  end

  // CQE
  assign cqe_dw2 = {16'(build_req_q.sqid), 6'd0, build_sq_head_q};
  assign cqe_dw3 = {
    4'd0, build_req_q.status[10:8], build_req_q.status[7:0], build_phase_q, build_req_q.cid
  };

  // CQE PAGE
  // The base is read in this stage, so the page sum is a carry select and
  // the tail bits only steer the mux.
  assign page_low = {1'b0, base_rd_data[1:0]} + {1'b0, build_tail_q[9:8]};
  assign base_high_next = base_rd_data[BASE_W-1:2] + 1'b1;
  assign cqe_page = {page_low[2] ? base_high_next : base_rd_data[BASE_W-1:2], page_low[1:0]};

  // MSI-X MESSAGE
  // A message first waits in a register of its own, so that its ready is a
  // flop and never follows the host port's ready.
  assign queue_regs_msi_ready = !msi_valid_q;
  assign msi_load = regs_queue_msi_valid && !msi_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_valid_q <= 1'b0;
    end else if (msi_load) begin
      msi_valid_q <= 1'b1;
    end else if (take_msi) begin
      msi_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (msi_load) begin
      msi_q <= regs_queue_msi;
    end
  end

  // HOST WRITE
  // An MSI-X message goes ahead of a waiting CQE. Its data is copied to every
  // dword lane, so the lane of the address carries it whatever the offset.
  assign wr_free  = !wr_valid_q || dma_queue_wr_ready;
  assign take_msi = msi_valid_q && wr_free && ack_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else if (take_msi || (build_valid_q && build_move)) begin
      wr_valid_q <= 1'b1;
    end else if (dma_queue_wr_ready) begin
      wr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_msi) begin
      wr_q.addr   <= msi_q.addr;
      wr_q.data   <= {4{msi_q.data}};
      wr_q.nbytes <= 5'd4;
      wr_q.is_msi <= 1'b1;
    end else if (build_valid_q && build_move) begin
      wr_q.addr   <= {cqe_page, build_tail_q[7:0], 4'd0};
      wr_q.data   <= {cqe_dw3, cqe_dw2, build_req_q.dw1, build_req_q.dw0};
      wr_q.nbytes <= 5'(CQE_BYTES);
      wr_q.is_msi <= 1'b0;
    end
  end

  assign queue_dma_wr_valid = wr_valid_q;
  assign queue_dma_wr       = wr_q;

  // ACKNOWLEDGEMENT ORDER
  always_comb begin
    ack_push = '0;
    if (take_msi) begin
      ack_push.is_msi = 1'b1;
    end else begin
      ack_push.has_tag = build_req_q.has_tag;
      ack_push.tag     = build_req_q.tag;
      ack_push.sq      = build_req_q.sqid;
      ack_push.ien     = build_ien_q;
      ack_push.vector  = build_vector_q;
    end
  end

  assign ack_push_valid = take_msi || (build_valid_q && build_move);

  sm_fifo #(
      .WIDTH($bits(ack_entry_t)),
      .DEPTH(ACK_DEPTH)
  ) u_ack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_push_valid),
      .in_ready (ack_room),
      .in_data  (ack_push),
      .out_valid(ack_pending),
      .out_ready(dma_queue_wr_ack_valid),
      .out_data (ack_head),
      .count    (ack_count)
  );

  assign ack_cqe     = dma_queue_wr_ack_valid && !ack_head.is_msi;
  assign ack_valid   = ack_cqe;
  assign ack_sq      = ack_head.sq;
  assign ack_has_tag = ack_head.has_tag;
  assign write_error = dma_queue_wr_ack_valid && dma_queue_wr_ack_error;

  // TAG RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_valid_q <= 1'b0;
      tag_free_q       <= '0;
    end else begin
      tag_free_valid_q <= ack_cqe && ack_head.has_tag;
      if (ack_cqe) begin
        tag_free_q <= ack_head.tag;
      end
    end
  end

  assign queue_vector_tag_free_valid = tag_free_valid_q;
  assign queue_vector_tag_free       = tag_free_q;

  // INTERRUPT EVENTS
  assign irq_done_valid              = ack_cqe && ack_head.ien;
  assign irq_done_vector             = ack_head.vector;

  // ERROR EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= look_post && (look_req_q.status != ST_SUCCESS);
    end
  end

  always_ff @(posedge clk) begin
    if (look_post) begin
      error.kind   <= ERR_CQE_STATUS;
      error.sqid   <= look_req_q.sqid;
      error.cid    <= look_req_q.cid;
      error.status <= look_req_q.status;
    end
  end

  assign idle = !admin_valid && !recover_valid && !req_valid_q && !look_valid_q && !build_valid_q && !msi_valid_q
             && !wr_valid_q && !ack_pending;

endmodule
