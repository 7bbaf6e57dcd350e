// Op ids: free list, id offers, per-op fill flags, frees and credits.
module sm_sched_alloc
  import sm_pkg::*;
#(
    parameter int DIE_IDX_W = 5
) (
    input logic clk,
    input logic rst_n,

    // IDS TO VECTOR AND TO THE SCAN
    output logic            sched_vector_opid_valid,
    output logic [OP_W-1:0] sched_vector_opid,
    input  logic            vector_sched_opid_ready,
    output logic            sched_vector_credit,
    output logic            scan_id_valid,
    output logic [OP_W-1:0] scan_id,
    input  logic            scan_id_take,

    // OP FACTS WRITTEN AT ENQUEUE
    input logic                 info_wr_valid,
    input logic [     OP_W-1:0] info_wr_id,
    input logic [DIE_IDX_W-1:0] info_wr_die,
    input logic                 info_wr_read,
    input logic                 info_wr_bucket,
    input logic                 info_wr_credit,

    // FREES AND FILL NOTICES
    input  logic                     recover_sched_free_valid,
    input  logic          [OP_W-1:0] recover_sched_free,
    output logic                     sched_recover_free_ready,
    input  logic                     wbuf_sched_fill_valid,
    input  sm_fill_done_t            wbuf_sched_fill,
    output logic                     sched_wbuf_fill_ready,

    // EVENTS TO THE DIE QUEUES
    output logic                 read_free_valid,
    output logic [DIE_IDX_W-1:0] read_free_die,
    output logic                 read_free_bucket,
    output logic                 fill_valid,
    output logic [     OP_W-1:0] fill_id,
    output logic                 fill_failed,

    // FILL FLAG LOOKUPS FOR OPS LOADED AT A QUEUE HEAD
    input  logic [1:0][OP_W-1:0] lookup_id,
    output logic [1:0]           lookup_done,
    output logic [1:0]           lookup_failed,
    output logic [1:0]           lookup_copy,    // the failed fill was a copy source's
    output logic                 fill_copy,

    output logic idle
);

  typedef struct packed {
    logic [DIE_IDX_W-1:0] die;
    logic                 is_read;
    logic                 bucket;
    logic                 credit;   // id came from vector
  } op_info_t;

  localparam int INFO_W = $bits(op_info_t);
  localparam int FIFO_CNT_W = $clog2(NUM_OPS + 3);

  // FREE LIST
  // Filled with every id by a counter after reset. Ids come back only
  // through the event stage, one a cycle, once the counter has finished.
  logic                  init_done_q;
  logic [      OP_W-1:0] init_id_q;
  logic                  push;
  logic [      OP_W-1:0] push_id;
  logic                  fifo_out_valid;
  logic [      OP_W-1:0] fifo_out;
  logic                  fifo_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  fifo_in_ready;  // never full: it holds at most every id once
  logic [FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  release_valid;
  logic                  release_q;  // id freed last cycle, back to the list now
  logic [      OP_W-1:0] release_id_q;

  assign push    = !init_done_q || release_q;
  assign push_id = init_done_q ? release_id_q : init_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_id_q   <= '0;
    end else if (!init_done_q) begin
      init_id_q <= init_id_q + 1'b1;
      if (init_id_q == OP_W'(NUM_OPS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  sm_fifo_ram #(
      .WIDTH(OP_W),
      .DEPTH(NUM_OPS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_id),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // ID OFFERS
  // Ids move from the list into a two-entry queue for vector and a
  // register for the scan, on registered room only, so neither taker's
  // handshake reaches back into the list.
  localparam int SKID_CNT_W = 2;
  logic                  vector_pop;
  logic                  skid_in_ready;
  logic [SKID_CNT_W-1:0] skid_count;
  logic                  skid_load;
  logic                  scan_valid_q;
  logic [      OP_W-1:0] scan_id_q;
  logic                  scan_load;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  skid_ready_unused;  // room is read from the count
  /* verilator lint_on UNUSEDSIGNAL */

  assign skid_in_ready = (skid_count != SKID_CNT_W'(2));
  assign skid_load     = fifo_out_valid && skid_in_ready;
  assign scan_load     = fifo_out_valid && !skid_in_ready && !scan_valid_q;
  assign fifo_pop      = skid_load || scan_load;
  assign vector_pop    = sched_vector_opid_valid && vector_sched_opid_ready;

  sm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(2)
  ) u_vector_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_load),
      .in_ready (skid_ready_unused),
      .in_data  (fifo_out),
      .out_valid(sched_vector_opid_valid),
      .out_ready(vector_sched_opid_ready),
      .out_data (sched_vector_opid),
      .count    (skid_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else if (scan_load) begin
      scan_valid_q <= 1'b1;
    end else if (scan_id_take) begin
      scan_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_load) begin
      scan_id_q <= fifo_out;
    end
  end

  assign scan_id_valid = scan_valid_q;
  assign scan_id       = scan_id_q;

  // OP FACTS
  op_info_t info_rd;
  op_info_t info_wr;

  assign info_wr = '{
          die: info_wr_die,
          is_read: info_wr_read,
          bucket: info_wr_bucket,
          credit: info_wr_credit
      };

  // EVENT STAGE
  // One fill notice or free a cycle. A program ends, on the die or dropped,
  // only after its fill notice, so no notice is still due when its id goes
  // back to the list.
  logic          [NUM_OPS-1:0] fill_done_q;
  logic          [NUM_OPS-1:0] fill_failed_q;
  logic                        take_fill;
  logic                        take_free;
  logic                        ev_fill_q;
  logic                        ev_free_q;
  logic          [   OP_W-1:0] ev_id_q;
  logic                        ev_failed_q;
  logic                        ev_copy_q;
  logic          [NUM_OPS-1:0] fill_copy_q;

  // Fills and frees enter through register slices, so their readies come
  // from flops and not from the choice between them.
  logic                        fill_in_valid;
  sm_fill_done_t               fill_in;
  logic                        free_in_valid;
  logic          [   OP_W-1:0] free_in;

  sm_skid #(
      .WIDTH($bits(sm_fill_done_t))
  ) u_fill_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_sched_fill_valid),
      .in_ready (sched_wbuf_fill_ready),
      .in_data  (wbuf_sched_fill),
      .out_valid(fill_in_valid),
      .out_ready(take_fill),
      .out_data (fill_in)
  );

  sm_skid #(
      .WIDTH(OP_W)
  ) u_free_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recover_sched_free_valid),
      .in_ready (sched_recover_free_ready),
      .in_data  (recover_sched_free),
      .out_valid(free_in_valid),
      .out_ready(take_free),
      .out_data (free_in)
  );

  assign take_fill = init_done_q && fill_in_valid;
  assign take_free = init_done_q && free_in_valid && !fill_in_valid;

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH(INFO_W)
  ) u_info (
      .clk    (clk),
      .rd_en  (take_free),
      .rd_addr(free_in),
      .rd_data(info_rd),
      .wr_en  (info_wr_valid),
      .wr_addr(info_wr_id),
      .wr_data(info_wr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_fill_q <= 1'b0;
      ev_free_q <= 1'b0;
    end else begin
      ev_fill_q <= take_fill;
      ev_free_q <= take_free;
    end
  end

  always_ff @(posedge clk) begin
    if (take_fill) begin
      ev_id_q     <= fill_in.op;
      ev_failed_q <= fill_in.failed;
      ev_copy_q   <= fill_in.copy_source;
    end else if (take_free) begin
      ev_id_q <= free_in;
    end
  end

  assign release_valid = ev_free_q;

  // the list takes the id a cycle later, off the flag lookup path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid) begin
      release_id_q <= ev_id_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done_q   <= '0;
      fill_failed_q <= '0;
      fill_copy_q   <= '0;
    end else begin
      if (ev_fill_q) begin
        fill_done_q[ev_id_q]   <= 1'b1;
        fill_failed_q[ev_id_q] <= ev_failed_q;
        fill_copy_q[ev_id_q]   <= ev_copy_q;
      end
      if (release_valid) begin
        fill_done_q[ev_id_q]   <= 1'b0;
        fill_failed_q[ev_id_q] <= 1'b0;
        fill_copy_q[ev_id_q]   <= 1'b0;
      end
    end
  end

  assign read_free_valid  = ev_free_q && info_rd.is_read;
  assign read_free_die    = info_rd.die;
  assign read_free_bucket = info_rd.bucket;
  assign fill_valid       = ev_fill_q;
  assign fill_id          = ev_id_q;
  assign fill_failed      = ev_failed_q;
  assign fill_copy        = ev_copy_q;

  // Lookups see the notice being applied this cycle.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      lookup_done[i]   = fill_done_q[lookup_id[i]];
      lookup_failed[i] = fill_failed_q[lookup_id[i]];
      lookup_copy[i]   = fill_copy_q[lookup_id[i]];
      if (ev_fill_q && (ev_id_q == lookup_id[i])) begin
        lookup_done[i]   = 1'b1;
        lookup_failed[i] = ev_failed_q;
        lookup_copy[i]   = ev_copy_q;
      end
    end
  end

  // CREDITS AND IDLE
  localparam int ALLOC_W = OP_W + 1;
  logic [ALLOC_W-1:0] allocated_q;
  logic               credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      credit_q    <= 1'b0;
    end else begin
      allocated_q <= allocated_q + ALLOC_W'(vector_pop) + ALLOC_W'(scan_id_take) - ALLOC_W'(release_q);
      credit_q <= release_valid && info_rd.credit;
    end
  end

  assign sched_vector_credit = credit_q;
  assign idle                = (allocated_q == '0);

endmodule
