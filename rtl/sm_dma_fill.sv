// Fill engine: host data of a write entry into its buffer slot.
module sm_dma_fill
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         vector_dma_fill_valid,
    input  sm_fill_req_t vector_dma_fill,
    output logic         dma_vector_fill_ready,

    // TAG STATE AND PAGE LOOKUP
    input  logic [   NUM_TAGS-1:0]                 prp_ready,
    input  logic [   NUM_TAGS-1:0]                 prp_failed,
    input  logic [   NUM_TAGS-1:0][PAGE_OFS_W-1:0] prp_offset,
    output logic                                   lookup_valid,
    input  logic                                   lookup_ready,
    output logic [      TAG_W-1:0]                 lookup_tag,
    output logic [ PAGE_IDX_W-1:0]                 lookup_page,
    input  logic                                   lookup_rsp_valid,
    input  logic [PAGE_BASE_W-1:0]                 lookup_rsp_base,

    // HOST READS
    output logic            rd_valid,
    input  logic            rd_ready,
    output sm_host_rd_req_t rd,
    input  logic            rsp_valid,
    output logic            rsp_ready,
    input  sm_host_rd_rsp_t rsp,

    // SLOT WRITES AND FAILURES
    output logic                      dma_wbuf_wr_valid,
    output sm_dram_wr_t               dma_wbuf_wr,
    input  logic                      wbuf_dma_wr_ready,
    output logic                      report_valid,
    input  logic                      report_ready,
    output sm_xfer_done_t             report,
    output logic                      fail_valid,
    output logic          [TAG_W-1:0] fail_tag,

    output logic idle
);

  localparam int DESC_DEPTH = 4;
  localparam int LEFT_W = 9;  // host beats of one fill, 256 or 257

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [3:0]         shift;  // host address of data byte 0, modulo 16
  } fill_desc_t;

  typedef enum logic [2:0] {
    IS_IDLE,
    IS_WAIT,
    IS_CHECK,
    IS_LOOKUP,
    IS_LWAIT,
    IS_READ,
    IS_MARK
  } issue_state_e;

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // READ ISSUE
  issue_state_e                   is_state_q;
  logic             [  TAG_W-1:0] is_tag_q;
  logic             [ENTRY_W-1:0] is_entry_q;
  logic             [ SLOT_W-1:0] is_slot_q;
  logic             [VBEAT_W-1:0] is_beat_q;  // next host beat, in the tag's virtual space
  logic             [ LEFT_W-1:0] is_left_q;
  logic             [        4:0] is_chunk_q;  // beats of the read being issued
  logic             [VADDR_W-1:0] is_start;
  logic             [        4:0] is_chunk;
  logic                           desc_room;
  logic                           desc_push;
  fill_desc_t                     desc_in;
  logic                           fill_accept;
  sm_dma_fill_ctx_t               read_ctx;

  assign dma_vector_fill_ready = live_q && (is_state_q == IS_IDLE) && desc_room;
  assign fill_accept = vector_dma_fill_valid && dma_vector_fill_ready;

  assign is_start = {1'b0, is_entry_q, 12'h000} + VADDR_W'(prp_offset[is_tag_q]);
  assign desc_push = (is_state_q == IS_WAIT) && prp_ready[is_tag_q];
  assign desc_in = '{slot: is_slot_q, tag: is_tag_q, entry: is_entry_q, shift: is_start[3:0]};

  // Reads stop at every 256-byte boundary of the host address.
  always_comb begin
    is_chunk = 5'd16 - {1'b0, is_beat_q[3:0]};
    if (is_left_q < LEFT_W'(is_chunk)) begin
      is_chunk = 5'(is_left_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_state_q <= IS_IDLE;
    end else begin
      case (is_state_q)
        IS_IDLE:   if (fill_accept) is_state_q <= IS_WAIT;
        IS_WAIT:   if (desc_push) is_state_q <= IS_CHECK;
        IS_CHECK:  is_state_q <= prp_failed[is_tag_q] ? IS_MARK : IS_LOOKUP;
        IS_LOOKUP: if (lookup_ready) is_state_q <= IS_LWAIT;
        IS_LWAIT:  if (lookup_rsp_valid) is_state_q <= IS_READ;
        IS_READ: begin
          if (rd_ready) begin
            is_state_q <= (is_left_q == LEFT_W'(is_chunk_q)) ? IS_IDLE : IS_CHECK;
          end
        end
        default:   if (rd_ready) is_state_q <= IS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fill_accept) begin
      is_tag_q   <= vector_dma_fill.tag;
      is_entry_q <= vector_dma_fill.entry;
      is_slot_q  <= vector_dma_fill.slot;
    end
    if (desc_push) begin
      is_beat_q <= is_start[VADDR_W-1:4];
      is_left_q <= LEFT_W'(256) + LEFT_W'(is_start[3:0] != '0);
    end
    if (is_state_q == IS_LWAIT && lookup_rsp_valid) begin
      is_chunk_q <= is_chunk;
    end
    if (is_state_q == IS_READ && rd_ready) begin
      is_beat_q <= is_beat_q + VBEAT_W'(is_chunk_q);
      is_left_q <= is_left_q - LEFT_W'(is_chunk_q);
    end
  end

  assign lookup_valid = (is_state_q == IS_LOOKUP);
  assign lookup_tag   = is_tag_q;
  assign lookup_page  = is_beat_q[VBEAT_W-1:8];

  always_ff @(posedge clk) begin
    if (is_state_q == IS_LWAIT && lookup_rsp_valid) begin
      rd.addr   <= {lookup_rsp_base, is_beat_q[7:0], 4'h0};
      rd.nbytes <= {is_chunk, 4'h0};
      rd.ctx    <= read_ctx;
    end else if (is_state_q == IS_CHECK && prp_failed[is_tag_q]) begin
      rd.addr   <= '0;
      rd.nbytes <= '0;
      rd.ctx    <= sm_dma_fill_ctx_t'{reserved: '0, marker: 1'b1, fill_last: 1'b1};
    end
  end

  assign read_ctx = '{reserved: '0, marker: 1'b0, fill_last: (is_left_q == LEFT_W'(is_chunk))};
  assign rd_valid = (is_state_q == IS_READ) || (is_state_q == IS_MARK);

  // DATA ALIGNMENT
  logic                               desc_valid;
  logic                               desc_pop;
  fill_desc_t                         desc;
  logic                               cs_cancel_q;
  logic             [            7:0] cs_beat_q;
  logic                               cs_have_prev_q;
  logic                               cs_failed_q;
  logic             [HOST_DATA_W-1:0] cs_prev_q;
  logic             [HOST_DATA_W-1:0] cur_aligned;
  logic             [HOST_DATA_W-1:0] low_mask;
  sm_dma_fill_ctx_t                   rsp_ctx;
  logic                               out_room;
  logic                               report_room;
  logic                               cs_take;
  logic                               cs_failed;
  logic                               cs_write;
  logic                               cs_end;
  logic                               cs_cancel_done;
  logic                               out_push;
  sm_dram_wr_t                        out_beat;
  logic             [            2:0] desc_count;
  logic             [            1:0] report_count;

  sm_fifo #(
      .WIDTH($bits(fill_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_room),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    (desc_count)
  );

  assign rsp_ctx        = rsp.ctx;
  assign cur_aligned    = rotate_down(rsp.data, desc.shift);
  assign low_mask       = expand_strobe(16'hFFFF >> desc.shift);

  assign rsp_ready      = desc_valid && !cs_cancel_q && out_room;
  assign cs_take        = rsp_valid && rsp_ready;
  assign cs_failed      = cs_failed_q || rsp.error || rsp_ctx.marker;
  assign cs_write       = cs_take && !cs_failed && ((desc.shift == '0) || cs_have_prev_q);
  assign cs_end         = cs_take && rsp.last && rsp_ctx.fill_last;
  assign cs_cancel_done = cs_cancel_q && out_room && report_room;
  assign desc_pop       = (cs_end && !cs_failed) || cs_cancel_done;

  assign fail_valid     = cs_take && rsp.error && !cs_failed_q;
  assign fail_tag       = desc.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_cancel_q    <= 1'b0;
      cs_beat_q      <= '0;
      cs_have_prev_q <= 1'b0;
      cs_failed_q    <= 1'b0;
    end else if (desc_pop) begin
      cs_cancel_q    <= 1'b0;
      cs_beat_q      <= '0;
      cs_have_prev_q <= 1'b0;
      cs_failed_q    <= 1'b0;
    end else if (cs_take) begin
      cs_cancel_q    <= cs_end && cs_failed;
      cs_have_prev_q <= 1'b1;
      cs_failed_q    <= cs_failed;
      if (cs_write) begin
        cs_beat_q <= cs_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cs_take) begin
      cs_prev_q <= cur_aligned;
    end
  end

  always_comb begin
    out_push = cs_write || cs_cancel_done;
    out_beat = '{slot: desc.slot, beat: cs_beat_q, data: '0, last: 1'b1, cancel: 1'b1};
    if (!cs_cancel_q) begin
      out_beat.data   = (desc.shift == '0) ? rsp.data
                      : ((cs_prev_q & low_mask) | (cur_aligned & ~low_mask));
      out_beat.last = (cs_beat_q == 8'hFF);
      out_beat.cancel = 1'b0;
    end
  end

  // A slice, not a FIFO, so the port is driven from flops and not through
  // a read pointer mux.
  sm_skid #(
      .WIDTH($bits(sm_dram_wr_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_beat),
      .out_valid(dma_wbuf_wr_valid),
      .out_ready(wbuf_dma_wr_ready),
      .out_data (dma_wbuf_wr)
  );

  // FAILED FILL REPORTS
  sm_xfer_done_t report_in;

  assign report_in = '{tag: desc.tag, entry: desc.entry, unit_count: 3'd0, error: 1'b1};

  sm_fifo #(
      .WIDTH($bits(sm_xfer_done_t)),
      .DEPTH(2)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cs_cancel_done),
      .in_ready (report_room),
      .in_data  (report_in),
      .out_valid(report_valid),
      .out_ready(report_ready),
      .out_data (report),
      .count    (report_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{desc_count, report_count, rsp_ctx.reserved};  // occupancy comes from valid and ready
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = (is_state_q == IS_IDLE) && !desc_valid && !dma_wbuf_wr_valid && !report_valid;

endmodule
