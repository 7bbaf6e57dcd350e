// Admin command processor.
module sm_admin
  import sm_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  sm_ctrl_t regs_all_ctrl,
    output logic     admin_regs_idle,

    input  logic                        queue_admin_cmd_valid,
    input  sm_sqe_t                     queue_admin_cmd,
    output logic                        admin_queue_cmd_ready,
    output logic                        admin_queue_cqe_valid,
    output sm_cqe_req_t                 admin_queue_cqe,
    input  logic                        queue_admin_cqe_ready,
    output logic                        admin_queue_qop_valid,
    output sm_qop_t                     admin_queue_qop,
    input  logic                        queue_admin_qop_ready,
    input  logic                        queue_admin_qop_done_valid,
    input  logic         [STATUS_W-1:0] queue_admin_qop_status,
    output sm_arb_cfg_t                 admin_queue_arb,
    output sm_coal_cfg_t                admin_queue_coal,
    output logic      [NUM_VECTORS-1:0] admin_queue_coal_off,

    output logic                             admin_dma_req_valid,
    output sm_admin_xfer_t                   admin_dma_req,
    input  logic                             dma_admin_req_ready,
    output logic                             admin_dma_data_valid,
    output logic           [HOST_DATA_W-1:0] admin_dma_data,
    output logic                             admin_dma_data_last,
    input  logic                             dma_admin_data_ready,
    input  logic                             dma_admin_done_valid,
    input  logic                             dma_admin_done_error,

    output logic                             admin_chunk_rd_valid,
    output logic           [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    input  logic                             chunk_admin_rd_ready,
    input  logic                             chunk_admin_rd_valid,
    input  sm_chunk_info_t                   chunk_admin_rd,

    // ABORT
    output logic          admin_vector_abort_valid,
    output sm_abort_req_t admin_vector_abort,
    input  logic          vector_admin_abort_ready,
    input  logic          vector_admin_abort_done_valid,
    input  logic          vector_admin_abort_found,

    // LOG PAGES AND EVENTS
    output logic                             admin_log_page_valid,
    output sm_log_page_req_t                 admin_log_page,
    input  logic                             log_admin_page_ready,
    input  logic                             log_admin_beat_valid,
    input  logic           [HOST_DATA_W-1:0] log_admin_beat,
    output logic                             admin_log_beat_ready,
    output logic                             admin_log_read_done_valid,  // page read with RAE clear
    output logic           [            7:0] admin_log_read_done_lid,
    input  logic                             log_admin_error_event_valid,
    input  logic           [            7:0] log_admin_error_event_info,
    input  logic                             log_admin_smart_event_valid,
    input  logic           [            7:0] log_admin_smart_event_info,
    input  logic                             log_admin_note_event_valid
);

  // STUB: Abort, asynchronous events, the new log pages and features are not written yet
  assign admin_queue_coal          = '0;
  assign admin_queue_coal_off      = '0;
  assign admin_vector_abort_valid  = 1'b0;
  assign admin_vector_abort        = '0;
  assign admin_log_page_valid      = 1'b0;
  assign admin_log_page            = '0;
  assign admin_log_beat_ready      = 1'b1;
  assign admin_log_read_done_valid = 1'b0;
  assign admin_log_read_done_lid   = '0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic stub_unused;
  assign stub_unused = ^{vector_admin_abort_ready, vector_admin_abort_done_valid, vector_admin_abort_found,
                         log_admin_page_ready, log_admin_beat_valid, log_admin_beat,
                         log_admin_error_event_valid, log_admin_error_event_info,
                         log_admin_smart_event_valid, log_admin_smart_event_info, log_admin_note_event_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [15:0] LAST_QID = 16'(NUM_IO_QUEUES);
  localparam logic [15:0] MAX_QSIZE = 16'd1023;  // zero based
  localparam logic [31:0] QUEUE_COUNT = {16'(NUM_IO_QUEUES - 1), 16'(NUM_IO_QUEUES - 1)};
  localparam logic [7:0] LID_CHUNK_LOG = 8'hCA;
  localparam logic [7:0] FID_ARB = 8'h01;
  localparam logic [7:0] FID_QUEUES = 8'h07;
  localparam logic [31:0] FEATURE_CHANGEABLE = 32'h4;
  localparam int DENSE_W = $clog2(TOTAL_CHUNKS);
  localparam int DIE_BITS = $clog2(DIES_PER_CHANNEL);
  localparam logic [63:0] LOG_BYTES = 64'(TOTAL_CHUNKS) * 64'd32;
  localparam int ROW_DEPTH = 4;
  localparam int ROW_CNT_W = $clog2(ROW_DEPTH + 1);
  localparam int VECTOR_SENTINEL = (1 << VEC_W) - 1;
  localparam bit VECTOR_SENTINEL_OK = (VECTOR_SENTINEL >= NUM_VECTORS);

  typedef enum logic [2:0] {
    AD_IDLE,
    AD_DECODE,
    AD_QOP,
    AD_QOP_WAIT,
    AD_XFER_REQ,
    AD_XFER_DATA,
    AD_XFER_WAIT,
    AD_CQE
  } admin_state_e;

  typedef enum logic [2:0] {
    PG_CONTROLLER,
    PG_NAMESPACE,
    PG_NS_LIST,
    PG_GEOMETRY,
    PG_CHUNK_LOG
  } page_e;

  typedef enum logic [1:0] {
    ACT_CQE,
    ACT_QOP,
    ACT_XFER
  } action_e;

  admin_state_e        state_q;
  logic                live_q;

  // COMMAND FIELDS
  logic         [ 7:0] opcode_q;
  logic         [ 1:0] fuse_q;
  logic         [ 1:0] psdt_q;
  logic         [15:0] cid_q;
  logic         [31:0] nsid_q;
  logic         [63:0] prp1_q;
  logic         [63:0] prp2_q;
  logic         [31:0] cdw10_q;
  logic         [31:0] cdw11_q;
  logic         [31:0] cdw12_q;
  logic         [31:0] cdw13_q;
  logic                accept;

  assign admin_queue_cmd_ready = live_q && (state_q == AD_IDLE);
  assign accept                = queue_admin_cmd_valid && admin_queue_cmd_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      opcode_q <= queue_admin_cmd.sqe[7:0];
      fuse_q   <= queue_admin_cmd.sqe[9:8];
      psdt_q   <= queue_admin_cmd.sqe[15:14];
      cid_q    <= queue_admin_cmd.sqe[31:16];
      nsid_q   <= queue_admin_cmd.sqe[63:32];
      prp1_q   <= queue_admin_cmd.sqe[32*6+:64];
      prp2_q   <= queue_admin_cmd.sqe[32*8+:64];
      cdw10_q  <= queue_admin_cmd.sqe[32*10+:32];
      cdw11_q  <= queue_admin_cmd.sqe[32*11+:32];
      cdw12_q  <= queue_admin_cmd.sqe[32*12+:32];
      cdw13_q  <= queue_admin_cmd.sqe[32*13+:32];
    end
  end

  // DECODE
  logic        [        15:0] qid;
  logic        [        15:0] qsize;
  logic        [        15:0] cqid;
  logic        [        15:0] vector;
  logic        [         7:0] cns;
  logic        [         7:0] fid;
  logic        [         2:0] select;
  logic        [        31:0] log_dwords;
  logic        [        63:0] log_offset;
  logic                       qid_bad;
  logic                       qsize_bad;
  logic                       vector_bad;
  logic        [STATUS_W-1:0] dec_status;
  logic        [        31:0] dec_dw0;
  action_e                    dec_action;
  page_e                      dec_page;
  logic        [        12:0] dec_nbytes;
  logic                       dec_set_arb;
  sm_qop_t                    dec_qop;
  sm_arb_cfg_t                arb_q;
  logic        [        31:0] arb_dword;

  assign qid        = cdw10_q[15:0];
  assign qsize      = cdw10_q[31:16];
  assign cqid       = cdw11_q[31:16];
  assign vector     = cdw11_q[31:16];
  assign cns        = cdw10_q[7:0];
  assign fid        = cdw10_q[7:0];
  assign select     = cdw10_q[10:8];
  assign log_dwords = {cdw11_q[15:0], cdw10_q[31:16]};
  assign log_offset = {cdw13_q, cdw12_q};
  assign qid_bad    = (qid == '0) || (qid > LAST_QID);
  assign qsize_bad  = (qsize == '0) || (qsize > MAX_QSIZE);
  assign vector_bad = (vector >= 16'(NUM_VECTORS));
  assign arb_dword  = {arb_q.weight_high, arb_q.weight_medium, arb_q.weight_low, 5'b0, arb_q.burst};

  always_comb begin
    dec_status     = ST_SUCCESS;
    dec_dw0        = '0;
    dec_action     = ACT_CQE;
    dec_page       = PG_GEOMETRY;
    dec_nbytes     = 13'd4096;
    dec_set_arb    = 1'b0;
    dec_qop        = '0;

    // Fields out of range reach sm_queue as values it rejects with the same
    // status, so its checks keep their order (IOSQES or IOCQES, queue ID,
    // size, vector, completion queue).
    dec_qop.qid    = qid_bad ? '0 : QID_W'(qid);
    dec_qop.base   = {prp1_q[63:12], 12'h000};
    dec_qop.size   = qsize_bad ? '0 : qsize[9:0];
    dec_qop.cqid   = ((cqid == '0) || (cqid > LAST_QID)) ? '0 : QID_W'(cqid);
    dec_qop.prio   = cdw11_q[2:1];
    dec_qop.ien    = cdw11_q[1];
    dec_qop.vector = vector_bad ? VEC_W'(VECTOR_SENTINEL) : VEC_W'(vector);

    case (opcode_q)
      OPC_ADM_DELETE_SQ, OPC_ADM_DELETE_CQ: begin
        dec_qop.op = (opcode_q == OPC_ADM_DELETE_SQ) ? QOP_DELETE_SQ : QOP_DELETE_CQ;
        dec_action = ACT_QOP;
      end
      OPC_ADM_CREATE_CQ: begin
        dec_qop.op = QOP_CREATE_CQ;
        dec_action = ACT_QOP;
        if (!cdw11_q[0]) begin
          dec_status = ST_INVALID_FIELD;
        end else if (vector_bad && !VECTOR_SENTINEL_OK) begin
          // Every vector field value names a vector in this build, so the
          // range check cannot be left to sm_queue.
          dec_status = ST_INVALID_VECTOR;
        end
      end
      OPC_ADM_CREATE_SQ: begin
        dec_qop.op = QOP_CREATE_SQ;
        dec_action = ACT_QOP;
        if (!cdw11_q[0]) begin
          dec_status = ST_INVALID_FIELD;
        end
      end
      OPC_ADM_IDENTIFY: begin
        dec_action = ACT_XFER;
        case (cns)
          8'h00: begin
            dec_page = PG_NAMESPACE;
            if (nsid_q != 32'd1) begin
              dec_status = ST_INVALID_NS;
            end
          end
          8'h01:   dec_page = PG_CONTROLLER;
          8'h02: begin
            dec_page = PG_NS_LIST;
            if (nsid_q >= 32'hFFFF_FFFE) begin
              dec_status = ST_INVALID_NS;
            end
          end
          default: dec_status = ST_INVALID_FIELD;
        endcase
      end
      OPC_ADM_GEOMETRY: begin
        dec_action = ACT_XFER;
        dec_page   = PG_GEOMETRY;
      end
      OPC_ADM_GET_LOG: begin
        dec_action = ACT_XFER;
        dec_page   = PG_CHUNK_LOG;
        dec_nbytes = {log_dwords[10:0], 2'b00} + 13'd4;
        if ((cdw10_q[7:0] != LID_CHUNK_LOG) || (log_dwords > 32'd1023) || (log_dwords[2:0] != 3'd7)
            || (log_offset[4:0] != '0) || (log_offset >= LOG_BYTES)) begin
          dec_status = ST_INVALID_FIELD;
        end
      end
      OPC_ADM_SET_FEATURES: begin
        if (cdw10_q[31]) begin
          dec_status = ST_FEATURE_NOT_SAVE;
        end else if (fid == FID_ARB) begin
          dec_set_arb = 1'b1;
        end else if (fid == FID_QUEUES) begin
          dec_dw0 = QUEUE_COUNT;
          if ((cdw11_q[15:0] == 16'hFFFF) || (cdw11_q[31:16] == 16'hFFFF)) begin
            dec_status = ST_INVALID_FIELD;
          end
        end else begin
          dec_status = ST_INVALID_FIELD;
        end
      end
      OPC_ADM_GET_FEATURES: begin
        if (select > 3'd3) begin
          dec_status = ST_INVALID_FIELD;
        end else if (fid == FID_ARB) begin
          dec_dw0 = (select == 3'd3) ? FEATURE_CHANGEABLE : (select == 3'd0) ? arb_dword : 32'h0;
        end else if (fid == FID_QUEUES) begin
          dec_dw0 = (select == 3'd3) ? FEATURE_CHANGEABLE : QUEUE_COUNT;
        end else begin
          dec_status = ST_INVALID_FIELD;
        end
      end
      default: dec_status = ST_INVALID_OPCODE;
    endcase

    // Fused commands and SGLs are not supported on the admin queue.
    if ((dec_status != ST_INVALID_OPCODE) && ((fuse_q != '0) || (psdt_q != '0))) begin
      dec_status = ST_INVALID_FIELD;
    end
    if (dec_status != ST_SUCCESS) begin
      dec_action  = ACT_CQE;
      dec_set_arb = 1'b0;
      dec_dw0     = '0;
    end
  end

  // COMMAND SEQUENCE
  logic    [STATUS_W-1:0] status_q;
  logic    [        31:0] dw0_q;
  page_e                  page_q;
  logic    [        12:0] nbytes_q;
  logic                   ns_listed_q;
  sm_qop_t                qop_q;
  logic                   data_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      state_q <= AD_IDLE;
    end else begin
      live_q <= 1'b1;
      case (state_q)
        AD_IDLE:      if (accept) state_q <= AD_DECODE;
        AD_DECODE: begin
          case (dec_action)
            ACT_QOP:  state_q <= AD_QOP;
            ACT_XFER: state_q <= AD_XFER_REQ;
            default:  state_q <= AD_CQE;
          endcase
        end
        AD_QOP:       if (queue_admin_qop_ready) state_q <= AD_QOP_WAIT;
        AD_QOP_WAIT:  if (queue_admin_qop_done_valid) state_q <= AD_CQE;
        AD_XFER_REQ:  if (dma_admin_req_ready) state_q <= AD_XFER_DATA;
        AD_XFER_DATA: if (data_done) state_q <= AD_XFER_WAIT;
        AD_XFER_WAIT: if (dma_admin_done_valid) state_q <= AD_CQE;
        default:      if (queue_admin_cqe_ready) state_q <= AD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == AD_DECODE) begin
      status_q    <= dec_status;
      dw0_q       <= dec_dw0;
      page_q      <= dec_page;
      nbytes_q    <= dec_nbytes;
      ns_listed_q <= (nsid_q == '0);
      qop_q       <= dec_qop;
    end else if (state_q == AD_QOP_WAIT && queue_admin_qop_done_valid) begin
      status_q <= queue_admin_qop_status;
    end else if (state_q == AD_XFER_WAIT && dma_admin_done_valid) begin
      status_q <= dma_admin_done_error ? ST_DATA_XFER_ERROR : ST_SUCCESS;
    end
  end

  // FEATURES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_q <= '0;
    end else if (regs_all_ctrl.queues_clear) begin
      arb_q <= '0;
    end else if (state_q == AD_DECODE && dec_set_arb) begin
      arb_q <= '{
          burst: cdw11_q[2:0],
          weight_low: cdw11_q[15:8],
          weight_medium: cdw11_q[23:16],
          weight_high: cdw11_q[31:24]
      };
    end
  end

  assign admin_queue_arb = arb_q;

  // QUEUE OPERATIONS
  assign admin_queue_qop_valid = (state_q == AD_QOP);
  assign admin_queue_qop       = qop_q;

  // PAGE TRANSFER
  assign admin_dma_req_valid   = (state_q == AD_XFER_REQ);
  assign admin_dma_req         = '{prp1: prp1_q, prp2: prp2_q, nbytes: nbytes_q};

  logic [            8:0] beat_q;
  logic [            8:0] beats;
  logic [HOST_DATA_W-1:0] constant_beat;
  logic                   out_valid_q;
  logic [HOST_DATA_W-1:0] out_data_q;
  logic                   out_last_q;
  logic                   out_load;
  logic                   beat_ready;
  logic [HOST_DATA_W-1:0] beat_data;

  assign beats = nbytes_q[12:4];
  assign data_done = out_valid_q && out_last_q && dma_admin_data_ready;
  assign out_load  = (state_q == AD_XFER_DATA) && (beat_q != beats) && beat_ready
                  && (!out_valid_q || dma_admin_data_ready);

  sm_admin_page u_page (
      .page     (page_q[1:0]),
      .beat     (beat_q[7:0]),
      .ns_listed(ns_listed_q),
      .data     (constant_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (dma_admin_data_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == AD_DECODE) begin
      beat_q <= '0;
    end else if (out_load) begin
      beat_q <= beat_q + 1'b1;
    end
    if (out_load) begin
      out_data_q <= beat_data;
      out_last_q <= (beat_q == beats - 1'b1);
    end
  end

  assign admin_dma_data_valid = out_valid_q;
  assign admin_dma_data       = out_data_q;
  assign admin_dma_data_last  = out_last_q;

  // CHUNK INFORMATION LOG
  // Rows past the end of the table read as zero. Row reads are issued only
  // while the row queue has room for their answers, which cannot wait.
  logic           [      DENSE_W:0] log_first;
  logic           [      DENSE_W:0] log_rows;
  logic           [      DENSE_W:0] rd_index_q;
  logic           [      DENSE_W:0] rd_left_q;
  logic           [      DENSE_W:0] gen_index_q;
  logic           [      DENSE_W:0] gen_real_q;  // rows still to come from the table
  logic           [  ROW_CNT_W-1:0] rd_pending_q;
  logic           [  ROW_CNT_W-1:0] row_count;
  logic                             row_valid;
  logic                             row_room;  // credits keep room for every answer
  logic                             row_pop;
  sm_chunk_info_t                   row;
  logic                             rd_issue;
  logic           [CHUNK_IDX_W-1:0] gen_chunk;
  logic           [HOST_DATA_W-1:0] log_beat;
  logic           [           63:0] row_lba;
  logic           [            7:0] row_state;

  function automatic logic [CHUNK_IDX_W-1:0] chunk_address(input logic [DENSE_W:0] dense);
    logic [CHUNK_W-1:0] chunk;
    logic [LUN_W-1:0]   lun;
    logic [CH_W-1:0]    group;
    chunk = dense[CHUNK_W-1:0];
    lun   = LUN_W'((dense >> CHUNK_W) & (DENSE_W + 1)'(DIES_PER_CHANNEL - 1));
    group = CH_W'(dense >> (CHUNK_W + DIE_BITS));
    return {group, lun, chunk};
  endfunction

  assign log_first = (DENSE_W + 1)'(log_offset >> 5);
  assign log_rows = (DENSE_W + 1)'(dec_nbytes >> 5);

  assign rd_issue = admin_chunk_rd_valid && chunk_admin_rd_ready;
  assign admin_chunk_rd_valid = (state_q == AD_XFER_DATA) && (page_q == PG_CHUNK_LOG) && (rd_left_q != '0)
                             && ((rd_pending_q + row_count) < ROW_CNT_W'(ROW_DEPTH));
  assign admin_chunk_rd_idx = chunk_address(rd_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= '0;
    end else if (rd_issue != chunk_admin_rd_valid) begin
      rd_pending_q <= rd_issue ? rd_pending_q + 1'b1 : rd_pending_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == AD_DECODE) begin
      rd_index_q  <= log_first;
      gen_index_q <= log_first;
      // rows that exist in the table
      if ((DENSE_W + 1)'(TOTAL_CHUNKS) - log_first < log_rows) begin
        rd_left_q  <= (DENSE_W + 1)'(TOTAL_CHUNKS) - log_first;
        gen_real_q <= (DENSE_W + 1)'(TOTAL_CHUNKS) - log_first;
      end else begin
        rd_left_q  <= log_rows;
        gen_real_q <= log_rows;
      end
    end else begin
      if (rd_issue) begin
        rd_index_q <= rd_index_q + 1'b1;
        rd_left_q  <= rd_left_q - 1'b1;
      end
      if (out_load && beat_q[0]) begin
        gen_index_q <= gen_index_q + 1'b1;
        if (gen_real_q != '0) begin
          gen_real_q <= gen_real_q - 1'b1;
        end
      end
    end
  end

  sm_fifo #(
      .WIDTH($bits(sm_chunk_info_t)),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_admin_rd_valid),
      .in_ready (row_room),
      .in_data  (chunk_admin_rd),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row),
      .count    (row_count)
  );

  assign gen_chunk = chunk_address(gen_index_q);
  assign row_lba   = 64'({gen_chunk, SECTOR_W'(0)});
  assign row_pop   = out_load && beat_q[0] && (gen_real_q != '0);

  always_comb begin
    case (row.state)
      CHUNK_FREE:   row_state = 8'h01;
      CHUNK_CLOSED: row_state = 8'h02;
      CHUNK_OPEN:   row_state = 8'h04;
      default:      row_state = 8'h08;
    endcase
    if (gen_real_q == '0) begin
      log_beat = '0;
    end else if (!beat_q[0]) begin
      log_beat = {row_lba, 40'h0, row.wear[7:0], 8'h01, row_state};
    end else begin
      log_beat = {row_lba | 64'(row.wp), 64'(SECTORS_PER_CHUNK)};
    end
  end

  assign beat_ready = (page_q != PG_CHUNK_LOG) || (gen_real_q == '0) || row_valid;
  assign beat_data = (page_q == PG_CHUNK_LOG) ? log_beat : constant_beat;

  // COMPLETION
  assign admin_queue_cqe_valid = (state_q == AD_CQE);
  assign admin_queue_cqe = '{
          sqid: '0,
          cid: cid_q,
          status: status_q,
          dw0: dw0_q,
          dw1: '0,
          has_tag: 1'b0,
          tag: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_regs_idle <= 1'b0;
    end else begin
      admin_regs_idle <= (state_q == AD_IDLE) && !accept;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{row_room, row.reset_pending, row.wear[15:8], row.wp[SECTOR_W],
                    queue_admin_cmd.sqid, queue_admin_cmd.sqe, regs_all_ctrl, cdw11_q[7:3],
                    cdw10_q[30:11], log_dwords[31:11]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
