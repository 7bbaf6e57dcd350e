// Handshake, bus cycle and codeword stream checks for one NAND channel.
module sm_chan_checker
  import sm_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,

    input logic chan_regs_idle,

    input logic           [DIES_PER_CHANNEL-1:0] sched_chan_op_valid,
    input sm_op_t         [DIES_PER_CHANNEL-1:0] sched_chan_op,
    input sm_op_pair_t    [DIES_PER_CHANNEL-1:0] sched_chan_pair,
    input logic           [DIES_PER_CHANNEL-1:0] chan_sched_op_ready,
    input logic                                  chan_sched_done_valid,
    input sm_op_done_t                           chan_sched_done,
    input logic                                  sched_chan_done_ready,
    input sm_pair_start_t                        chan_sched_pair_start,

    input logic               chan_bch_dec_valid,
    input logic        [63:0] chan_bch_dec_data,
    input logic               chan_bch_dec_last,
    input sm_cw_meta_t        chan_bch_dec_meta,
    input logic               bch_chan_dec_ready,
    input logic               chan_bch_enc_valid,
    input sm_enc_req_t        chan_bch_enc_req,
    input logic               bch_chan_enc_ready,
    input logic               bch_chan_enc_valid,
    input logic        [63:0] bch_chan_enc_data,
    input logic               bch_chan_enc_last,
    input logic               chan_bch_enc_ready,

    input logic [DIES_PER_CHANNEL-1:0] nand_ce_n,
    input logic                        nand_cle,
    input logic                        nand_ale,
    input logic                        nand_we_n,
    input logic                        nand_re_n,
    input logic [       NAND_DQ_W-1:0] nand_dq_o,
    input logic                        nand_dq_oe,

    // internal state
    input logic                            bus_dout,        // sequencer in a data-out phase
    input logic                     [13:0] bus_left,        // words still wanted
    input logic                            bus_answer,      // an answer arrives this cycle
    input logic                     [ 1:0] bus_unresolved,  // read cycles still to be answered
    input logic                            bus_load,        // a sequence is granted
    input logic                            bus_first_cmd,   // first command cycle
    input sm_op_t                          bus_pick_op,     // op and request of the granted die
    input sm_op_t                          bus_run_op,      // the same of the running die
    /* verilator lint_off UNUSEDSIGNAL */
    input sm_chan_pkg::sm_die_req_t        bus_pick_req,    // valid drops at the grant
    input sm_chan_pkg::sm_die_req_t        bus_run_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int CW_BEAT_LAST = CW_BEATS64 - 1;
  localparam int PROG_WORDS = PAGE_PROG_BYTES / 2;
  localparam int CW_WORDS = CW_BYTES / 2;

  // HANDSHAKES
  for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_die
    sm_hs_checker #(
        .WIDTH($bits(sm_op_t)),
        .NAME ("sched_chan_op")
    ) u_op (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (sched_chan_op_valid[lun]),
        .ready  (chan_sched_op_ready[lun]),
        .payload(sched_chan_op[lun])
    );

    assert property (@(posedge clk) disable iff (!rst_n)
                     sched_chan_op_valid[lun] && chan_sched_op_ready[lun]
                     |-> sched_chan_op[lun].die == DIE_W'((CHANNEL << LUN_W) | lun))
    else $error("chan %0d: op for die %0h taken by lun %0d", CHANNEL, sched_chan_op[lun].die, lun);

    assert property (@(posedge clk) disable iff (!rst_n)
                     sched_chan_op_valid[lun] && sched_chan_pair[lun].valid
                     |-> sched_chan_op[lun].kind inside {OPK_PROGRAM, OPK_ERASE})
    else $error("chan %0d: pair of op kind %0d", CHANNEL, sched_chan_op[lun].kind);

    // TWO-PLANE SEQUENCES
    // Once a die has seen 11h, or 60h for an erase, its next command must
    // continue the same operation, so no poll or other op cuts into a pair.
    logic command;
    logic prog_open_q;
    logic erase_open_q;

    assign command = !nand_we_n && nand_cle && !nand_ce_n[lun];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prog_open_q  <= 1'b0;
        erase_open_q <= 1'b0;
      end else if (command) begin
        prog_open_q  <= (nand_dq_o[7:0] == NAND_PROG_MP_NEXT)
                     || (prog_open_q && nand_dq_o[7:0] == NAND_PROG_1);
        erase_open_q <= (nand_dq_o[7:0] == NAND_ERASE_1);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     command && prog_open_q
                     |-> nand_dq_o[7:0] inside {NAND_PROG_1, NAND_PROG_PAGE_NEXT, NAND_PROG_2})
    else
      $error(
          "chan %0d: command %0h to die %0d inside a two-plane program",
          CHANNEL,
          nand_dq_o[7:0],
          lun
      );

    assert property (@(posedge clk) disable iff (!rst_n)
                     command && erase_open_q |-> nand_dq_o[7:0] inside {NAND_ERASE_1, NAND_ERASE_2})
    else $error("chan %0d: command %0h to die %0d inside an erase", CHANNEL, nand_dq_o[7:0], lun);
  end

  sm_hs_checker #(
      .WIDTH($bits(sm_op_done_t)),
      .NAME ("chan_sched_done")
  ) u_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chan_sched_done_valid),
      .ready  (sched_chan_done_ready),
      .payload(chan_sched_done)
  );

  sm_hs_checker #(
      .WIDTH(65 + $bits(sm_cw_meta_t)),
      .NAME ("chan_bch_dec")
  ) u_dec (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chan_bch_dec_valid),
      .ready  (bch_chan_dec_ready),
      .payload({chan_bch_dec_last, chan_bch_dec_meta, chan_bch_dec_data})
  );

  sm_hs_checker #(
      .WIDTH($bits(sm_enc_req_t)),
      .NAME ("chan_bch_enc")
  ) u_enc (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (chan_bch_enc_valid),
      .ready  (bch_chan_enc_ready),
      .payload(chan_bch_enc_req)
  );

  sm_hs_checker #(
      .WIDTH(65),
      .NAME ("bch_chan_enc")
  ) u_enc_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bch_chan_enc_valid),
      .ready  (chan_bch_enc_ready),
      .payload({bch_chan_enc_last, bch_chan_enc_data})
  );

  // BUS CYCLES
  assert property (@(posedge clk) disable iff (!rst_n) (!nand_we_n || !nand_re_n) |-> $onehot(
      ~nand_ce_n
  ))
  else $error("chan %0d: latch or read cycle without exactly one chip enable", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n) !(!nand_we_n && !nand_re_n))
  else $error("chan %0d: we_n and re_n low together", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n) !(nand_cle && nand_ale))
  else $error("chan %0d: cle and ale together", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n) (nand_cle || nand_ale) |-> !nand_we_n)
  else $error("chan %0d: command or address level outside a latch cycle", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (nand_cle || nand_ale) |-> nand_dq_o[15:8] == '0)
  else $error("chan %0d: command or address byte with upper lane set", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n) nand_dq_oe == !nand_we_n)
  else $error("chan %0d: dq_oe differs from the latch cycles", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n) chan_regs_idle |-> nand_ce_n == '1)
  else $error("chan %0d: idle with a chip enable low", CHANNEL);

  // The die is never asked for a word the transfer does not want.
  assert property (@(posedge clk) disable iff (!rst_n)
                   bus_dout |-> bus_left >= 14'(bus_unresolved) + 14'(bus_answer))
  else $error("chan %0d: more read cycles outstanding than words wanted", CHANNEL);

  // SEQUENCE SOURCES
  // The sequencer sets up a sequence in its first command cycle from the
  // running die's op and request, so both must still be those it granted.
  sm_op_t                   granted_op_q;
  /* verilator lint_off UNUSEDSIGNAL */
  sm_chan_pkg::sm_die_req_t granted_req_q;  // valid is not compared
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (bus_load) begin
      granted_op_q  <= bus_pick_op;
      granted_req_q <= bus_pick_req;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   bus_first_cmd |-> (bus_run_op == granted_op_q)
                                     && (bus_run_req.kind == granted_req_q.kind)
                                     && (bus_run_req.page == granted_req_q.page)
                                     && (bus_run_req.plane == granted_req_q.plane)
                                     && (bus_run_req.multi == granted_req_q.multi)
                                     && (bus_run_req.second == granted_req_q.second)
                                     && (bus_run_req.feature == granted_req_q.feature))
  else $error("chan %0d: running die's op or request changed after its grant", CHANNEL);

  // PROGRAM PAGE LENGTH
  // Every page program carries the codewords and the programmed mark. A
  // record page carries its first codeword, moves with 85h, and then the
  // two mark words.
  logic [ 7:0] last_cmd_q;  // last command other than 85h
  logic        moved_q;
  logic [13:0] data_words_q;
  logic        move_cmd;

  assign move_cmd = !nand_we_n && nand_cle && (nand_dq_o[7:0] == NAND_CHG_WR_COL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cmd_q   <= '0;
      moved_q      <= 1'b0;
      data_words_q <= '0;
    end else if (move_cmd) begin
      moved_q <= 1'b1;
    end else if (!nand_we_n && nand_cle) begin
      last_cmd_q   <= nand_dq_o[7:0];
      moved_q      <= 1'b0;
      data_words_q <= '0;
    end else if (!nand_we_n && !nand_ale && last_cmd_q == NAND_PROG_1) begin
      data_words_q <= data_words_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   !nand_we_n && nand_cle && !move_cmd && last_cmd_q == NAND_PROG_1
                   |-> data_words_q == (moved_q ? 14'(CW_WORDS + 2) : 14'(PROG_WORDS)))
  else $error("chan %0d: page program with %0d data words", CHANNEL, data_words_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   move_cmd |-> (last_cmd_q == NAND_PROG_1) && !moved_q && (data_words_q == 14'(CW_WORDS)))
  else $error("chan %0d: column move after %0d data words of a program", CHANNEL, data_words_q);

  // PAIR STARTS
  // A pair start is reported exactly once for each final confirm of a
  // two-plane sequence on the bus, a 10h after an 11h or a D0h after two
  // 60h, in the cycle after it.
  logic [DIES_PER_CHANNEL-1:0] confirm;
  logic [DIES_PER_CHANNEL-1:0] confirm_erase;
  logic [DIES_PER_CHANNEL-1:0] confirm_q;
  logic [DIES_PER_CHANNEL-1:0] confirm_erase_q;

  for (genvar lun = 0; lun < DIES_PER_CHANNEL; lun++) begin : g_confirm
    logic command;
    logic multi_q;  // an 11h since the last 10h
    logic row_q;  // the last command was 60h
    logic rows_q;  // the last two commands were 60h

    assign command = !nand_we_n && nand_cle && !nand_ce_n[lun];
    assign confirm[lun] = command && ((multi_q && (nand_dq_o[7:0] == NAND_PROG_2))
                                      || (rows_q && (nand_dq_o[7:0] == NAND_ERASE_2)));
    assign confirm_erase[lun] = command && rows_q && (nand_dq_o[7:0] == NAND_ERASE_2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        multi_q <= 1'b0;
        row_q   <= 1'b0;
        rows_q  <= 1'b0;
      end else if (command) begin
        if (nand_dq_o[7:0] == NAND_PROG_MP_NEXT) begin
          multi_q <= 1'b1;
        end else if (nand_dq_o[7:0] == NAND_PROG_2) begin
          multi_q <= 1'b0;
        end
        row_q  <= (nand_dq_o[7:0] == NAND_ERASE_1);
        rows_q <= (nand_dq_o[7:0] == NAND_ERASE_1) && row_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_q       <= '0;
      confirm_erase_q <= '0;
    end else begin
      confirm_q       <= confirm;
      confirm_erase_q <= confirm_erase;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_sched_pair_start.valid == (confirm_q != '0))
  else
    $error("chan %0d: pair start report without its confirm on the bus, or the reverse", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_sched_pair_start.valid
                   |-> confirm_q[chan_sched_pair_start.lun]
                       && (confirm_erase_q[chan_sched_pair_start.lun] == chan_sched_pair_start.erase))
  else
    $error(
        "chan %0d: pair start reported for lun %0d, kind or lun differs from the bus",
        CHANNEL,
        chan_sched_pair_start.lun
    );

  // CODEWORD STREAMS
  logic [7:0] dec_beat_q;
  logic [7:0] enc_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_beat_q <= '0;
      enc_beat_q <= '0;
    end else begin
      if (chan_bch_dec_valid && bch_chan_dec_ready) begin
        dec_beat_q <= chan_bch_dec_last ? '0 : dec_beat_q + 1'b1;
      end
      if (bch_chan_enc_valid && chan_bch_enc_ready) begin
        enc_beat_q <= bch_chan_enc_last ? '0 : enc_beat_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_bch_dec_valid |-> chan_bch_dec_last == (dec_beat_q == 8'(CW_BEAT_LAST)))
  else $error("chan %0d: decoder last flag at beat %0d", CHANNEL, dec_beat_q);

  assert property (@(posedge clk) disable iff (!rst_n) (dec_beat_q != '0) |-> $stable(
      chan_bch_dec_meta
  ))
  else $error("chan %0d: codeword meta changed mid codeword", CHANNEL);

  assert property (@(posedge clk) disable iff (!rst_n)
                   bch_chan_enc_valid |-> bch_chan_enc_last == (enc_beat_q == 8'(CW_BEAT_LAST)))
  else $error("chan %0d: encoder last flag at beat %0d", CHANNEL, enc_beat_q);

  // COVER
  cover property (@(posedge clk) disable iff (!rst_n)
                  chan_sched_done_valid && chan_sched_done.status == OPST_TIMEOUT);
  cover property (@(posedge clk) disable iff (!rst_n)
                  chan_bch_dec_valid && chan_bch_dec_meta.erased);
  cover property (@(posedge clk) disable iff (!rst_n) move_cmd);

endmodule

bind sm_chan sm_chan_checker #(
    .CHANNEL(CHANNEL)
) u_chan_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .chan_regs_idle       (chan_regs_idle),
    .sched_chan_op_valid  (sched_chan_op_valid),
    .sched_chan_op        (sched_chan_op),
    .sched_chan_pair      (sched_chan_pair),
    .chan_sched_op_ready  (chan_sched_op_ready),
    .chan_sched_done_valid(chan_sched_done_valid),
    .chan_sched_done      (chan_sched_done),
    .sched_chan_done_ready(sched_chan_done_ready),
    .chan_sched_pair_start(chan_sched_pair_start),
    .chan_bch_dec_valid   (chan_bch_dec_valid),
    .chan_bch_dec_data    (chan_bch_dec_data),
    .chan_bch_dec_last    (chan_bch_dec_last),
    .chan_bch_dec_meta    (chan_bch_dec_meta),
    .bch_chan_dec_ready   (bch_chan_dec_ready),
    .chan_bch_enc_valid   (chan_bch_enc_valid),
    .chan_bch_enc_req     (chan_bch_enc_req),
    .bch_chan_enc_ready   (bch_chan_enc_ready),
    .bch_chan_enc_valid   (bch_chan_enc_valid),
    .bch_chan_enc_data    (bch_chan_enc_data),
    .bch_chan_enc_last    (bch_chan_enc_last),
    .chan_bch_enc_ready   (chan_bch_enc_ready),
    .nand_ce_n            (nand_ce_n),
    .nand_cle             (nand_cle),
    .nand_ale             (nand_ale),
    .nand_we_n            (nand_we_n),
    .nand_re_n            (nand_re_n),
    .nand_dq_o            (nand_dq_o),
    .nand_dq_oe           (nand_dq_oe),
    .bus_dout             (u_bus.phase_q == sm_chan_pkg::PH_DOUT),
    .bus_left             (u_bus.left_q),
    .bus_answer           (u_bus.answer),
    .bus_unresolved       (u_bus.unresolved),
    .bus_load             (u_bus.load),
    .bus_first_cmd        (u_bus.first_cmd),
    .bus_pick_op          (u_bus.die_op[u_bus.pick_die]),
    .bus_run_op           (u_bus.run_op),
    .bus_pick_req         (u_bus.pick_req),
    .bus_run_req          (u_bus.run_req)
);
