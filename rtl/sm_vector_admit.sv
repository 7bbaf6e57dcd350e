// Admission: op credits for every command, buffer slots and fill room for writes.
module sm_vector_admit
  import sm_pkg::*;
  import sm_vector_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // FETCHED COMMANDS
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  logic         [   TAG_W-1:0] cmd_tag,
    input  sm_cmd_kind_e                cmd_kind,
    input  logic         [ ENTRY_W-1:0] cmd_last,
    input  logic         [STATUS_W-1:0] cmd_status,
    input  logic         [NUM_TAGS-1:0] list_ready,
    input  logic         [NUM_TAGS-1:0] list_error,
    input  logic         [NUM_TAGS-1:0] aborted,

    // RESOURCES
    input logic sched_vector_credit,
    input logic [SLOT_W:0] wbuf_vector_free_count,
    input logic credit_return,  // an admitted entry made no op
    input logic write_entry_done,  // an admitted write entry left the check
    input logic slot_taken,  // a slot left the free list
    input logic [FILL_CNT_W-1:0] fill_used,  // fills queued or waiting on their reservation

    // ADMITTED COMMANDS
    output logic                        adm_valid,
    input  logic                        adm_ready,
    output logic         [   TAG_W-1:0] adm_tag,
    output sm_cmd_kind_e                adm_kind,
    output logic         [ ENTRY_W-1:0] adm_last,
    output logic         [STATUS_W-1:0] adm_status,    // ST_SUCCESS, or the status of every entry
    output logic                        adm_reserved,  // entries hold credits, writes also slots
    output logic                        taken_valid,   // a command left its admission queue
    output logic         [   TAG_W-1:0] taken_tag
);

  localparam int SEQ_W = TAG_W + 1;
  localparam int CREDIT_W = OP_W + 1;
  localparam int SLOT_CNT_W = SLOT_W + 2;  // signed slot balance
  localparam int COUNT_W = $clog2(NUM_TAGS + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SEQ_W-1:0] seq;
  } queued_t;

  // command-level failures, kept in two bits
  typedef enum logic [1:0] {
    FAIL_OPCODE,
    FAIL_NAMESPACE,
    FAIL_FIELD
  } fail_e;

  // COMMAND TABLE
  logic  [NUM_TAGS-1:0][        1:0] kind_q;
  logic  [NUM_TAGS-1:0][ENTRY_W-1:0] last_q;
  logic  [NUM_TAGS-1:0][        1:0] fail_q;
  fail_e                             cmd_fail;

  always_comb begin
    case (cmd_status)
      ST_INVALID_NS:    cmd_fail = FAIL_NAMESPACE;
      ST_INVALID_FIELD: cmd_fail = FAIL_FIELD;
      default:          cmd_fail = FAIL_OPCODE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      kind_q[cmd_tag] <= cmd_kind;
      last_q[cmd_tag] <= cmd_last;
      fail_q[cmd_tag] <= cmd_fail;
    end
  end

  // ADMISSION QUEUES
  // Reads, resets and failed commands queue apart from writes, so a write
  // that waits for slots never holds them back.
  logic                       read_in_ready;
  logic                       write_in_ready;
  logic                       is_write;
  logic         [  SEQ_W-1:0] seq_q;
  queued_t                    in_entry;
  logic                       read_valid;
  queued_t                    read_head;
  logic                       read_pop;
  logic                       write_valid;
  queued_t                    write_head;
  logic                       write_pop;
  sm_cmd_kind_e               read_kind;
  logic         [ENTRY_W-1:0] read_last;
  logic         [ENTRY_W-1:0] write_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [COUNT_W-1:0] read_count;
  logic         [COUNT_W-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_write   = (cmd_kind == CMD_WRITE);
  assign cmd_ready  = is_write ? write_in_ready : read_in_ready;
  assign in_entry   = '{tag: cmd_tag, seq: seq_q};
  assign read_kind  = sm_cmd_kind_e'(kind_q[read_head.tag]);
  assign read_last  = last_q[read_head.tag];
  assign write_last = last_q[write_head.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (cmd_valid && cmd_ready) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  sm_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(NUM_TAGS)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && !is_write),
      .in_ready (read_in_ready),
      .in_data  (in_entry),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_head),
      .count    (read_count)
  );

  sm_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(NUM_TAGS)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && is_write),
      .in_ready (write_in_ready),
      .in_data  (in_entry),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_head),
      .count    (write_count)
  );

  // RESOURCE COUNTS
  logic [  CREDIT_W-1:0] credits_q;
  logic [SLOT_CNT_W-1:0] slots_promised_q;
  logic [FILL_CNT_W-1:0] fill_promised_q;
  logic [           1:0] slot_taken_q;  // pops not yet seen in the free count
  logic [     ENTRY_W:0] read_need;
  logic [     ENTRY_W:0] write_need;
  logic                  take_read;
  logic                  take_write;
  logic                  take_reserved;
  logic [     ENTRY_W:0] take_need;
  logic [  CREDIT_W+1:0] credits_sum;

  assign read_need = (ENTRY_W + 1)'(read_last) + 1'b1;
  assign write_need = (ENTRY_W + 1)'(write_last) + 1'b1;
  assign take_need = take_write ? write_need : read_need;

  // Credits come back from the scheduler and from entries that made no op.
  // The count never passes NUM_OPS.
  assign credits_sum = (CREDIT_W + 2)'(credits_q)
                     + (CREDIT_W + 2)'(sched_vector_credit)
                     + (CREDIT_W + 2)'(credit_return)
                     - ((take_read || take_write) && take_reserved ? (CREDIT_W + 2)'(take_need) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q        <= CREDIT_W'(NUM_OPS);
      slots_promised_q <= '0;
      fill_promised_q  <= '0;
      slot_taken_q     <= '0;
    end else begin
      credits_q        <= (credits_sum > (CREDIT_W + 2)'(NUM_OPS)) ? CREDIT_W'(NUM_OPS)
                                                                   : CREDIT_W'(credits_sum);
      slot_taken_q <= {slot_taken_q[0], slot_taken};
      slots_promised_q <= slots_promised_q
                        + (take_write && take_reserved ? SLOT_CNT_W'(write_need) : '0)
                        - SLOT_CNT_W'(write_entry_done);
      fill_promised_q  <= fill_promised_q
                        + (take_write && take_reserved ? FILL_CNT_W'(write_need) : '0)
                        - FILL_CNT_W'(write_entry_done);
    end
  end

  // free slots not yet promised, counting pops the free count may not show
  logic signed [  SLOT_CNT_W:0] slots_spare;
  logic signed [FILL_CNT_W+1:0] fill_spare;

  assign slots_spare = $signed(
      (SLOT_CNT_W + 1)'(wbuf_vector_free_count)
  ) - $signed(
      (SLOT_CNT_W + 1)'(slots_promised_q)
  ) - $signed(
      (SLOT_CNT_W + 1)'(slot_taken_q[0])
  ) - $signed(
      (SLOT_CNT_W + 1)'(slot_taken_q[1])
  ) - $signed(
      (SLOT_CNT_W + 1)'(slot_taken)
  );
  assign fill_spare = $signed(
      (FILL_CNT_W + 2)'(FILL_DEPTH)
  ) - $signed(
      (FILL_CNT_W + 2)'(fill_used)
  ) - $signed(
      (FILL_CNT_W + 2)'(fill_promised_q)
  );

  // ADMISSION ORDER
  logic read_free;
  logic read_ok;
  logic write_listed;
  logic write_free;
  logic write_credit_ok;
  logic write_room_ok;
  logic write_ok;
  logic write_older;
  logic out_ready;

  assign read_free = (read_kind == CMD_FAIL) || aborted[read_head.tag]
                  || list_error[read_head.tag] || cancel;
  assign read_ok   = read_valid
                  && ((read_kind == CMD_FAIL) || list_ready[read_head.tag])
                  && (read_free || (credits_q >= CREDIT_W'(read_need)));

  assign write_listed = write_valid && list_ready[write_head.tag];
  assign write_free = aborted[write_head.tag] || list_error[write_head.tag] || cancel;
  assign write_credit_ok = credits_q >= CREDIT_W'(write_need);
  assign write_room_ok = (slots_spare >= $signed(
      (SLOT_CNT_W + 1)'(write_need)
  )) && (fill_spare >= $signed(
      (FILL_CNT_W + 2)'(write_need)
  ));
  assign write_ok = write_listed && (write_free || (write_credit_ok && write_room_ok));

  // sequence numbers span at most NUM_TAGS commands, so the sign of the
  // difference tells which head was fetched first
  assign write_older = write_valid && (!read_valid || (write_head.seq - read_head.seq) >= SEQ_W'(NUM_TAGS));

  always_comb begin
    take_read  = 1'b0;
    take_write = 1'b0;
    if (out_ready) begin
      if (write_older) begin
        take_write = write_ok;
        take_read  = !write_ok && write_listed && !write_free && write_credit_ok && read_ok;
      end else begin
        take_read = read_ok;
      end
    end
  end

  assign take_reserved = take_write ? !write_free : !read_free;
  assign read_pop      = take_read;
  assign write_pop     = take_write;

  // ADMITTED COMMAND OUTPUT
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    sm_cmd_kind_e        kind;
    logic [ENTRY_W-1:0]  last;
    logic [STATUS_W-1:0] status;
    logic                reserved;
  } admitted_t;

  admitted_t take;
  admitted_t adm_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    take.tag      = take_write ? write_head.tag : read_head.tag;
    take.kind     = take_write ? CMD_WRITE : read_kind;
    take.last     = take_write ? write_last : read_last;
    take.reserved = take_reserved;
    if (take.kind == CMD_FAIL) begin
      case (fail_e'(fail_q[read_head.tag]))
        FAIL_NAMESPACE: take.status = ST_INVALID_NS;
        FAIL_FIELD:     take.status = ST_INVALID_FIELD;
        default:        take.status = ST_INVALID_OPCODE;
      endcase
    end else if (aborted[take.tag] || cancel) begin
      take.status = ST_ABORT_SQ_DELETED;
    end else if (list_error[take.tag]) begin
      take.status = ST_DATA_XFER_ERROR;
    end else begin
      take.status = ST_SUCCESS;
    end
  end

  sm_fifo #(
      .WIDTH($bits(admitted_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_read || take_write),
      .in_ready (out_ready),
      .in_data  (take),
      .out_valid(adm_valid),
      .out_ready(adm_ready),
      .out_data (adm_out),
      .count    (out_count)
  );

  assign adm_tag      = adm_out.tag;
  assign adm_kind     = adm_out.kind;
  assign adm_last     = adm_out.last;
  assign adm_status   = adm_out.status;
  assign adm_reserved = adm_out.reserved;
  assign taken_valid  = take_read || take_write;
  assign taken_tag    = take.tag;

endmodule
