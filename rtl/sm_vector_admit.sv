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
    input  logic         [NUM_TAGS-1:0] list_ready_next,  // next flags of queued tags
    input  logic         [NUM_TAGS-1:0] list_error_next,
    input  logic         [NUM_TAGS-1:0] aborted_next,
    input  logic         [NUM_TAGS-1:0] requested_next,   // aborted by an Abort command

    // RESOURCES
    input logic sched_vector_credit,
    input logic [SLOT_W:0] wbuf_vector_free_count,
    input logic [CREDIT_RET_W-1:0] credit_return,  // admitted credits that made no op
    input logic write_entry_done,  // an admitted write entry left the check
    input logic slot_taken,  // a slot left the free list
    input logic [1:0] slots_held,  // taken slots not yet used by an entry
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
  localparam int NEED_W = ENTRY_W + 1;
  localparam int CREDIT_W = OP_W + 1;
  localparam int CREDIT_SUM_W = CREDIT_W + 2;
  localparam int SLOT_CNT_W = SLOT_W + 2;  // signed slot balance
  localparam int SLOT_SPARE_W = SLOT_CNT_W + 1;
  localparam int FILL_SPARE_W = FILL_CNT_W + 2;
  localparam int COUNT_W = $clog2(NUM_TAGS + 1);

  // command-level failures, kept in two bits
  typedef enum logic [1:0] {
    FAIL_OPCODE,
    FAIL_NAMESPACE,
    FAIL_FIELD
  } fail_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SEQ_W-1:0]   seq;
    logic [ENTRY_W-1:0] last;
    sm_cmd_kind_e       kind;
    fail_e              fail;
  } read_cmd_t;

  // A copy also holds a credit for each destination word line.
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SEQ_W-1:0]   seq;
    logic [ENTRY_W-1:0] last;
    logic               copy;
    logic [NEED_W-1:0]  credit_last;  // credits minus one
  } write_cmd_t;

  // INTAKE
  logic                   is_write;
  logic                   read_push;
  logic                   write_push;
  logic                   read_in_ready;
  logic                   write_in_ready;
  logic       [SEQ_W-1:0] seq_q;
  fail_e                  cmd_fail;
  read_cmd_t              read_in;
  write_cmd_t             write_in;

  always_comb begin
    case (cmd_status)
      ST_INVALID_NS:    cmd_fail = FAIL_NAMESPACE;
      ST_INVALID_FIELD: cmd_fail = FAIL_FIELD;
      default:          cmd_fail = FAIL_OPCODE;
    endcase
  end

  assign is_write = (cmd_kind == CMD_WRITE) || (cmd_kind == CMD_COPY);
  assign cmd_ready = is_write ? write_in_ready : read_in_ready;
  assign read_push = cmd_valid && cmd_ready && !is_write;
  assign write_push = cmd_valid && cmd_ready && is_write;
  assign read_in = '{tag: cmd_tag, seq: seq_q, last: cmd_last, kind: cmd_kind, fail: cmd_fail};
  assign write_in = '{
          tag: cmd_tag,
          seq: seq_q,
          last: cmd_last,
          copy: (cmd_kind == CMD_COPY),
          credit_last:
          NEED_W
          '(
          cmd_last
          ) + (
          (cmd_kind == CMD_COPY) ? NEED_W'(wl_credits(cmd_last)) : '0
          )
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (cmd_valid && cmd_ready) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // ADMISSION QUEUES
  // Reads, resets and failed commands queue apart from writes, so a write
  // that waits for slots never holds them back. Each queue keeps its head and
  // the command behind it in registers in front of a FIFO. A new command goes
  // to the first free place as the cycle starts, so a command that arrives
  // as the last one leaves waits a cycle behind it. The head's tag flags are
  // registered too, looked up in the flags' next values for the tag the head
  // will hold.
  logic                     take_read;
  logic                     take_write;
  logic                     read_refill;
  logic                     read_second_refill;
  logic                     read_to_head;
  logic                     read_to_second;
  logic                     read_body_valid;
  read_cmd_t                read_body_head;
  logic                     read_valid_q;
  read_cmd_t                read_head_q;
  logic                     read_second_valid_q;
  read_cmd_t                read_second_q;
  logic                     write_refill;
  logic                     write_second_refill;
  logic                     write_to_head;
  logic                     write_to_second;
  logic                     write_body_valid;
  write_cmd_t               write_body_head;
  logic                     write_valid_q;
  write_cmd_t               write_head_q;
  logic                     write_second_valid_q;
  write_cmd_t               write_second_q;
  logic                     read_listed_q;
  logic                     read_aborted_q;
  logic                     read_requested_q;
  logic                     read_list_error_q;
  logic                     write_listed_q;
  logic                     write_aborted_q;
  logic                     write_requested_q;
  logic                     write_list_error_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [COUNT_W-1:0] read_count;
  logic       [COUNT_W-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_refill = !read_valid_q || take_read;
  assign read_second_refill = !read_second_valid_q || read_refill;
  assign read_to_head = read_push && !read_valid_q && !read_second_valid_q;
  assign read_to_second = read_push && read_valid_q && !read_second_valid_q && !read_body_valid;
  assign write_refill = !write_valid_q || take_write;
  assign write_second_refill = !write_second_valid_q || write_refill;
  assign write_to_head = write_push && !write_valid_q && !write_second_valid_q;
  assign write_to_second = write_push && write_valid_q && !write_second_valid_q && !write_body_valid;

  sm_fifo #(
      .WIDTH($bits(read_cmd_t)),
      .DEPTH(NUM_TAGS)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_push && (read_second_valid_q || read_body_valid)),
      .in_ready (read_in_ready),
      .in_data  (read_in),
      .out_valid(read_body_valid),
      .out_ready(read_second_refill),
      .out_data (read_body_head),
      .count    (read_count)
  );

  sm_fifo #(
      .WIDTH($bits(write_cmd_t)),
      .DEPTH(NUM_TAGS)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push && (write_second_valid_q || write_body_valid)),
      .in_ready (write_in_ready),
      .in_data  (write_in),
      .out_valid(write_body_valid),
      .out_ready(write_second_refill),
      .out_data (write_body_head),
      .count    (write_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q         <= 1'b0;
      read_second_valid_q  <= 1'b0;
      write_valid_q        <= 1'b0;
      write_second_valid_q <= 1'b0;
    end else begin
      if (read_refill) begin
        read_valid_q <= read_second_valid_q || read_to_head;
      end
      if (read_second_refill) begin
        read_second_valid_q <= read_body_valid || read_to_second;
      end
      if (write_refill) begin
        write_valid_q <= write_second_valid_q || write_to_head;
      end
      if (write_second_refill) begin
        write_second_valid_q <= write_body_valid || write_to_second;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_refill) begin
      read_head_q <= read_second_valid_q ? read_second_q : read_in;
    end
    if (read_second_refill) begin
      read_second_q <= read_body_valid ? read_body_head : read_in;
    end
    if (write_refill) begin
      write_head_q <= write_second_valid_q ? write_second_q : write_in;
    end
    if (write_second_refill) begin
      write_second_q <= write_body_valid ? write_body_head : write_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_listed_q      <= 1'b0;
      read_aborted_q     <= 1'b0;
      read_requested_q   <= 1'b0;
      read_list_error_q  <= 1'b0;
      write_listed_q     <= 1'b0;
      write_aborted_q    <= 1'b0;
      write_requested_q  <= 1'b0;
      write_list_error_q <= 1'b0;
    end else begin
      if (!read_refill) begin
        read_listed_q     <= list_ready_next[read_head_q.tag];
        read_aborted_q    <= aborted_next[read_head_q.tag];
        read_requested_q  <= requested_next[read_head_q.tag];
        read_list_error_q <= list_error_next[read_head_q.tag];
      end else if (read_second_valid_q) begin
        read_listed_q     <= list_ready_next[read_second_q.tag];
        read_aborted_q    <= aborted_next[read_second_q.tag];
        read_requested_q  <= requested_next[read_second_q.tag];
        read_list_error_q <= list_error_next[read_second_q.tag];
      end else begin
        read_listed_q     <= list_ready_next[cmd_tag];
        read_aborted_q    <= aborted_next[cmd_tag];
        read_requested_q  <= requested_next[cmd_tag];
        read_list_error_q <= list_error_next[cmd_tag];
      end
      if (!write_refill) begin
        write_listed_q     <= list_ready_next[write_head_q.tag];
        write_aborted_q    <= aborted_next[write_head_q.tag];
        write_requested_q  <= requested_next[write_head_q.tag];
        write_list_error_q <= list_error_next[write_head_q.tag];
      end else if (write_second_valid_q) begin
        write_listed_q     <= list_ready_next[write_second_q.tag];
        write_aborted_q    <= aborted_next[write_second_q.tag];
        write_requested_q  <= requested_next[write_second_q.tag];
        write_list_error_q <= list_error_next[write_second_q.tag];
      end else begin
        write_listed_q     <= list_ready_next[cmd_tag];
        write_aborted_q    <= aborted_next[cmd_tag];
        write_requested_q  <= requested_next[cmd_tag];
        write_list_error_q <= list_error_next[cmd_tag];
      end
    end
  end

  // HEAD NEEDS
  logic [NEED_W-1:0] read_need;
  logic [NEED_W-1:0] write_need;
  logic              read_failed;
  logic              write_listed;

  assign read_need    = NEED_W'(read_head_q.last) + 1'b1;
  assign write_need   = NEED_W'(write_head_q.last) + 1'b1;
  assign read_failed  = (read_head_q.kind == CMD_FAIL);
  assign write_listed = write_valid_q && write_listed_q;

  // RESOURCE COUNTS
  // A take is charged to the counts in the next cycle, and until then the
  // decision adds it to the need, so the take drives no adder. Returns from
  // dispatch and the free count reach the counts a cycle late, which can
  // only hold a command back a cycle.
  logic        [    CREDIT_W-1:0] credits_q;
  logic        [  SLOT_CNT_W-1:0] slots_promised_q;
  logic        [  FILL_CNT_W-1:0] fill_promised_q;
  logic signed [SLOT_SPARE_W-1:0] slots_spare_q;
  logic signed [FILL_SPARE_W-1:0] fill_spare_q;
  logic        [      NEED_W-1:0] charge_q;  // entries of the last take
  logic        [      NEED_W-1:0] write_charge_q;  // entries of the last take of a write
  logic        [CREDIT_RET_W-1:0] credit_return_q;
  logic                           write_entry_done_q;
  logic        [             1:0] slot_taken_q;  // pops the free count may not show yet
  logic        [        SLOT_W:0] free_count_q;
  logic                           sched_credit_q;
  logic                           read_charged;
  logic                           write_charged;

  logic        [CREDIT_SUM_W-1:0] credits_sum;
  logic        [    CREDIT_W-1:0] credits_next;
  logic        [  SLOT_CNT_W-1:0] slots_promised_next;
  logic        [  FILL_CNT_W-1:0] fill_promised_next;
  logic signed [SLOT_SPARE_W-1:0] slots_spare_next;
  logic signed [FILL_SPARE_W-1:0] fill_spare_next;

  // Credits come back from the scheduler and from entries that made no op.
  // The count never passes the op table less the ids kept for media ops. The
  // scheduler's credit is registered on arrival to keep the port off the
  // adder.
  assign credits_sum = CREDIT_SUM_W'(credits_q) + CREDIT_SUM_W'(sched_credit_q)
                     + CREDIT_SUM_W'(credit_return_q) - CREDIT_SUM_W'(charge_q);
  assign credits_next = (credits_sum > CREDIT_SUM_W'(NUM_OPS - MEDIA_OPS)) ? CREDIT_W'(NUM_OPS - MEDIA_OPS)
                                                                           : CREDIT_W'(credits_sum);

  // Slots leave the free list ahead of their entries and wait in dispatch,
  // so the spare figure adds those held back. A slot's use and the end of
  // its promise arrive together, and the promise ends a cycle later here.
  // The free count is registered on arrival, since the port leaves it half
  // a cycle, and the pops of the last two cycles are taken off because that
  // count lags them.
  assign slots_promised_next = slots_promised_q - SLOT_CNT_W'(write_entry_done_q)
                             + SLOT_CNT_W'(write_charge_q);
  assign fill_promised_next = fill_promised_q - FILL_CNT_W'(write_entry_done_q)
                            + FILL_CNT_W'(write_charge_q);

  // The spare figures are summed from the registers rather than from the
  // next promise counts, to keep one adder between flops.
  assign slots_spare_next = $signed(
      SLOT_SPARE_W'(free_count_q)
  ) + $signed(
      SLOT_SPARE_W'(slots_held)
  ) - $signed(
      SLOT_SPARE_W'(slots_promised_q)
  ) + $signed(
      SLOT_SPARE_W'(write_entry_done_q)
  ) - $signed(
      SLOT_SPARE_W'(write_charge_q)
  ) - $signed(
      SLOT_SPARE_W'(slot_taken_q[0])
  ) - $signed(
      SLOT_SPARE_W'(slot_taken_q[1])
  );
  assign fill_spare_next = $signed(
      FILL_SPARE_W'(FILL_DEPTH)
  ) - $signed(
      FILL_SPARE_W'(fill_used)
  ) - $signed(
      FILL_SPARE_W'(fill_promised_q)
  ) + $signed(
      FILL_SPARE_W'(write_entry_done_q)
  ) - $signed(
      FILL_SPARE_W'(write_charge_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q          <= CREDIT_W'(NUM_OPS - MEDIA_OPS);
      slots_promised_q   <= '0;
      fill_promised_q    <= '0;
      slots_spare_q      <= '0;
      fill_spare_q       <= '0;
      charge_q           <= '0;
      write_charge_q     <= '0;
      credit_return_q    <= '0;
      write_entry_done_q <= 1'b0;
      slot_taken_q       <= '0;
      free_count_q       <= '0;
      sched_credit_q     <= 1'b0;
    end else begin
      credits_q <= credits_next;
      slots_promised_q <= slots_promised_next;
      fill_promised_q <= fill_promised_next;
      slots_spare_q <= slots_spare_next;
      fill_spare_q <= fill_spare_next;
      charge_q <= write_charged ? (write_head_q.credit_last + 1'b1) : read_charged ? read_need : '0;
      write_charge_q <= write_charged ? write_need : '0;
      credit_return_q <= credit_return;
      write_entry_done_q <= write_entry_done;
      slot_taken_q <= {slot_taken_q[0], slot_taken};
      free_count_q <= wbuf_vector_free_count;
      sched_credit_q <= sched_vector_credit;
    end
  end

  // ADMISSION ORDER
  logic read_free;
  logic read_credit_ok;
  logic read_ok;
  logic write_free;
  logic write_credit_ok;
  logic write_slots_ok;
  logic write_fill_ok;
  logic write_ok;
  logic write_older;
  logic heads_full;
  logic out_ready;

  // A count covers a need when it is above the head's last entry plus the
  // charge not yet in it.
  logic [NEED_W-1:0] read_ask;
  logic [NEED_W-1:0] write_ask;
  logic [NEED_W-1:0] write_room_ask;

  assign read_ask = NEED_W'(read_head_q.last) + charge_q;
  assign write_ask = write_head_q.credit_last + charge_q;
  assign write_room_ask = NEED_W'(write_head_q.last) + write_charge_q;

  assign read_free = read_failed || read_aborted_q || read_list_error_q || cancel;
  assign read_credit_ok = (credits_q > CREDIT_W'(read_ask));
  assign read_ok = read_valid_q && (read_failed || read_listed_q) && (read_free || read_credit_ok);

  assign write_free = write_aborted_q || write_list_error_q || cancel;
  assign write_credit_ok = (credits_q > CREDIT_W'(write_ask));
  assign write_slots_ok = (slots_spare_q > $signed(SLOT_SPARE_W'(write_room_ask)));
  assign write_fill_ok = (fill_spare_q > $signed(FILL_SPARE_W'(write_room_ask)));
  assign write_ok = write_listed
                 && (write_free || (write_credit_ok && write_slots_ok && write_fill_ok));

  // sequence numbers span at most NUM_TAGS commands, so the sign of the
  // difference tells which head was fetched first
  assign write_older = write_valid_q
                    && (!read_valid_q || (write_head_q.seq - read_head_q.seq) >= SEQ_W'(NUM_TAGS));

  // Nothing is taken while a queue's oldest command waits behind an empty
  // head, because the other queue's head may be younger.
  assign heads_full = !(!read_valid_q && read_second_valid_q)
                   && !(!write_valid_q && write_second_valid_q);

  always_comb begin
    take_read  = 1'b0;
    take_write = 1'b0;
    if (out_ready && heads_full) begin
      if (write_older) begin
        take_write = write_ok;
        take_read  = !write_ok && write_listed && !write_free && write_credit_ok && read_ok;
      end else begin
        take_read = read_ok;
      end
    end
  end

  assign read_charged  = take_read && !read_free;
  assign write_charged = take_write && !write_free;

  // ADMITTED COMMAND OUTPUT
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    sm_cmd_kind_e        kind;
    logic [ENTRY_W-1:0]  last;
    logic [STATUS_W-1:0] status;
    logic                reserved;
  } admitted_t;

  logic      [STATUS_W-1:0] read_status;
  logic      [STATUS_W-1:0] write_status;
  admitted_t                take;
  admitted_t                adm_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (read_requested_q) begin
      read_status = ST_ABORT_REQUESTED;
    end else if (read_failed) begin
      case (read_head_q.fail)
        FAIL_NAMESPACE: read_status = ST_INVALID_NS;
        FAIL_FIELD:     read_status = ST_INVALID_FIELD;
        default:        read_status = ST_INVALID_OPCODE;
      endcase
    end else if (read_aborted_q || cancel) begin
      read_status = ST_ABORT_SQ_DELETED;
    end else if (read_list_error_q) begin
      read_status = ST_DATA_XFER_ERROR;
    end else begin
      read_status = ST_SUCCESS;
    end

    if (write_requested_q) begin
      write_status = ST_ABORT_REQUESTED;
    end else if (write_aborted_q || cancel) begin
      write_status = ST_ABORT_SQ_DELETED;
    end else if (write_list_error_q) begin
      write_status = ST_DATA_XFER_ERROR;
    end else begin
      write_status = ST_SUCCESS;
    end
  end

  always_comb begin
    if (take_write) begin
      take = '{
          tag: write_head_q.tag,
          kind: write_head_q.copy ? CMD_COPY : CMD_WRITE,
          last: write_head_q.last,
          status: write_status,
          reserved: !write_free
      };
    end else begin
      take = '{
          tag: read_head_q.tag,
          kind: read_head_q.kind,
          last: read_head_q.last,
          status: read_status,
          reserved: !read_free
      };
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
