// Busy limit and offline checks of one die of a channel.
module sm_chan_die_checker
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input sm_vendor_cfg_t vendor,  // only the busy limits are checked
    input sm_op_t         op,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic          start,         // op taken, before its first step
    input logic          waiting,       // status polls of a busy die
    input logic          seq_grant,
    input logic          seq_done,
    input logic          status_ready,
    input logic          finish,
    input sm_op_status_e finish_status
);

  localparam int WAIT_W = 25;  // one past the widest limit

  // LIMIT OF THE OP KIND
  // Set Features and the polls after rst_n take the limit of the op they
  // belong to. A limit written during an op applies from the next one.
  logic [23:0] kind_limit;
  logic [23:0] limit;

  always_comb begin
    case (op.kind)
      OPK_PROGRAM: kind_limit = vendor.timeout_prog;
      OPK_ERASE:   kind_limit = vendor.timeout_erase;
      default:     kind_limit = vendor.timeout_read;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '1;
    end else if (start) begin
      limit <= kind_limit;
    end
  end

  // WAIT LENGTH
  // The cycle that enters the wait counts as zero, and the count meets the
  // limit a cycle late, as in the die.
  logic [WAIT_W-1:0] wait_cycles_q;
  logic              past_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles_q <= '0;
      past_limit_q  <= 1'b0;
    end else begin
      past_limit_q <= waiting && (wait_cycles_q >= WAIT_W'(limit));
      if (!waiting) begin
        wait_cycles_q <= '0;
      end else if (wait_cycles_q != '1) begin
        wait_cycles_q <= wait_cycles_q + 1'b1;
      end
    end
  end

  // OFFLINE STATE
  logic record_op;
  logic timed_out_q;  // some op of the die timed out

  assign record_op = (op.dest == DEST_MEDIA)
                  && (op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out_q <= 1'b0;
    end else if (finish && (finish_status == OPST_TIMEOUT)) begin
      timed_out_q <= 1'b1;
    end
  end

  // BUSY LIMIT
  // A poll that finds the die busy past its limit ends the op as timed out,
  // so no die is polled for ever.
  assert property (@(posedge clk) disable iff (!rst_n)
                   waiting && seq_done && !status_ready && past_limit_q
                   |-> finish && (finish_status == OPST_TIMEOUT))
  else
    $error(
        "%m: busy poll after %0d cycles of waiting, past the limit of %0d", wait_cycles_q, limit
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   waiting && seq_done && !status_ready && !past_limit_q |-> !finish)
  else
    $error(
        "%m: timed out after %0d cycles of waiting, within the limit of %0d", wait_cycles_q, limit
    );

  // AFTER A TIMEOUT
  // No op of any kind reaches a die that timed out until rst_n.
  assert property (@(posedge clk) disable iff (!rst_n) seq_grant |-> !timed_out_q)
  else $error("%m: bus sequence for an op of kind %0d after a busy timeout", op.kind);

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n)
                  finish && (finish_status == OPST_TIMEOUT) && record_op);

endmodule

bind sm_chan_die sm_chan_die_checker u_die_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .vendor       (vendor),
    .op           (op_q),
    .start        (state_q == ST_START),
    .waiting      (state_q == ST_WAIT),
    .seq_grant    (seq_grant),
    .seq_done     (seq_done),
    .status_ready (status_ready),
    .finish       (finish),
    .finish_status(finish_status)
);
