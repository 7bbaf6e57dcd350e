// Op start and end reports to recover: taken ops, channel dones and dropped ops.
module sm_sched_report
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // OPS TAKEN BY THE CHANNELS
    input logic [NUM_CHANNELS-1:0] take_valid,
    input sm_op_t [NUM_CHANNELS-1:0] take_op,
    input logic [NUM_CHANNELS-1:0] take_pair,  // take_partner goes too
    input sm_op_t [NUM_CHANNELS-1:0] take_partner,
    output logic [NUM_CHANNELS-1:0] start_busy,  // no take on the channel this cycle
    output logic sched_recover_start_valid,
    output sm_op_t sched_recover_start,
    input logic recover_sched_start_ready,

    // CHANNEL DONES
    input  logic        [NUM_CHANNELS-1:0] chan_sched_done_valid,
    input  sm_op_done_t [NUM_CHANNELS-1:0] chan_sched_done,
    output logic        [NUM_CHANNELS-1:0] sched_chan_done_ready,

    // OP TABLE READ FOR A DONE
    output logic              table_rd_valid,
    output logic   [OP_W-1:0] table_rd_id,
    input  sm_op_t            table_rd_data,

    // OPS DROPPED FROM A QUEUE HEAD
    output logic drop_ok,
    input logic drop_valid,
    input sm_op_t drop_op,
    input sm_drop_cause_e drop_cause,

    output logic       sched_recover_end_valid,
    output sm_op_end_t sched_recover_end,
    input  logic       recover_sched_end_ready,

    output logic idle
);

  localparam int CH_IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int END_DEPTH = 4;
  localparam int END_W = $bits(sm_op_end_t);
  localparam int END_CNT_W = $clog2(END_DEPTH + 1);

  // START REPORTS
  // A taken op waits in its channel's register, one per channel, and a
  // round robin over the channels moves one a cycle to the output. The
  // partner of a pair waits in a second register and follows its op.
  logic   [NUM_CHANNELS-1:0] start_valid_q;
  sm_op_t [NUM_CHANNELS-1:0] start_op_q;
  logic   [NUM_CHANNELS-1:0] partner_valid_q;
  sm_op_t [NUM_CHANNELS-1:0] partner_op_q;
  logic   [NUM_CHANNELS-1:0] start_request;
  logic                      out_valid_q;
  sm_op_t                    out_op_q;
  logic   [NUM_CHANNELS-1:0] out_ch_q;  // channel of the report in out_op_q, one-hot
  logic   [NUM_CHANNELS-1:0] start_grant;
  logic   [    CH_IDX_W-1:0] start_index;
  logic                      start_any;
  logic                      out_load;

  assign out_load = start_any && (!out_valid_q || recover_sched_start_ready);

  sm_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (start_request),
      .advance    (out_load),
      .grant      (start_grant),
      .grant_index(start_index),
      .grant_valid(start_any)
  );

  assign start_request = start_valid_q | partner_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q   <= '0;
      partner_valid_q <= '0;
      out_valid_q     <= 1'b0;
      out_ch_q        <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (take_valid[ch]) begin
          start_valid_q[ch]   <= 1'b1;
          partner_valid_q[ch] <= take_pair[ch];
        end else if (out_load && start_grant[ch]) begin
          if (start_valid_q[ch]) begin
            start_valid_q[ch] <= 1'b0;
          end else begin
            partner_valid_q[ch] <= 1'b0;
          end
        end
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_ch_q    <= start_grant;
      end else if (recover_sched_start_ready) begin
        out_valid_q <= 1'b0;
        out_ch_q    <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (take_valid[ch]) begin
        start_op_q[ch]   <= take_op[ch];
        partner_op_q[ch] <= take_partner[ch];
      end
    end
    if (out_load) begin
      out_op_q <= start_valid_q[start_index] ? start_op_q[start_index] : partner_op_q[start_index];
    end
  end

  assign start_busy                = start_request;
  assign sched_recover_start_valid = out_valid_q;
  assign sched_recover_start       = out_op_q;

  // END REPORTS
  // A channel's done is taken only once the start of every op it took has
  // left, so recover always sees an op's start before its end. The channel
  // of the start in out_op_q is kept decoded, because done_allowed feeds
  // drop_ok and so the head service pick of every die.
  logic [NUM_CHANNELS-1:0] done_allowed;
  logic [NUM_CHANNELS-1:0] done_request;
  logic [NUM_CHANNELS-1:0] done_grant;
  logic [CH_IDX_W-1:0] done_index;
  logic done_any;
  logic done_take;
  logic room;
  logic stage_valid_q;
  logic stage_drop_q;
  sm_op_status_e stage_status_q;
  logic [PLANES-1:0] stage_planes_q;
  logic stage_marker_q;
  logic stage_programmed_q;
  sm_op_t stage_drop_op_q;
  sm_drop_cause_e stage_drop_cause_q;
  sm_op_end_t stage_end;
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;  // room is checked before a report enters the stage
  /* verilator lint_on UNUSEDSIGNAL */
  logic [END_CNT_W-1:0] fifo_count;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [END_W-1:0] fifo_out;
  logic [END_W-1:0] end_out;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      done_allowed[ch] = !start_request[ch] && !out_ch_q[ch];
    end
  end

  // Dones wait in one register per channel, so the channel's handshake
  // never passes through the arbiter.
  logic        [NUM_CHANNELS-1:0] held_valid_q;
  sm_op_done_t [NUM_CHANNELS-1:0] held_q;

  assign sched_chan_done_ready = ~held_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (chan_sched_done_valid[ch] && !held_valid_q[ch]) begin
          held_valid_q[ch] <= 1'b1;
        end else if (done_take && done_grant[ch]) begin
          held_valid_q[ch] <= 1'b0;
        end
      end
    end
  end

  // An empty register takes the done bus every cycle, so the channel's
  // valid reaches only held_valid_q and not the wide capture enable.
  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!held_valid_q[ch]) begin
        held_q[ch] <= chan_sched_done[ch];
      end
    end
  end

  assign done_request = held_valid_q & done_allowed;

  sm_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_request),
      .advance    (done_take),
      .grant      (done_grant),
      .grant_index(done_index),
      .grant_valid(done_any)
  );

  assign room           = (fifo_count + END_CNT_W'(stage_valid_q)) < END_CNT_W'(END_DEPTH);
  assign done_take      = done_any && room;
  assign drop_ok        = room && !done_any;

  assign table_rd_valid = done_take;
  assign table_rd_id    = held_q[done_index].id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_drop_q  <= 1'b0;
    end else begin
      stage_valid_q <= done_take || drop_valid;
      stage_drop_q  <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_take) begin
      stage_status_q     <= held_q[done_index].status;
      stage_planes_q     <= held_q[done_index].plane_fail;
      stage_marker_q     <= held_q[done_index].marker_set;
      stage_programmed_q <= held_q[done_index].programmed;
    end
  end

  // The dropped op is taken every cycle and read only behind stage_drop_q.
  // An enable would put drop_valid, which settles late behind the head
  // service pick, in front of every bit of the register.
  always_ff @(posedge clk) begin
    stage_drop_op_q    <= drop_op;
    stage_drop_cause_q <= drop_cause;
  end

  always_comb begin
    if (stage_drop_q) begin
      stage_end.op         = stage_drop_op_q;
      stage_end.status     = OPST_FAIL;
      stage_end.plane_fail = '0;
      stage_end.marker_set = 1'b0;
      stage_end.programmed = 1'b0;
      stage_end.cause      = stage_drop_cause_q;
    end else begin
      stage_end.op         = table_rd_data;
      stage_end.status     = stage_status_q;
      stage_end.plane_fail = stage_planes_q;
      stage_end.marker_set = stage_marker_q;
      stage_end.programmed = stage_programmed_q;
      stage_end.cause      = DROP_NONE;
    end
  end

  sm_fifo #(
      .WIDTH(END_W),
      .DEPTH(END_DEPTH)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q),
      .in_ready (fifo_in_ready),
      .in_data  (stage_end),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // The FIFO's read mux stays inside the unit, behind an output slice.
  sm_skid #(
      .WIDTH(END_W)
  ) u_end_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_out_valid),
      .in_ready (fifo_out_ready),
      .in_data  (fifo_out),
      .out_valid(sched_recover_end_valid),
      .out_ready(recover_sched_end_ready),
      .out_data (end_out)
  );

  assign sched_recover_end = end_out;
  assign idle = (start_request == '0) && !out_valid_q && (held_valid_q == '0) && !stage_valid_q
              && (fifo_count == '0) && !sched_recover_end_valid;

endmodule
