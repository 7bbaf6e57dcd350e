// Per-command completion state: unit counts, failed-entry bitmap and merged status.
module sm_recover_tag
  import sm_pkg::*;
#(
    localparam int DELTA_W = 7,              // signed unit change of one update
    localparam int MASK_W  = SECTORS_PER_WL
) (
    input logic clk,
    input logic rst_n,

    // SM_VECTOR
    input  logic          cmd_valid,
    input  sm_cmd_hdr_t   cmd,
    output logic          cmd_ready,
    input  logic          err_valid,
    input  sm_entry_err_t err,
    output logic          err_ready,

    // SM_DMA
    input  logic          done_valid,
    input  sm_xfer_done_t done,
    output logic          done_ready,

    // updates from the die operations
    input  logic                       op_valid,
    input  logic        [   TAG_W-1:0] op_tag,
    input  logic        [ ENTRY_W-1:0] op_entry,
    input  logic signed [ DELTA_W-1:0] op_units,   // units completed, negative to add
    input  logic        [  MASK_W-1:0] op_mask,    // entries op_entry + i that failed
    input  logic        [STATUS_W-1:0] op_status,
    output logic                       op_ready,

    // SM_QUEUE
    output logic        cqe_valid,
    output sm_cqe_req_t cqe,
    input  logic        cqe_ready,

    // SM_ADMIN_LOG
    output logic        stat_valid,  // one per completion taken by sm_queue
    output sm_io_stat_t stat,

    output logic busy,
    output logic active,     // a command is open
    output logic unit_fault  // for the checker: count went below zero
);

  localparam int NUM_SOURCES = 3;
  localparam int CQE_CNT_W = $clog2(NUM_TAGS + 3);
  localparam int ACTIVE_W = $clog2(NUM_TAGS + 1);

  typedef struct packed {
    logic [UNIT_W-1:0]      remaining;    // completion units still owed
    logic [MAX_ENTRIES-1:0] bitmap;
    logic [STATUS_W-1:0]    status;       // status of the lowest failed entry
    logic [ENTRY_W-1:0]     first;        // lowest failed entry
    logic [QID_W-1:0]       sqid;
    logic [15:0]            cid;
    sm_io_kind_e            kind;
    logic [ENTRY_W-1:0]     last;
    logic                   media_error;  // Write Fault or Unrecovered Read Error seen
  } tag_state_t;

  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic [ENTRY_W-1:0]        entry;
    logic signed [DELTA_W-1:0] completed;
    logic [MASK_W-1:0]         mask;
    logic [STATUS_W-1:0]       status;
  } update_t;

  // INPUT QUEUES
  sm_cmd_hdr_t         cmd_head;
  sm_entry_err_t       err_head;
  sm_xfer_done_t       done_head;
  logic                cmd_pending;
  logic                err_pending;
  logic                done_pending;
  logic                cmd_pop;
  logic                err_pop;
  logic                done_pop;
  logic                op_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [1:0] cmd_count;  // queue depths are not needed
  logic          [1:0] err_count;
  logic          [1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(sm_cmd_hdr_t)),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd),
      .out_valid(cmd_pending),
      .out_ready(cmd_pop),
      .out_data (cmd_head),
      .count    (cmd_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_entry_err_t)),
      .DEPTH(2)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_valid),
      .in_ready (err_ready),
      .in_data  (err),
      .out_valid(err_pending),
      .out_ready(err_pop),
      .out_data (err_head),
      .count    (err_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_xfer_done_t)),
      .DEPTH(2)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (done_ready),
      .in_data  (done),
      .out_valid(done_pending),
      .out_ready(done_pop),
      .out_data (done_head),
      .count    (done_count)
  );

  // SOURCE SELECT
  // A command header goes first, so no event of a tag can pass the header
  // that opens it.
  logic    [NUM_SOURCES-1:0] request;
  logic    [NUM_SOURCES-1:0] grant;
  logic                      advance;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [            1:0] grant_index;  // one-hot grant is used
  logic                      grant_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  update_t                   update;

  assign request  = {op_valid, done_pending, err_pending};
  assign advance  = !cmd_pending && (request != '0);
  assign cmd_pop  = cmd_pending;
  assign err_pop  = advance && grant[0];
  assign done_pop = advance && grant[1];
  assign op_pop   = advance && grant[2];
  assign op_ready = op_pop;

  sm_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    update = '{
        tag: op_tag,
        entry: op_entry,
        completed: op_units,
        mask: op_mask,
        status: op_status
    };
    if (grant[0]) begin
      update = '{
          tag: err_head.tag,
          entry: err_head.entry,
          completed: DELTA_W'(err_head.unit_count),
          mask: MASK_W'(err_head.failed),
          status: err_head.status
      };
    end else if (grant[1]) begin
      update = '{
          tag: done_head.tag,
          entry: done_head.entry,
          completed: DELTA_W'(done_head.unit_count),
          mask: MASK_W'(done_head.error),
          status: ST_DATA_XFER_ERROR
      };
    end
  end

  // STAGE 0: READ AND PREPARE
  logic                      issue_valid;
  logic                      issue_init;
  logic [         TAG_W-1:0] issue_tag;
  logic [   MAX_ENTRIES-1:0] issue_bits;
  logic [       ENTRY_W-1:0] issue_low;
  logic [$clog2(MASK_W)-1:0] mask_low;

  assign issue_valid = cmd_pop || advance;
  assign issue_init  = cmd_pop;
  assign issue_tag   = cmd_pop ? cmd_head.tag : update.tag;
  assign issue_bits  = MAX_ENTRIES'(update.mask) << update.entry;

  always_comb begin
    mask_low = '0;
    for (int i = MASK_W - 1; i >= 0; i--) begin
      if (update.mask[i]) begin
        mask_low = ($clog2(MASK_W))'(i);
      end
    end
  end

  assign issue_low = update.entry + ENTRY_W'(mask_low);

  logic        issue_media;
  sm_io_kind_e issue_kind;

  assign issue_media = (update.mask != '0)
                    && ((update.status == ST_WRITE_FAULT) || (update.status == ST_UNRECOVERED_READ));

  always_comb begin
    case (cmd_head.opcode)
      OPC_IO_VEC_READ:  issue_kind = IO_READ;
      OPC_IO_VEC_WRITE: issue_kind = IO_WRITE;
      OPC_IO_VEC_COPY:  issue_kind = IO_COPY;
      default:          issue_kind = IO_OTHER;
    endcase
  end

  // STAGE 1: MODIFY AND WRITE
  logic                          modify_valid_q;
  logic                          modify_init_q;
  logic        [      TAG_W-1:0] modify_tag_q;
  logic signed [    DELTA_W-1:0] modify_units_q;
  logic        [MAX_ENTRIES-1:0] modify_bits_q;
  logic        [    ENTRY_W-1:0] modify_low_q;
  logic        [   STATUS_W-1:0] modify_status_q;
  logic        [      QID_W-1:0] modify_sqid_q;
  logic        [           15:0] modify_cid_q;
  logic        [    ENTRY_W-1:0] modify_last_q;
  logic                          modify_copy_q;
  logic                          modify_media_q;
  sm_io_kind_e                   modify_kind_q;
  logic                          modify_forward_q;
  tag_state_t                    written_q;
  tag_state_t                    ram_state;
  tag_state_t                    old_state;
  tag_state_t                    new_state;
  logic                          complete;

  sm_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(tag_state_t))
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (issue_valid && !issue_init),
      .rd_addr(issue_tag),
      .rd_data(ram_state),
      .wr_en  (modify_valid_q),
      .wr_addr(modify_tag_q),
      .wr_data(new_state)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid_q   <= 1'b0;
      modify_forward_q <= 1'b0;
    end else begin
      modify_valid_q   <= issue_valid;
      modify_forward_q <= issue_valid && modify_valid_q && (issue_tag == modify_tag_q);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      modify_init_q   <= issue_init;
      modify_tag_q    <= issue_tag;
      modify_units_q  <= update.completed;
      modify_bits_q   <= issue_bits;
      modify_low_q    <= issue_low;
      modify_status_q <= update.status;
      modify_sqid_q   <= cmd_head.sqid;
      modify_cid_q    <= cmd_head.cid;
      modify_last_q   <= cmd_head.last_entry;
      modify_copy_q   <= cmd_head.copy;
      modify_media_q  <= issue_media;
      modify_kind_q   <= issue_kind;
    end
    if (modify_valid_q) begin
      written_q <= new_state;
    end
  end

  assign old_state = modify_forward_q ? written_q : ram_state;

  // A copy entry owes its source's units as well as its destination's.
  logic [UNIT_W-1:0] init_units;

  assign init_units = modify_copy_q ? (UNIT_W'({modify_last_q, 3'b000}) + UNIT_W'(2 * CW_PER_SECTOR))
                                    : (UNIT_W'({modify_last_q, 2'b00}) + UNIT_W'(CW_PER_SECTOR));

  // The merged status is that of the lowest failed entry. A newly failed
  // entry below the current lowest cannot have failed before, so comparing
  // the update's lowest entry is enough.
  always_comb begin
    new_state = old_state;
    if (modify_init_q) begin
      new_state           = '0;
      new_state.remaining = init_units;
      new_state.status    = ST_SUCCESS;
      new_state.sqid      = modify_sqid_q;
      new_state.cid       = modify_cid_q;
      new_state.kind      = modify_kind_q;
      new_state.last      = modify_last_q;
    end else begin
      new_state.remaining = old_state.remaining - UNIT_W'(modify_units_q);
      new_state.bitmap = old_state.bitmap | modify_bits_q;
      new_state.media_error = old_state.media_error || modify_media_q;
      if ((modify_bits_q != '0) && ((old_state.bitmap == '0) || (modify_low_q < old_state.first))) begin
        new_state.status = modify_status_q;
        new_state.first  = modify_low_q;
      end
    end
  end

  // Only the update that brings the count to zero completes the command, so
  // an empty update on a finished tag never posts a second completion.
  assign complete = modify_valid_q && !modify_init_q && (old_state.remaining != '0)
                 && (new_state.remaining == '0);
  assign unit_fault = modify_valid_q && !modify_init_q
                   && ((modify_units_q > 0) ? (old_state.remaining < UNIT_W'(modify_units_q))
                                            : (new_state.remaining < old_state.remaining));

  // COMPLETIONS
  // Room for every open tag, so a completion never waits for space. The
  // statistics of a command travel with its completion.
  typedef struct packed {
    sm_cqe_req_t cqe;
    sm_io_stat_t stat;
  } completion_t;

  completion_t                 cqe_in;
  completion_t                 cqe_head;
  logic                        cqe_head_valid;
  logic                        cqe_head_ready;
  completion_t                 cqe_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        cqe_in_ready;
  logic        [CQE_CNT_W-1:0] cqe_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cqe_in.cqe.sqid         = new_state.sqid;
  assign cqe_in.cqe.cid          = new_state.cid;
  assign cqe_in.cqe.status       = new_state.status;
  assign cqe_in.cqe.dw0          = new_state.bitmap[31:0];
  assign cqe_in.cqe.dw1          = new_state.bitmap[63:32];
  assign cqe_in.cqe.has_tag      = 1'b1;
  assign cqe_in.cqe.tag          = modify_tag_q;
  assign cqe_in.stat.kind        = new_state.kind;
  assign cqe_in.stat.entries     = {1'b0, new_state.last} + 1'b1;
  assign cqe_in.stat.media_error = new_state.media_error;

  sm_fifo_ram #(
      .WIDTH($bits(completion_t)),
      .DEPTH(NUM_TAGS)
  ) u_cqe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (complete),
      .in_ready (cqe_in_ready),
      .in_data  (cqe_in),
      .out_valid(cqe_head_valid),
      .out_ready(cqe_head_ready),
      .out_data (cqe_head),
      .count    (cqe_count)
  );

  // The completion leaves through a slice, so the queue's ready only reaches
  // a flop and the completion port is driven from flops.
  sm_skid #(
      .WIDTH($bits(completion_t))
  ) u_cqe_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cqe_head_valid),
      .in_ready (cqe_head_ready),
      .in_data  (cqe_head),
      .out_valid(cqe_valid),
      .out_ready(cqe_ready),
      .out_data (cqe_out)
  );

  assign cqe = cqe_out.cqe;

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid <= 1'b0;
    end else begin
      stat_valid <= cqe_valid && cqe_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_valid && cqe_ready) begin
      stat <= cqe_out.stat;
    end
  end

  // OPEN COMMANDS
  logic [ACTIVE_W-1:0] active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (cmd_pop != complete) begin
      active_q <= cmd_pop ? active_q + 1'b1 : active_q - 1'b1;
    end
  end

  assign active = (active_q != '0);
  assign busy   = cmd_pending || err_pending || done_pending || modify_valid_q || cqe_head_valid || cqe_valid;

endmodule
