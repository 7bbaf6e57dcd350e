// NAND channel: ONFI sequencer for the dies of one channel.
module sm_chan
  import sm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int CHANNEL = 0  // names the instance in checker messages
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Nothing here is cancelled: an op on a die always runs to its end.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_ctrl_t              regs_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sm_vendor_cfg_t        regs_all_vendor,
    output logic                  chan_regs_idle,
    output logic           [31:0] chan_regs_busy_count,

    // OPS FROM SCHED
    input  logic           [DIES_PER_CHANNEL-1:0] sched_chan_op_valid,
    input  sm_op_t         [DIES_PER_CHANNEL-1:0] sched_chan_op,
    input  sm_op_pair_t    [DIES_PER_CHANNEL-1:0] sched_chan_pair,
    output logic           [DIES_PER_CHANNEL-1:0] chan_sched_op_ready,
    output logic                                  chan_sched_done_valid,
    output sm_op_done_t                           chan_sched_done,
    input  logic                                  sched_chan_done_ready,
    output sm_pair_start_t                        chan_sched_pair_start,

    // DECODER INPUT
    output logic               chan_bch_dec_valid,
    output logic        [63:0] chan_bch_dec_data,
    output logic               chan_bch_dec_last,
    output sm_cw_meta_t        chan_bch_dec_meta,
    input  logic               bch_chan_dec_ready,

    // ENCODER
    output logic               chan_bch_enc_valid,
    output sm_enc_req_t        chan_bch_enc_req,
    input  logic               bch_chan_enc_ready,
    input  logic               bch_chan_enc_valid,
    input  logic        [63:0] bch_chan_enc_data,
    input  logic               bch_chan_enc_last,
    output logic               chan_bch_enc_ready,

    // NAND BUS
    output logic [DIES_PER_CHANNEL-1:0] nand_ce_n,
    output logic                        nand_cle,
    output logic                        nand_ale,
    output logic                        nand_we_n,
    output logic                        nand_re_n,
    output logic [       NAND_DQ_W-1:0] nand_dq_o,
    output logic                        nand_dq_oe,
    input  logic [       NAND_DQ_W-1:0] nand_dq_i,
    input  logic                        nand_dqs_i
);

  import sm_chan_pkg::*;

  localparam int D = DIES_PER_CHANNEL;

  // DIES
  sm_die_req_t [D-1:0] die_req;
  sm_op_t      [D-1:0] die_op;
  sm_op_pair_t [D-1:0] die_pair;
  logic        [D-1:0] die_grant;
  logic        [D-1:0] die_done;
  logic        [ 15:0] die_word;
  logic        [D-1:0] die_busy;
  logic        [D-1:0] die_pair_started;
  logic        [D-1:0] stream_req;
  logic        [D-1:0] stream_grant;
  logic        [D-1:0] report_valid;
  sm_op_done_t [D-1:0] report;
  logic        [D-1:0] report_ready;

  for (genvar d = 0; d < D; d++) begin : g_die
    sm_chan_die u_die (
        .clk         (clk),
        .rst_n       (rst_n),
        .vendor      (regs_all_vendor),
        .op_valid    (sched_chan_op_valid[d]),
        .op_in       (sched_chan_op[d]),
        .pair_in     (sched_chan_pair[d]),
        .op_ready    (chan_sched_op_ready[d]),
        .req         (die_req[d]),
        .op          (die_op[d]),
        .pair        (die_pair[d]),
        .seq_grant   (die_grant[d]),
        .seq_done    (die_done[d]),
        .seq_word    (die_word),
        .stream_req  (stream_req[d]),
        .stream_grant(stream_grant[d]),
        .done_valid  (report_valid[d]),
        .done        (report[d]),
        .done_ready  (report_ready[d]),
        .pair_started(die_pair_started[d]),
        .busy        (die_busy[d])
    );
  end

  // BUS SEQUENCER
  logic        [  FREE_W-1:0] rdbuf_free;
  logic                       rdbuf_cw_room;
  logic                       xfer_start;
  sm_cw_meta_t                xfer_meta;
  logic        [CW_CNT_W-1:0] xfer_ncw;
  logic                       cw_word_valid;
  logic        [        15:0] cw_word;
  logic                       pg_head_ready;
  logic        [   LUN_W-1:0] pg_head_lun;
  logic                       pg_word_valid;
  logic        [        15:0] pg_word;
  logic                       pg_word_take;
  logic                       bus_idle;

  sm_chan_bus u_bus (
      .clk          (clk),
      .rst_n        (rst_n),
      .die_req      (die_req),
      .die_op       (die_op),
      .die_grant    (die_grant),
      .die_done     (die_done),
      .die_word     (die_word),
      .rdbuf_free   (rdbuf_free),
      .rdbuf_cw_room(rdbuf_cw_room),
      .xfer_start   (xfer_start),
      .xfer_meta    (xfer_meta),
      .xfer_ncw     (xfer_ncw),
      .cw_word_valid(cw_word_valid),
      .cw_word      (cw_word),
      .pg_head_ready(pg_head_ready),
      .pg_head_lun  (pg_head_lun),
      .pg_word_valid(pg_word_valid),
      .pg_word      (pg_word),
      .pg_word_take (pg_word_take),
      .nand_ce_n    (nand_ce_n),
      .nand_cle     (nand_cle),
      .nand_ale     (nand_ale),
      .nand_we_n    (nand_we_n),
      .nand_re_n    (nand_re_n),
      .nand_dq_o    (nand_dq_o),
      .nand_dq_oe   (nand_dq_oe),
      .nand_dq_i    (nand_dq_i),
      .nand_dqs_i   (nand_dqs_i),
      .busy_count   (chan_regs_busy_count),
      .idle         (bus_idle)
  );

  // READ CODEWORD BUFFERS
  logic rdbuf_empty;

  sm_chan_rdbuf u_rdbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .erased_limit(regs_all_vendor.erased_zero_limit),
      .xfer_start  (xfer_start),
      .xfer_meta   (xfer_meta),
      .xfer_ncw    (xfer_ncw),
      .word_valid  (cw_word_valid),
      .word        (cw_word),
      .free        (rdbuf_free),
      .cw_room     (rdbuf_cw_room),
      .dec_valid   (chan_bch_dec_valid),
      .dec_data    (chan_bch_dec_data),
      .dec_last    (chan_bch_dec_last),
      .dec_meta    (chan_bch_dec_meta),
      .dec_ready   (bch_chan_dec_ready),
      .empty       (rdbuf_empty)
  );

  // PROGRAM CODEWORD BUFFERS
  logic pgbuf_empty;

  sm_chan_pgbuf u_pgbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_req    (stream_req),
      .die_op        (die_op),
      .die_pair      (die_pair),
      .stream_grant  (stream_grant),
      .enc_valid     (chan_bch_enc_valid),
      .enc_req       (chan_bch_enc_req),
      .enc_ready     (bch_chan_enc_ready),
      .enc_data_valid(bch_chan_enc_valid),
      .enc_data      (bch_chan_enc_data),
      .enc_data_last (bch_chan_enc_last),
      .enc_data_ready(chan_bch_enc_ready),
      .head_ready    (pg_head_ready),
      .head_lun      (pg_head_lun),
      .word_valid    (pg_word_valid),
      .word          (pg_word),
      .word_take     (pg_word_take),
      .empty         (pgbuf_empty)
  );

  // DONE REPORTS
  logic                    done_valid_q;
  sm_op_done_t             done_q;
  logic                    done_load;
  logic        [    D-1:0] report_grant;
  logic        [LUN_W-1:0] report_index;
  logic                    report_any;

  sm_rr_arb #(
      .N(D)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (report_valid),
      .advance    (done_load),
      .grant      (report_grant),
      .grant_index(report_index),
      .grant_valid(report_any)
  );

  // The select reads a copy padded to a power of two, so that no index can
  // pass the end of a one-die channel's reports.
  sm_op_done_t [(1<<LUN_W)-1:0] report_slots;

  always_comb begin
    report_slots        = '0;
    report_slots[D-1:0] = report;
  end

  assign done_load    = report_any && (!done_valid_q || sched_chan_done_ready);
  assign report_ready = done_load ? report_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (done_load) begin
      done_valid_q <= 1'b1;
    end else if (sched_chan_done_ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_q <= report_slots[report_index];
    end
  end

  assign chan_sched_done_valid = done_valid_q;
  assign chan_sched_done       = done_q;

  // PAIR STARTS
  // The bus serves one sequence at a time, so at most one die reports a
  // pair start in a cycle.
  sm_pair_start_t pair_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_start_q <= '0;
    end else begin
      pair_start_q.valid <= (die_pair_started != '0);
      pair_start_q.erase <= 1'b0;
      pair_start_q.lun   <= '0;
      for (int d = 0; d < D; d++) begin
        if (die_pair_started[d]) begin
          pair_start_q.erase <= (die_op[d].kind == OPK_ERASE);
          pair_start_q.lun   <= LUN_W'(d);
        end
      end
    end
  end

  assign chan_sched_pair_start = pair_start_q;

  // IDLE
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= (die_busy == '0) && (report_valid == '0) && !done_valid_q
             && bus_idle && rdbuf_empty && pgbuf_empty;
    end
  end

  assign chan_regs_idle = idle_q;

endmodule
