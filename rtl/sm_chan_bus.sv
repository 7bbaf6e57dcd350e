// Channel bus sequencer: picks the next die sequence and drives the NAND cycles.
module sm_chan_bus
  import sm_pkg::*;
  import sm_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DIES
    input  sm_die_req_t [DIES_PER_CHANNEL-1:0] die_req,
    input  sm_op_t      [DIES_PER_CHANNEL-1:0] die_op,
    output logic        [DIES_PER_CHANNEL-1:0] die_grant,
    output logic        [DIES_PER_CHANNEL-1:0] die_done,
    output logic        [                15:0] die_word,

    // READ CODEWORD BUFFERS
    input  logic        [  FREE_W-1:0] rdbuf_free,     // words the buffers can still take
    input  logic                       rdbuf_cw_room,  // room for a whole codeword
    output logic                       xfer_start,
    output sm_cw_meta_t                xfer_meta,
    output logic        [CW_CNT_W-1:0] xfer_ncw,
    output logic                       cw_word_valid,
    output logic        [        15:0] cw_word,

    // PROGRAM CODEWORD BUFFERS
    input  logic             pg_head_ready,  // first codeword of a page is in
    input  logic [LUN_W-1:0] pg_head_lun,
    input  logic             pg_word_valid,
    input  logic [     15:0] pg_word,
    output logic             pg_word_take,

    // NAND BUS
    output logic [DIES_PER_CHANNEL-1:0] nand_ce_n,
    output logic                        nand_cle,
    output logic                        nand_ale,
    output logic                        nand_we_n,
    output logic                        nand_re_n,
    output logic [       NAND_DQ_W-1:0] nand_dq_o,
    output logic                        nand_dq_oe,
    input  logic [       NAND_DQ_W-1:0] nand_dq_i,
    input  logic                        nand_dqs_i,

    output logic [31:0] busy_count,
    output logic        idle
);

  localparam int D = DIES_PER_CHANNEL;
  localparam int DIE_IDX_W = (D > 1) ? $clog2(D) : 1;
  localparam int ADDR_BYTES = 5;

  // request classes, highest first
  typedef enum logic [1:0] {
    CLASS_CMD,
    CLASS_XFER,
    CLASS_POLL,
    CLASS_PROG
  } class_e;

  // SEQUENCE REGISTERS
  sm_seq_phase_e phase_q;
  logic [DIE_IDX_W-1:0] die_q;
  sm_seq_kind_e kind_q;
  logic [7:0] cmd2_q;
  logic has_cmd2_q;
  logic [7:0] cmd3_q;
  logic [8*ADDR_BYTES-1:0] addr_q;
  logic [2:0] addr_left_q;
  logic [WORD_CNT_W-1:0] left_q;  // words still to latch or receive
  sm_sink_e sink_q;
  logic [7:0] feature_q;
  logic started_q;  // first data word seen
  logic prog_waited_q;  // a read transfer passed a ready program page
  logic padding_q;  // the program is a padding word line
  logic record_q;  // record page: first codeword, then the marks
  logic moved_q;  // record page: write column moved to the marks

  // BUS OUTPUT AND INPUT FLOPS
  logic [D-1:0] ce_n_q;
  logic cle_q;
  logic ale_q;
  logic we_n_q;
  logic re_n_q;
  logic re_prev_q;  // read cycle one cycle earlier
  logic [NAND_DQ_W-1:0] dq_o_q;
  logic dq_oe_q;
  logic [NAND_DQ_W-1:0] dq_i_q;
  logic dqs_q;
  logic [31:0] busy_q;

  // ARBITRATION
  logic [3:0][D-1:0] class_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][D-1:0] class_grant;  // the index output is used instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0][DIE_IDX_W-1:0] class_index;
  logic [3:0] class_valid;
  logic pick_valid;
  class_e pick_class;
  logic [DIE_IDX_W-1:0] pick_die;
  logic load;
  logic ending;
  // Only the kind of the picked request is registered at the grant.
  /* verilator lint_off UNUSEDSIGNAL */
  sm_die_req_t pick_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // DIE TABLES
  // The selects read copies padded to a power of two, so that no index can
  // pass the end of a one-die channel's tables.
  sm_die_req_t [(1<<DIE_IDX_W)-1:0] req_slots;
  sm_op_t [(1<<DIE_IDX_W)-1:0] op_slots;

  always_comb begin
    req_slots        = '0;
    op_slots         = '0;
    req_slots[D-1:0] = die_req;
    op_slots[D-1:0]  = die_op;
  end

  always_comb begin
    class_req = '0;
    for (int d = 0; d < D; d++) begin
      if (die_req[d].valid) begin
        case (die_req[d].kind)
          SEQ_PAGE_READ, SEQ_ERASE, SEQ_SETF: class_req[CLASS_CMD][d] = 1'b1;
          SEQ_POLL: class_req[CLASS_POLL][d] = 1'b1;
          SEQ_PROG: class_req[CLASS_PROG][d] = pg_head_ready && (pg_head_lun == LUN_W'(d));
          default: begin
            // codeword transfers start only with a whole codeword of room
            class_req[CLASS_XFER][d] = !(die_op[d].kind inside {OPK_READ, OPK_SCAN_DECODE})
                                    || rdbuf_cw_room;
          end
        endcase
      end
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_class
    sm_rr_arb #(
        .N(D)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (class_req[c]),
        .advance    (load && (pick_class == class_e'(c))),
        .grant      (class_grant[c]),
        .grant_index(class_index[c]),
        .grant_valid(class_valid[c])
    );
  end

  // Commands first, then reads and polls. A program page that has waited
  // behind one read transfer goes next, so reads cannot starve programs.
  always_comb begin
    pick_valid = 1'b1;
    pick_class = CLASS_CMD;
    if (class_valid[CLASS_CMD]) begin
      pick_class = CLASS_CMD;
    end else if (class_valid[CLASS_PROG] && prog_waited_q) begin
      pick_class = CLASS_PROG;
    end else if (class_valid[CLASS_XFER]) begin
      pick_class = CLASS_XFER;
    end else if (class_valid[CLASS_POLL]) begin
      pick_class = CLASS_POLL;
    end else if (class_valid[CLASS_PROG]) begin
      pick_class = CLASS_PROG;
    end else begin
      pick_valid = 1'b0;
    end
  end

  assign pick_die = class_index[pick_class];
  assign pick_req = req_slots[pick_die];
  assign load     = pick_valid && ((phase_q == PH_IDLE) || ending);

  always_comb begin
    die_grant = '0;
    if (load) begin
      die_grant[pick_die] = 1'b1;
    end
  end

  // SEQUENCE SETUP
  // The grant registers only the die and the kind. Everything else is set
  // up in the first command cycle from the running die's op and request,
  // which hold still until the sequence ends, so the arbitration stays off
  // the paths into the sequence registers.
  /* verilator lint_off UNUSEDSIGNAL */
  sm_die_req_t                  run_req;  // valid drops at the grant
  sm_op_t                       run_op;  // window fields play no part on the bus
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           7:0] setup_cmd1;
  logic        [           7:0] setup_cmd2;
  logic                         setup_has_cmd2;
  logic        [           2:0] setup_addr_count;
  sm_sink_e                     setup_sink;
  logic        [    PAGE_W-1:0] run_page;
  logic        [     ROW_W-1:0] run_row;
  logic        [     COL_W-1:0] run_col;
  logic        [WORD_CNT_W-1:0] run_words;
  logic                         run_cw;
  logic                         run_record;
  logic                         first_cmd;

  function automatic logic [COL_W-1:0] sector_column(input logic [1:0] sector);
    case (sector)
      2'd0:    return COL_W'(0);
      2'd1:    return COL_W'(SECTOR_RAW_BYTES);
      2'd2:    return COL_W'(2 * SECTOR_RAW_BYTES);
      default: return COL_W'(3 * SECTOR_RAW_BYTES);
    endcase
  endfunction

  function automatic logic [WORD_CNT_W-1:0] sector_words(input logic [2:0] sectors);
    case (sectors)
      3'd2:    return WORD_CNT_W'(2 * SECTOR_WORDS);
      3'd3:    return WORD_CNT_W'(3 * SECTOR_WORDS);
      3'd4:    return WORD_CNT_W'(4 * SECTOR_WORDS);
      default: return WORD_CNT_W'(SECTOR_WORDS);
    endcase
  endfunction

  assign run_req   = req_slots[die_q];
  assign run_op    = op_slots[die_q];
  assign first_cmd = (phase_q == PH_CMD1);

  always_comb begin
    setup_has_cmd2   = 1'b0;
    setup_cmd2       = NAND_READ_2;
    setup_addr_count = 3'd5;
    case (kind_q)
      SEQ_PAGE_READ: begin
        setup_cmd1     = NAND_READ_1;
        setup_has_cmd2 = 1'b1;
      end
      SEQ_ERASE: begin
        setup_cmd1       = NAND_ERASE_1;
        setup_cmd2       = NAND_ERASE_2;
        setup_has_cmd2   = !run_req.multi;
        setup_addr_count = 3'd3;
      end
      SEQ_POLL: begin
        setup_cmd1       = NAND_STATUS_ENH;
        setup_addr_count = 3'd3;
      end
      SEQ_XFER: begin
        setup_cmd1     = NAND_CHG_COL_ENH_1;
        setup_cmd2     = NAND_CHG_COL_2;
        setup_has_cmd2 = 1'b1;
      end
      SEQ_PROG: begin
        setup_cmd1 = NAND_PROG_1;
      end
      default: begin
        setup_cmd1       = NAND_SET_FEATURES;
        setup_addr_count = 3'd1;
      end
    endcase
  end

  always_comb begin
    setup_sink = SINK_STATUS;
    if (kind_q == SEQ_XFER) begin
      case (run_op.kind)
        OPK_READ, OPK_SCAN_DECODE: setup_sink = SINK_CW;
        OPK_SCAN_MARKER: setup_sink = run_req.second ? SINK_MARK : SINK_MARKER;
        default: setup_sink = SINK_MARK;
      endcase
    end
  end

  always_comb begin
    case (kind_q)
      SEQ_ERASE: run_page = '0;
      SEQ_PROG:  run_page = run_op.page + PAGE_W'(run_req.page);
      default:   run_page = run_op.page;
    endcase
  end

  // The plane 1 part of a pair addresses the other plane of the op's block.
  assign run_row = ROW_W'({run_op.chunk[CHUNK_W-1:1], run_op.chunk[0] | run_req.plane, run_page});
  assign run_cw = (kind_q == SEQ_XFER) && (run_op.kind inside {OPK_READ, OPK_SCAN_DECODE});

  // Only the first codeword and the marks of a record page go on the bus.
  // The die keeps every other column of the page erased.
  assign run_record = (kind_q == SEQ_PROG) && (run_op.dest == DEST_MEDIA)
                   && (run_op.chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK));

  always_comb begin
    run_col   = '0;
    run_words = '0;
    case (kind_q)
      SEQ_POLL: run_words = WORD_CNT_W'(1);
      SEQ_XFER: begin
        case (run_op.kind)
          OPK_READ: begin
            run_col   = sector_column(run_op.sector);
            run_words = sector_words(run_op.nsectors);
          end
          OPK_SCAN_DECODE: run_words = WORD_CNT_W'(CW_WORDS);
          OPK_SCAN_MARKER: begin
            run_col   = run_req.second ? COL_W'(MARK_COLUMN) : COL_W'(MARKER_COLUMN);
            run_words = WORD_CNT_W'(1);
          end
          OPK_SCAN_PAD: begin
            run_col   = COL_W'(PAD_MARK_COLUMN);
            run_words = WORD_CNT_W'(1);
          end
          default: begin
            run_col   = COL_W'(MARK_COLUMN);
            run_words = WORD_CNT_W'(1);
          end
        endcase
      end
      SEQ_PROG: run_words = run_record ? WORD_CNT_W'(RECORD_PROG_WORDS) : WORD_CNT_W'(PROG_WORDS);
      SEQ_SETF: run_words = WORD_CNT_W'(2);
      default:  run_words = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (first_cmd) begin
      if (kind_q == SEQ_SETF) begin
        addr_q <= {32'h0, NAND_FEAT_READ_OFS};
      end else if (kind_q inside {SEQ_ERASE, SEQ_POLL}) begin
        addr_q <= {16'h0, run_row};
      end else begin
        addr_q <= {run_row, run_col};
      end
    end else if (phase_q == PH_WCOL) begin
      addr_q <= (8 * ADDR_BYTES)'(MARK_COLUMN);
    end else if (phase_q == PH_ADDR) begin
      addr_q <= addr_q >> 8;
    end
  end

  // DATA PHASE FLOW
  logic        answer;
  logic        last_answer;
  logic [ 1:0] unresolved;
  logic        read_more;
  logic        din_word_valid;
  logic [15:0] din_word;
  logic        din_emit;
  logic        din_last;
  logic        col_move;

  assign answer = (phase_q == PH_DOUT) && dqs_q;
  assign last_answer = answer && (left_q == WORD_CNT_W'(1));
  assign unresolved = 2'(!re_n_q) + 2'(re_prev_q);

  // Ask for a word only while the words still wanted outnumber the answer
  // in hand and the reads still unanswered, so the die never answers more.
  assign read_more = (phase_q == PH_DOUT)
                  && (left_q > (WORD_CNT_W'(answer) + WORD_CNT_W'(unresolved)))
                  && ((sink_q != SINK_CW) || (rdbuf_free >= FREE_W'(4)));

  always_comb begin
    din_word_valid = 1'b1;
    din_word       = 16'h0000;
    if (kind_q == SEQ_PROG) begin
      if (left_q > WORD_CNT_W'(2)) begin
        din_word_valid = pg_word_valid;
        din_word       = pg_word;
      end else if (left_q == WORD_CNT_W'(1)) begin
        din_word = padding_q ? 16'h0000 : 16'hFFFF;
      end
    end else if (left_q == WORD_CNT_W'(2)) begin
      din_word = {8'h00, feature_q};
    end
  end

  // a record page stops before its marks to move the write column
  assign col_move = (phase_q == PH_DIN) && record_q && !moved_q && (left_q == WORD_CNT_W'(2));
  assign din_emit = (phase_q == PH_DIN) && din_word_valid && !col_move;
  assign din_last = din_emit && (left_q == WORD_CNT_W'(1));
  assign pg_word_take = din_emit && (kind_q == SEQ_PROG) && (left_q > WORD_CNT_W'(2));

  always_comb begin
    ending = 1'b0;
    case (phase_q)
      PH_ADDR: ending = (addr_left_q == 3'd1) && !has_cmd2_q && (kind_q == SEQ_ERASE);
      PH_CMD2: ending = (kind_q != SEQ_XFER);
      PH_DIN:  ending = din_last && (kind_q == SEQ_SETF);
      PH_DOUT: ending = last_answer;
      PH_CMD3: ending = 1'b1;
      default: ending = 1'b0;
    endcase
  end

  // RESULTS TO THE DIES AND THE READ BUFFERS
  always_comb begin
    die_done = '0;
    if (ending) begin
      die_done[die_q] = 1'b1;
    end
  end

  assign die_word      = dq_i_q;
  assign cw_word_valid = answer && (sink_q == SINK_CW);
  assign cw_word       = dq_i_q;

  // PHASES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PH_IDLE;
      die_q         <= '0;
      kind_q        <= SEQ_POLL;
      addr_left_q   <= '0;
      left_q        <= '0;
      started_q     <= 1'b0;
      prog_waited_q <= 1'b0;
      record_q      <= 1'b0;
      moved_q       <= 1'b0;
    end else begin
      if (load) begin
        phase_q   <= PH_CMD1;
        die_q     <= pick_die;
        kind_q    <= pick_req.kind;
        started_q <= 1'b0;
        moved_q   <= 1'b0;
        if (pick_class == CLASS_PROG) begin
          prog_waited_q <= 1'b0;
        end else if (pick_class == CLASS_XFER && class_valid[CLASS_PROG]) begin
          prog_waited_q <= 1'b1;
        end
      end else if (ending) begin
        phase_q <= PH_IDLE;
      end else begin
        case (phase_q)
          PH_CMD1: begin
            phase_q     <= PH_ADDR;
            addr_left_q <= setup_addr_count;
            left_q      <= run_words;
            record_q    <= run_record;
          end
          PH_ADDR: begin
            addr_left_q <= addr_left_q - 1'b1;
            if (addr_left_q == 3'd1) begin
              if (has_cmd2_q) begin
                phase_q <= PH_CMD2;
              end else if (kind_q == SEQ_POLL) begin
                phase_q <= PH_DOUT;
              end else begin
                phase_q <= PH_DIN;
              end
            end
          end
          PH_CMD2: phase_q <= PH_DOUT;
          PH_DIN: begin
            if (din_emit) begin
              left_q    <= left_q - 1'b1;
              started_q <= 1'b1;
            end
            if (din_last) begin
              phase_q <= PH_CMD3;
            end else if (col_move) begin
              phase_q <= PH_WCOL;
            end
          end
          PH_WCOL: begin
            phase_q     <= PH_ADDR;
            addr_left_q <= 3'd2;
            moved_q     <= 1'b1;
          end
          PH_DOUT: begin
            if (answer) begin
              left_q    <= left_q - 1'b1;
              started_q <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // SEQUENCE PARAMETERS
  always_ff @(posedge clk) begin
    if (first_cmd) begin
      cmd2_q     <= setup_cmd2;
      has_cmd2_q <= setup_has_cmd2;
      if (run_req.multi) begin
        cmd3_q <= NAND_PROG_MP_NEXT;
      end else begin
        cmd3_q <= (run_req.page == 2'd2) ? NAND_PROG_2 : NAND_PROG_PAGE_NEXT;
      end
      sink_q <= setup_sink;
      feature_q <= run_req.feature;
      padding_q <= (run_op.dest == DEST_MEDIA) && (run_op.chunk[CHUNK_W-1:1] != (CHUNK_W - 1)'(RECORD_BLOCK));
    end
  end

  // CODEWORD TRANSFER START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_start <= 1'b0;
    end else begin
      xfer_start <= first_cmd && run_cw;
    end
  end

  always_ff @(posedge clk) begin
    if (first_cmd && run_cw) begin
      xfer_meta.dest   <= (run_op.kind == OPK_SCAN_DECODE) ? DEST_SCAN : run_op.dest;
      xfer_meta.op     <= run_op.id;
      xfer_meta.tag    <= run_op.tag;
      xfer_meta.entry  <= run_op.entry;
      xfer_meta.cw     <= '0;
      xfer_meta.last   <= 1'b0;
      xfer_meta.slot   <= '0;
      xfer_meta.retry  <= run_op.retry;
      xfer_meta.erased <= 1'b0;
      xfer_ncw         <= (run_op.kind == OPK_READ) ? {run_op.nsectors, 2'b00} : CW_CNT_W'(1);
    end
  end

  // BUS CYCLES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_n_q    <= '1;
      cle_q     <= 1'b0;
      ale_q     <= 1'b0;
      we_n_q    <= 1'b1;
      re_n_q    <= 1'b1;
      re_prev_q <= 1'b0;
      dq_o_q    <= '0;
      dq_oe_q   <= 1'b0;
      dqs_q     <= 1'b0;
    end else begin
      ce_n_q    <= '1;
      cle_q     <= 1'b0;
      ale_q     <= 1'b0;
      we_n_q    <= 1'b1;
      re_n_q    <= 1'b1;
      re_prev_q <= !re_n_q;
      dq_oe_q   <= 1'b0;
      dqs_q     <= nand_dqs_i;
      // the die keeps its chip enable to its last latch cycle or answer
      if (phase_q != PH_IDLE && !(ending && phase_q == PH_DOUT)) begin
        ce_n_q[die_q] <= 1'b0;
      end
      case (phase_q)
        PH_CMD1: begin
          cle_q   <= 1'b1;
          we_n_q  <= 1'b0;
          dq_o_q  <= {8'h00, setup_cmd1};
          dq_oe_q <= 1'b1;
        end
        PH_ADDR: begin
          ale_q   <= 1'b1;
          we_n_q  <= 1'b0;
          dq_o_q  <= {8'h00, addr_q[7:0]};
          dq_oe_q <= 1'b1;
        end
        PH_CMD2: begin
          cle_q   <= 1'b1;
          we_n_q  <= 1'b0;
          dq_o_q  <= {8'h00, cmd2_q};
          dq_oe_q <= 1'b1;
        end
        PH_DIN: begin
          if (din_emit) begin
            we_n_q  <= 1'b0;
            dq_o_q  <= din_word;
            dq_oe_q <= 1'b1;
          end
        end
        PH_DOUT: begin
          re_n_q <= !read_more;
        end
        PH_CMD3: begin
          cle_q   <= 1'b1;
          we_n_q  <= 1'b0;
          dq_o_q  <= {8'h00, cmd3_q};
          dq_oe_q <= 1'b1;
        end
        PH_WCOL: begin
          cle_q   <= 1'b1;
          we_n_q  <= 1'b0;
          dq_o_q  <= {8'h00, NAND_CHG_WR_COL};
          dq_oe_q <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (nand_dqs_i) begin
      dq_i_q <= nand_dq_i;
    end
  end

  // BUSY COUNT
  // Every cycle from the first to the last word of a data burst counts,
  // pacing gaps included. Read transfers count on the registered answers.
  // The column move of a record page splits it into two bursts.
  logic busy_inc;

  assign busy_inc = ((phase_q == PH_DIN) && (kind_q == SEQ_PROG) && (started_q || din_emit) && !col_move)
                 || ((phase_q == PH_DOUT) && (kind_q == SEQ_XFER) && (started_q || answer));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (busy_inc) begin
      busy_q <= busy_q + 1'b1;
    end
  end

  // OUTPUTS
  assign nand_ce_n  = ce_n_q;
  assign nand_cle   = cle_q;
  assign nand_ale   = ale_q;
  assign nand_we_n  = we_n_q;
  assign nand_re_n  = re_n_q;
  assign nand_dq_o  = dq_o_q;
  assign nand_dq_oe = dq_oe_q;
  assign busy_count = busy_q;
  assign idle       = (phase_q == PH_IDLE);

endmodule
