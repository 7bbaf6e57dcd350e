// Dispatch: pairs entries with their check and lookup answers and sends each to its path.
module sm_vector_dispatch
  import sm_pkg::*;
  import sm_vector_pkg::*;
#(
    parameter int ENTRY_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // CHECKED ENTRIES
    input logic entry_valid,
    input sm_vec_entry_t entry,
    input logic [SECTOR_W-1:0] entry_sector,
    output logic entry_ready,
    input logic chunk_vector_rsp_valid,
    input sm_check_rsp_t chunk_vector_rsp,

    // BUFFER
    output logic                        vector_wbuf_lookup_valid,
    output sm_lookup_req_t              vector_wbuf_lookup,
    input  logic                        wbuf_vector_lookup_ready,
    input  logic                        wbuf_vector_lookup_rsp_valid,
    input  sm_lookup_rsp_t              wbuf_vector_lookup_rsp,
    input  logic                        wbuf_vector_slot_valid,
    input  logic           [SLOT_W-1:0] wbuf_vector_slot,
    output logic                        vector_wbuf_slot_ready,
    output logic                        vector_wbuf_reserve_valid,
    output sm_reserve_t                 vector_wbuf_reserve,
    input  logic                        wbuf_vector_reserve_ready,

    // OPERATIONS
    input  logic              sched_vector_opid_valid,
    input  logic   [OP_W-1:0] sched_vector_opid,
    output logic              vector_sched_opid_ready,
    output logic              vector_sched_op_valid,
    output sm_op_t            vector_sched_op,
    input  logic              sched_vector_op_ready,

    // HOST TRANSFERS AND ERRORS
    output logic          vector_dma_fill_valid,
    output sm_fill_req_t  vector_dma_fill,
    input  logic          dma_vector_fill_ready,
    output logic          vector_dma_bufrd_valid,
    output sm_bufrd_req_t vector_dma_bufrd,
    input  logic          dma_vector_bufrd_ready,
    output logic          vector_recover_err_valid,
    output sm_entry_err_t vector_recover_err,
    input  logic          recover_vector_err_ready,

    // COPIES
    output logic          vector_dma_copy_dest_valid,
    output sm_copy_dest_t vector_dma_copy_dest,
    input  logic          dma_vector_copy_dest_ready,
    output logic          vector_wbuf_copy_valid,
    output sm_slot_copy_t vector_wbuf_copy,
    input  logic          wbuf_vector_copy_ready,

    // RESOURCE RETURNS
    output logic [CREDIT_RET_W-1:0] credit_return,
    output logic                    write_entry_done,
    output logic                    slot_taken,        // a slot left the free list
    output logic [             1:0] slots_held,        // taken from the buffer, not yet used
    output logic [  FILL_CNT_W-1:0] fill_used
);

  localparam int COUNT_W = $clog2(ENTRY_DEPTH + 1);

  typedef struct packed {
    logic                   read;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [SECTOR_W-1:0]    sector;
  } check_info_t;

  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic                win_valid;
    logic [WIN_W-1:0]    window;
  } check_answer_t;

  typedef enum logic [2:0] {
    ROUTE_ERROR,
    ROUTE_BUFFER,
    ROUTE_NAND,
    ROUTE_WRITE,
    ROUTE_ERASE,
    ROUTE_SOURCE   // copy source, held until its destination arrives
  } route_e;

  // the source of the copy entry at the head
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic                hit;
    logic [SLOT_W-1:0]   slot;
    logic                credit;
    logic [DIE_W-1:0]    die;
    logic [CHUNK_W-1:0]  chunk;
    logic [WL_W-1:0]     wl;
    logic [1:0]          page;
    logic [1:0]          slice;
  } copy_source_t;

  // ENTRY QUEUE
  // Every entry waits here in check order. Its issue needed a free place, so
  // the answer queues below, which never hold more entries, never overflow.
  logic                        queued_valid;
  sm_vec_entry_t               queued;
  logic                        queued_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [COUNT_W-1:0] entry_count;
  logic                        info_in_ready;
  logic          [COUNT_W-1:0] info_count;
  logic                        info_valid;
  logic                        rsp_in_ready;
  logic          [COUNT_W-1:0] rsp_count;
  logic                        lookup_in_ready;
  logic          [COUNT_W-1:0] lookup_count;
  logic                        hit_in_ready;
  logic          [COUNT_W-1:0] hit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(sm_vec_entry_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_data  (entry),
      .out_valid(queued_valid),
      .out_ready(queued_pop),
      .out_data (queued),
      .count    (entry_count)
  );

  // ANSWER REGISTERS
  // The chunk table and the buffer answer without a ready. Their answers are
  // registered on arrival, so the port valids reach no queue write.
  logic           answer_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_check_rsp_t  answer_q;  // state and WP serve the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic           hit_valid_q;
  sm_lookup_rsp_t hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      hit_valid_q    <= 1'b0;
    end else begin
      answer_valid_q <= chunk_vector_rsp_valid;
      hit_valid_q    <= wbuf_vector_lookup_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    answer_q <= chunk_vector_rsp;
    hit_q    <= wbuf_vector_lookup_rsp;
  end

  // CHECK ANSWERS AND LOOKUPS
  check_info_t    info_in;
  check_info_t    info;
  logic           queued_rsp_valid;
  check_answer_t  rsp_in;
  check_answer_t  queued_rsp;
  logic           queued_rsp_pop;
  logic           lookup_push;
  sm_lookup_req_t lookup_in;
  logic           queued_hit_valid;
  sm_lookup_rsp_t queued_hit;
  logic           queued_hit_pop;

  assign info_in.read   = (entry.kind == CMD_READ) || ((entry.kind == CMD_COPY) && !entry.dest);
  assign info_in.chunk  = {entry.die, entry.chunk};
  assign info_in.sector = entry_sector;

  sm_fifo #(
      .WIDTH($bits(check_info_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid && entry.check),
      .in_ready (info_in_ready),
      .in_data  (info_in),
      .out_valid(info_valid),
      .out_ready(answer_valid_q),
      .out_data (info),
      .count    (info_count)
  );

  assign rsp_in.status    = answer_q.status;
  assign rsp_in.win_valid = answer_q.win_valid;
  assign rsp_in.window    = answer_q.window;

  sm_fifo #(
      .WIDTH($bits(check_answer_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (answer_valid_q),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(queued_rsp_valid),
      .out_ready(queued_rsp_pop),
      .out_data (queued_rsp),
      .count    (rsp_count)
  );

  // a read below WP of a chunk with a window may still sit in the buffer
  assign lookup_push = answer_valid_q && info.read && answer_q.win_valid && (answer_q.status == ST_SUCCESS);
  assign lookup_in.window = answer_q.window;
  assign lookup_in.chunk = info.chunk;
  assign lookup_in.sector = info.sector;

  logic           lookup_out_valid;
  logic           lookup_out_ready;
  sm_lookup_req_t lookup_out;

  sm_fifo #(
      .WIDTH($bits(sm_lookup_req_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_lookup (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_push),
      .in_ready (lookup_in_ready),
      .in_data  (lookup_in),
      .out_valid(lookup_out_valid),
      .out_ready(lookup_out_ready),
      .out_data (lookup_out),
      .count    (lookup_count)
  );

  // lookups leave from flops
  sm_skid #(
      .WIDTH($bits(sm_lookup_req_t))
  ) u_lookup_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_out_valid),
      .in_ready (lookup_out_ready),
      .in_data  (lookup_out),
      .out_valid(vector_wbuf_lookup_valid),
      .out_ready(wbuf_vector_lookup_ready),
      .out_data (vector_wbuf_lookup)
  );

  sm_fifo #(
      .WIDTH($bits(sm_lookup_rsp_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_hit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid_q),
      .in_ready (hit_in_ready),
      .in_data  (hit_q),
      .out_valid(queued_hit_valid),
      .out_ready(queued_hit_pop),
      .out_data (queued_hit),
      .count    (hit_count)
  );

  // HEAD STAGE
  // The head entry waits in registers with its check answer and lookup
  // answer, so the route and the readies to the scheduler and the buffer
  // start from flops.
  logic                       queued_lookup;
  logic                       queued_ready;
  logic                       head_load;
  logic                       head_pop;
  logic                       head_valid_q;
  sm_vec_entry_t              head_q;
  check_answer_t              rsp_q;
  logic          [SLOT_W-1:0] hit_slot_q;

  assign queued_lookup = queued.check && ((queued.kind == CMD_READ) || ((queued.kind == CMD_COPY) && !queued.dest))
                      && queued_rsp.win_valid && (queued_rsp.status == ST_SUCCESS);
  assign queued_ready = queued_valid && (!queued.check || queued_rsp_valid)
                     && (!queued_lookup || queued_hit_valid);
  assign head_load = queued_ready && (!head_valid_q || head_pop);
  assign queued_pop = head_load;
  assign queued_rsp_pop = head_load && queued.check;
  assign queued_hit_pop = head_load && queued_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (head_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= queued;
    end
    if (head_load && queued.check) begin
      rsp_q <= queued_rsp;
    end
    if (head_load && queued_lookup) begin
      hit_slot_q <= queued_hit.slot;
    end
  end

  // ROUTE OF THE HEAD ENTRY
  // The route is found as an entry enters the head stage. A later entry of a
  // write run takes the run's status, which the head's pop can set in that
  // same cycle.
  logic                        pend_valid_q;
  logic                        pend_closed_q;
  logic         [   DIE_W-1:0] pend_die_q;
  logic         [ CHUNK_W-1:0] pend_chunk_q;
  logic         [    WL_W-1:0] pend_wl_q;
  logic         [         1:0] pend_page_q;
  logic         [         1:0] pend_first_q;
  logic         [         1:0] pend_slice_q;  // last sector taken
  logic         [         2:0] pend_count_q;
  logic         [   TAG_W-1:0] pend_tag_q;
  logic         [ ENTRY_W-1:0] pend_entry_q;  // first entry
  logic         [ ENTRY_W-1:0] pend_last_q;  // last entry taken
  logic         [STATUS_W-1:0] run_status_q;
  logic         [   WIN_W-1:0] run_window_q;
  logic         [    OP_W-1:0] wl_op_q;
  logic         [ ENTRY_W-1:0] wl_entry_q;
  logic                        pend_copy_q;  // the pending read is a copy source
  copy_source_t                source_q;
  logic         [         2:0] copy_wls_q;  // destination word lines of the copy so far

  logic         [STATUS_W-1:0] status_q;
  route_e                      route_q;
  logic                        source_hit_q;

  logic         [STATUS_W-1:0] own_status;
  logic         [STATUS_W-1:0] run_status_next;
  logic         [STATUS_W-1:0] queued_status;
  route_e                      queued_route;
  logic         [   WIN_W-1:0] window;
  logic                        merge;
  logic                        copy_merge;  // the head's source joins the pending copy read
  logic                        wl_first;
  logic                        wl_last;
  logic                        run_head;  // first entry of a write or copy destination run
  logic                        copy_dest;
  logic                        source_ok;
  logic                        source_nand;

  assign own_status = head_q.check ? rsp_q.status : head_q.status;
  assign run_head = ((head_q.kind == CMD_WRITE) || head_q.dest) && !head_q.follower;
  assign run_status_next = (head_pop && run_head) ? own_status : run_status_q;
  assign copy_dest = (head_q.kind == CMD_COPY) && head_q.dest;
  assign source_ok = (source_q.status == ST_SUCCESS);
  assign source_nand = source_ok && !source_q.hit;
  assign queued_status = queued.follower ? run_status_next
                       : queued.check ? queued_rsp.status : queued.status;
  assign window = head_q.follower ? run_window_q : rsp_q.window;
  assign wl_first = (head_q.page == 2'd0) && (head_q.slice == 2'd0);
  assign wl_last = (head_q.page == 2'd2) && (head_q.slice == 2'd3);

  always_comb begin
    if ((queued.kind == CMD_COPY) && !queued.dest) begin
      queued_route = ROUTE_SOURCE;
    end else if (queued_status != ST_SUCCESS) begin
      queued_route = ROUTE_ERROR;
    end else begin
      case (queued.kind)
        CMD_READ:  queued_route = (queued_lookup && queued_hit.hit) ? ROUTE_BUFFER : ROUTE_NAND;
        CMD_WRITE: queued_route = ROUTE_WRITE;
        CMD_RESET: queued_route = ROUTE_ERASE;
        CMD_COPY:  queued_route = ROUTE_WRITE;
        default:   queued_route = ROUTE_ERROR;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      status_q     <= queued_status;
      route_q      <= queued_route;
      source_hit_q <= queued_lookup && queued_hit.hit;
    end
  end

  assign merge = pend_valid_q && !pend_closed_q
              && (head_q.tag == pend_tag_q) && (head_q.entry == pend_last_q + 1'b1)
              && (head_q.die == pend_die_q) && (head_q.chunk == pend_chunk_q)
              && (head_q.wl == pend_wl_q) && (head_q.page == pend_page_q)
              && (head_q.slice == pend_slice_q + 1'b1);

  // A copy source in NAND joins the pending read when it is the next sector
  // of the same page for the next entry, as a host read does. Its
  // destination's reservation and program op go out while the read waits.
  assign copy_merge = pend_valid_q && !pend_closed_q && pend_copy_q && copy_dest && source_nand
                   && (head_q.tag == pend_tag_q) && (head_q.entry == pend_last_q + 1'b1)
                   && (source_q.die == pend_die_q) && (source_q.chunk == pend_chunk_q)
                   && (source_q.wl == pend_wl_q) && (source_q.page == pend_page_q)
                   && (source_q.slice == pend_slice_q + 1'b1);

  // OUTPUT ROOM
  logic              err_in_ready;
  logic              bufrd_in_ready;
  logic              op_in_ready;
  logic              reserve_in_ready;
  logic              drop_in_ready;
  logic              copy_dest_in_ready;
  logic              opid_ok;
  logic              slot_ok;

  // SLOT INTAKE
  // Slots wait in a two-entry queue, so the ready returned to the buffer
  // comes from its count.
  logic [SLOT_W-1:0] slot;
  logic              take_slot;

  sm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_vector_slot_valid),
      .in_ready (vector_wbuf_slot_ready),
      .in_data  (wbuf_vector_slot),
      .out_valid(slot_ok),
      .out_ready(take_slot),
      .out_data (slot),
      .count    (slots_held)
  );

  assign slot_taken = wbuf_vector_slot_valid && vector_wbuf_slot_ready;

  // ACTIONS
  // A NAND read waits in the pending register for the next sectors of its
  // page. Anything else that goes to the scheduler waits until it has left,
  // so every die sees its ops in check order.
  logic flush_wanted;
  logic flush_ready;
  logic flush;
  logic go_ready;  // all but the op id is there
  logic needs_opid;
  logic go;
  logic consumes_op;

  assign flush_wanted = pend_valid_q
                     && (pend_closed_q
                      || (head_valid_q && (((route_q == ROUTE_NAND) && !merge)
                                         || ((route_q == ROUTE_WRITE) && !copy_merge)
                                         || (route_q == ROUTE_ERASE))));
  assign flush_ready = flush_wanted && op_in_ready;
  assign flush = flush_ready && opid_ok;

  // OP IDS
  // An op id waits in the id register until its op goes out. The ready to
  // the scheduler is a flop, raised a cycle after dispatch first wants an id
  // that it does not hold. A want lasts until an id serves it, so an id is
  // held only for an op on its way and the scheduler still goes idle.
  logic            id_valid_q;
  logic [OP_W-1:0] id_q;
  logic            id_ready_q;
  logic            id_take;
  logic            id_use;
  logic            id_wanted;

  assign opid_ok = id_valid_q;
  assign id_take = sched_vector_opid_valid && id_ready_q;
  assign id_use = flush || (head_pop && needs_opid);
  assign id_wanted = flush_wanted || (head_valid_q && needs_opid && (!pend_valid_q || copy_merge));
  assign vector_sched_opid_ready = id_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_valid_q <= 1'b0;
      id_ready_q <= 1'b0;
    end else begin
      id_valid_q <= id_valid_q ? !id_use : id_take;
      id_ready_q <= id_wanted && !id_valid_q && !id_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!id_valid_q) begin
      id_q <= sched_vector_opid;
    end
  end

  always_comb begin
    // A copy destination that failed drops its source's reader reference,
    // and one that passed reports a failed source.
    case (route_q)
      ROUTE_ERROR: go_ready = err_in_ready && (!copy_dest || !source_q.hit || drop_in_ready);
      ROUTE_BUFFER: go_ready = bufrd_in_ready;
      ROUTE_NAND: go_ready = merge || !pend_valid_q || flush;
      ROUTE_WRITE:
      go_ready = (!pend_valid_q || copy_merge) && slot_ok && reserve_in_ready
                      && (!wl_last || op_in_ready)
                      && (!copy_dest || (source_nand ? copy_dest_in_ready : err_in_ready));
      ROUTE_ERASE: go_ready = !pend_valid_q && op_in_ready;
      ROUTE_SOURCE: go_ready = 1'b1;
      default: go_ready = 1'b0;
    endcase
  end

  // An id-taking head waits for the pending read to leave unless it joins
  // it, so a flush and such a head never use an id in the same cycle.
  assign needs_opid = ((route_q == ROUTE_WRITE) && wl_first) || (route_q == ROUTE_ERASE);
  assign go = go_ready && (!needs_opid || opid_ok);
  assign head_pop = head_valid_q && go;
  assign consumes_op = ((route_q == ROUTE_NAND) && !merge) || ((route_q == ROUTE_WRITE) && wl_first)
                    || (route_q == ROUTE_ERASE);

  assign take_slot = head_pop && (route_q == ROUTE_WRITE);

  // A copy settles its source's credit at the destination, and gives back
  // the word-line credits it did not use at its last destination. Only an
  // admitted copy, whose destinations hold slots, was charged for them.
  logic [2:0] copy_wls_next;
  logic [2:0] copy_extra;

  assign copy_wls_next = ((head_q.entry == '0) ? 3'd0 : copy_wls_q) + 3'((route_q == ROUTE_WRITE) && wl_first);
  assign copy_extra = wl_credits(head_q.entry) - copy_wls_next;

  always_comb begin
    credit_return = '0;
    if (head_pop && copy_dest) begin
      credit_return = CREDIT_RET_W'(source_q.credit && !((route_q == ROUTE_WRITE) && source_nand && !copy_merge))
                    + ((head_q.last && head_q.slot) ? CREDIT_RET_W'(copy_extra) : '0);
    end else if (head_pop && (route_q != ROUTE_SOURCE)) begin
      credit_return = CREDIT_RET_W'(head_q.credit && !consumes_op);
    end
  end

  assign write_entry_done = head_pop && head_q.slot;

  // PENDING READ AND RUN STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q  <= 1'b0;
      pend_closed_q <= 1'b0;
    end else begin
      if (head_pop && (route_q == ROUTE_NAND)) begin
        pend_valid_q  <= 1'b1;
        pend_closed_q <= head_q.last || (head_q.slice == 2'd3);
      end else if (head_pop && (route_q == ROUTE_WRITE) && copy_dest && source_nand) begin
        pend_valid_q  <= 1'b1;
        pend_closed_q <= head_q.last || (source_q.slice == 2'd3);
      end else if (flush) begin
        pend_valid_q <= 1'b0;
      end else if (head_pop && ((route_q == ROUTE_ERROR) || (route_q == ROUTE_BUFFER))) begin
        pend_closed_q <= 1'b1;
      end
    end
  end

  // The codewords of a copy read carry the entry whose destination slot they
  // fill, because its entries are consecutive like those of a host read.
  always_ff @(posedge clk) begin
    if (head_pop && (route_q == ROUTE_WRITE) && copy_dest && source_nand && copy_merge) begin
      pend_slice_q <= source_q.slice;
      pend_count_q <= pend_count_q + 1'b1;
      pend_last_q  <= head_q.entry;
    end else if (head_pop && (route_q == ROUTE_WRITE) && copy_dest && source_nand) begin
      pend_copy_q  <= 1'b1;
      pend_die_q   <= source_q.die;
      pend_chunk_q <= source_q.chunk;
      pend_wl_q    <= source_q.wl;
      pend_page_q  <= source_q.page;
      pend_first_q <= source_q.slice;
      pend_slice_q <= source_q.slice;
      pend_count_q <= 3'd1;
      pend_tag_q   <= head_q.tag;
      pend_entry_q <= head_q.entry;
      pend_last_q  <= head_q.entry;
    end
    if (head_pop && (route_q == ROUTE_NAND)) begin
      pend_copy_q  <= 1'b0;
      pend_slice_q <= head_q.slice;
      pend_last_q  <= head_q.entry;
      if (merge) begin
        pend_count_q <= pend_count_q + 1'b1;
      end else begin
        pend_die_q   <= head_q.die;
        pend_chunk_q <= head_q.chunk;
        pend_wl_q    <= head_q.wl;
        pend_page_q  <= head_q.page;
        pend_first_q <= head_q.slice;
        pend_count_q <= 3'd1;
        pend_tag_q   <= head_q.tag;
        pend_entry_q <= head_q.entry;
      end
    end
    if (head_pop && run_head) begin
      run_status_q <= own_status;
      run_window_q <= rsp_q.window;
    end
    if (head_pop && (route_q == ROUTE_WRITE) && wl_first) begin
      wl_op_q    <= id_q;
      wl_entry_q <= head_q.entry;
    end
    if (head_pop && (route_q == ROUTE_SOURCE)) begin
      source_q.status <= status_q;
      source_q.hit    <= source_hit_q;
      source_q.slot   <= hit_slot_q & {SLOT_W{source_hit_q}};  // known on a miss, which loads no slot
      source_q.credit <= head_q.credit;
      source_q.die    <= head_q.die;
      source_q.chunk  <= head_q.chunk;
      source_q.wl     <= head_q.wl;
      source_q.page   <= head_q.page;
      source_q.slice  <= head_q.slice;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wls_q <= '0;
    end else if (head_pop && copy_dest) begin
      copy_wls_q <= copy_wls_next;
    end
  end

  // SCHEDULER OPS
  sm_op_t op;
  logic op_push;
  logic [PAGE_W-1:0] wl_page;

  assign wl_page = (PAGE_W'(head_q.wl) << 1) + PAGE_W'(head_q.wl);
  assign op_push = flush || (head_pop && (((route_q == ROUTE_WRITE) && wl_last) || (route_q == ROUTE_ERASE)));

  always_comb begin
    op      = '0;
    op.dest = DEST_HOST;
    if (flush) begin
      op.id       = id_q;
      op.kind     = OPK_READ;
      op.die      = pend_die_q;
      op.chunk    = pend_chunk_q;
      op.page     = (PAGE_W'(pend_wl_q) << 1) + PAGE_W'(pend_wl_q) + PAGE_W'(pend_page_q);
      op.sector   = pend_first_q;
      op.nsectors = pend_count_q;
      op.tag      = pend_tag_q;
      op.entry    = pend_entry_q;
      op.dest     = pend_copy_q ? DEST_COPY : DEST_HOST;
    end else if (route_q == ROUTE_WRITE) begin
      op.id        = wl_op_q;
      op.kind      = OPK_PROGRAM;
      op.die       = head_q.die;
      op.chunk     = head_q.chunk;
      op.page      = wl_page;
      op.tag       = head_q.tag;
      op.entry     = wl_entry_q;
      op.win_valid = 1'b1;
      op.window    = window;
    end else begin
      op.id        = id_q;
      op.kind      = OPK_ERASE;
      op.die       = head_q.die;
      op.chunk     = head_q.chunk;
      op.tag       = head_q.tag;
      op.entry     = head_q.entry;
      op.win_valid = rsp_q.win_valid;
      op.window    = rsp_q.window;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] op_count;
  logic [1:0] err_count;
  logic [2:0] bufrd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(sm_op_t)),
      .DEPTH(2)
  ) u_ops (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_push),
      .in_ready (op_in_ready),
      .in_data  (op),
      .out_valid(vector_sched_op_valid),
      .out_ready(sched_vector_op_ready),
      .out_data (vector_sched_op),
      .count    (op_count)
  );

  // ERRORS AND BUFFER READS
  sm_entry_err_t err_in;
  sm_bufrd_req_t bufrd_in;

  assign err_in.tag    = head_q.tag;
  assign err_in.entry  = head_q.entry;
  assign err_in.status = (route_q == ROUTE_WRITE) ? source_q.status : status_q;

  // A copy entry owes four units for its source and four for its
  // destination. Its word line pays the destination, and a source read from
  // NAND pays codeword by codeword.
  always_comb begin
    err_in.failed = 1'b1;
    err_in.unit_count = 4'(CW_PER_SECTOR);
    if (copy_dest && (route_q == ROUTE_ERROR)) begin
      err_in.unit_count = 4'(2 * CW_PER_SECTOR);
    end else if (copy_dest) begin
      err_in.failed = !source_ok;
    end
  end
  assign bufrd_in.tag   = head_q.tag;
  assign bufrd_in.entry = head_q.entry;
  assign bufrd_in.slot  = hit_slot_q;

  sm_fifo #(
      .WIDTH($bits(sm_entry_err_t)),
      .DEPTH(2)
  ) u_errors (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid (head_pop && ((route_q == ROUTE_ERROR) || ((route_q == ROUTE_WRITE) && copy_dest && !source_nand))),
      .in_ready(err_in_ready),
      .in_data(err_in),
      .out_valid(vector_recover_err_valid),
      .out_ready(recover_vector_err_ready),
      .out_data(vector_recover_err),
      .count(err_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_bufrd_req_t)),
      .DEPTH(4)
  ) u_bufrd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_pop && (route_q == ROUTE_BUFFER)),
      .in_ready (bufrd_in_ready),
      .in_data  (bufrd_in),
      .out_valid(vector_dma_bufrd_valid),
      .out_ready(dma_vector_bufrd_ready),
      .out_data (vector_dma_bufrd),
      .count    (bufrd_count)
  );

  // RESERVATIONS, FILLS AND COPY REQUESTS
  reserve_fill_t reserve_in;
  sm_copy_dest_t copy_dest_in;
  sm_slot_copy_t drop_in;

  assign reserve_in.reserve.op     = wl_first ? id_q : wl_op_q;
  assign reserve_in.reserve.window = window;
  assign reserve_in.reserve.wl     = head_q.wl;
  assign reserve_in.reserve.index  = {head_q.page, head_q.slice};
  assign reserve_in.reserve.slot   = slot;
  assign reserve_in.tag            = head_q.tag;
  assign reserve_in.entry          = head_q.entry;
  assign reserve_in.source         = source_q.slot;

  always_comb begin
    reserve_in.fill = FILL_HOST;
    if (copy_dest) begin
      reserve_in.fill = !source_ok ? FILL_NONE : (source_q.hit ? FILL_SLOT : FILL_NAND);
    end
  end

  // The destination slot reaches sm_dma as the source's read op leaves, long
  // before the die returns its data.
  assign copy_dest_in.tag   = head_q.tag;
  assign copy_dest_in.entry = head_q.entry;
  assign copy_dest_in.slot  = slot;

  assign drop_in.kind       = SCOPY_DROP_SOURCE;
  assign drop_in.source     = source_q.slot;
  assign drop_in.dest       = '0;

  sm_vector_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_valid(head_pop && (route_q == ROUTE_WRITE)),
      .reserve(reserve_in),
      .reserve_ready(reserve_in_ready),
      .copy_dest_valid(head_pop && (route_q == ROUTE_WRITE) && copy_dest && source_nand),
      .copy_dest(copy_dest_in),
      .copy_dest_ready(copy_dest_in_ready),
      .drop_valid(head_pop && (route_q == ROUTE_ERROR) && copy_dest && source_q.hit),
      .drop(drop_in),
      .drop_ready(drop_in_ready),
      .vector_wbuf_reserve_valid(vector_wbuf_reserve_valid),
      .vector_wbuf_reserve(vector_wbuf_reserve),
      .wbuf_vector_reserve_ready(wbuf_vector_reserve_ready),
      .vector_wbuf_copy_valid(vector_wbuf_copy_valid),
      .vector_wbuf_copy(vector_wbuf_copy),
      .wbuf_vector_copy_ready(wbuf_vector_copy_ready),
      .vector_dma_fill_valid(vector_dma_fill_valid),
      .vector_dma_fill(vector_dma_fill),
      .dma_vector_fill_ready(dma_vector_fill_ready),
      .vector_dma_copy_dest_valid(vector_dma_copy_dest_valid),
      .vector_dma_copy_dest(vector_dma_copy_dest),
      .dma_vector_copy_dest_ready(dma_vector_copy_dest_ready),
      .fill_used(fill_used)
  );

endmodule
