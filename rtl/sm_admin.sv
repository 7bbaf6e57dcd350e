// Admin command processor.
module sm_admin
  import sm_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  sm_ctrl_t regs_all_ctrl,
    output logic     admin_regs_idle,

    input  logic                           queue_admin_cmd_valid,
    input  sm_sqe_t                        queue_admin_cmd,
    output logic                           admin_queue_cmd_ready,
    output logic                           admin_queue_cqe_valid,
    output sm_cqe_req_t                    admin_queue_cqe,
    input  logic                           queue_admin_cqe_ready,
    output logic                           admin_queue_qop_valid,
    output sm_qop_t                        admin_queue_qop,
    input  logic                           queue_admin_qop_ready,
    input  logic                           queue_admin_qop_done_valid,
    input  logic         [   STATUS_W-1:0] queue_admin_qop_status,
    output sm_arb_cfg_t                    admin_queue_arb,
    output sm_coal_cfg_t                   admin_queue_coal,
    output logic         [NUM_VECTORS-1:0] admin_queue_coal_off,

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
    output logic admin_log_page_valid,
    output sm_log_page_req_t admin_log_page,
    input logic log_admin_page_ready,
    input logic log_admin_beat_valid,
    input logic [HOST_DATA_W-1:0] log_admin_beat,
    output logic admin_log_beat_ready,
    output logic admin_log_read_done_valid,  // page read with RAE clear
    output logic [7:0] admin_log_read_done_lid,
    input logic log_admin_error_event_valid,
    input logic [7:0] log_admin_error_event_info,
    input logic log_admin_smart_event_valid,
    input logic [7:0] log_admin_smart_event_info,
    input logic log_admin_note_event_valid
);

  localparam logic [15:0] LAST_QID = 16'(NUM_IO_QUEUES);
  localparam logic [15:0] MAX_QSIZE = 16'd1023;  // zero based
  localparam logic [63:0] ERROR_LOG_BYTES = 64'd1024;
  localparam logic [63:0] SMART_LOG_BYTES = 64'd512;
  localparam logic [63:0] NOTE_LOG_BYTES = 64'd2080;
  localparam logic [63:0] LOG_BYTES = 64'(TOTAL_CHUNKS) * 64'd32;

  typedef enum logic [3:0] {
    AD_IDLE,
    AD_DECODE,
    AD_QOP,
    AD_QOP_WAIT,
    AD_LOG_REQ,
    AD_XFER_REQ,
    AD_XFER_DATA,
    AD_XFER_WAIT,
    AD_ABORT,
    AD_ABORT_WAIT,
    AD_CQE
  } admin_state_e;

  typedef enum logic [2:0] {
    PG_CONTROLLER,
    PG_NAMESPACE,
    PG_NS_LIST,
    PG_GEOMETRY,
    PG_CHUNK_LOG,
    PG_LOG
  } page_e;

  typedef enum logic [2:0] {
    ACT_CQE,
    ACT_QOP,
    ACT_XFER,
    ACT_ABORT,
    ACT_PARK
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
  logic    [        15:0] qid;
  logic    [        15:0] qsize;
  logic    [        15:0] cqid;
  logic    [        15:0] vector;
  logic    [         7:0] cns;
  logic    [         7:0] lid;
  logic    [        31:0] log_dwords;
  logic    [        63:0] log_offset;
  logic    [        63:0] log_bytes;
  logic    [        15:0] abort_sqid;
  logic                   qid_bad;
  logic                   qsize_bad;
  logic                   vector_bad;
  logic    [STATUS_W-1:0] dec_status;
  logic    [        31:0] dec_dw0;
  action_e                dec_action;
  page_e                  dec_page;
  logic    [        12:0] dec_nbytes;
  logic    [         8:0] dec_beats;
  logic                   dec_feature;
  sm_qop_t                dec_qop;
  logic    [STATUS_W-1:0] feat_status;
  logic    [        31:0] feat_dw0;
  logic                   aer_full;
  logic    [         7:0] event_enable;

  assign qid        = cdw10_q[15:0];
  assign qsize      = cdw10_q[31:16];
  assign cqid       = cdw11_q[31:16];
  assign vector     = cdw11_q[31:16];
  assign cns        = cdw10_q[7:0];
  assign lid        = cdw10_q[7:0];
  assign log_dwords = {cdw11_q[15:0], cdw10_q[31:16]};
  assign log_offset = {cdw13_q, cdw12_q};
  assign abort_sqid = cdw10_q[15:0];
  assign qid_bad    = (qid == '0) || (qid > LAST_QID);
  assign qsize_bad  = (qsize == '0) || (qsize > MAX_QSIZE);
  assign vector_bad = (vector >= 16'(NUM_VECTORS));

  always_comb begin
    case (lid)
      LID_ERROR: log_bytes = ERROR_LOG_BYTES;
      LID_SMART: log_bytes = SMART_LOG_BYTES;
      default:   log_bytes = NOTE_LOG_BYTES;
    endcase
  end

  always_comb begin
    dec_status         = ST_SUCCESS;
    dec_dw0            = '0;
    dec_action         = ACT_CQE;
    dec_page           = PG_GEOMETRY;
    dec_nbytes         = 13'd4096;
    dec_beats          = 9'd256;
    dec_feature        = 1'b0;
    dec_qop            = '0;

    // Fields out of range reach sm_queue as values it rejects with the same
    // status, so its checks keep their order (IOSQES or IOCQES, queue ID,
    // size, vector, completion queue).
    dec_qop.qid        = qid_bad ? '0 : QID_W'(qid);
    dec_qop.base       = {prp1_q[63:12], 12'h000};
    dec_qop.size       = qsize_bad ? '0 : qsize[9:0];
    dec_qop.cqid       = ((cqid == '0) || (cqid > LAST_QID)) ? '0 : QID_W'(cqid);
    dec_qop.prio       = cdw11_q[2:1];
    dec_qop.ien        = cdw11_q[1];
    dec_qop.vector     = vector_bad ? '0 : VEC_W'(vector);
    dec_qop.vector_bad = vector_bad;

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
        dec_nbytes = {log_dwords[10:0], 2'b00} + 13'd4;
        dec_beats  = 9'(log_dwords[9:2]) + 9'd1;
        case (lid)
          LID_CHUNK_INFO: begin
            dec_page = PG_CHUNK_LOG;
            if ((log_dwords > 32'd1023) || (log_dwords[2:0] != 3'd7) || (log_offset[4:0] != '0)
                || (log_offset >= LOG_BYTES)) begin
              dec_status = ST_INVALID_FIELD;
            end
          end
          LID_ERROR, LID_SMART, LID_CHUNK_NOTE: begin
            dec_page = PG_LOG;
            if ((log_dwords > 32'd1023) || (log_offset[1:0] != '0) || (log_offset >= log_bytes)) begin
              dec_status = ST_INVALID_FIELD;
            end
          end
          default: dec_status = ST_INVALID_LOG_PAGE;
        endcase
      end
      OPC_ADM_SET_FEATURES, OPC_ADM_GET_FEATURES: begin
        dec_feature = (opcode_q == OPC_ADM_SET_FEATURES);
        dec_status  = feat_status;
        dec_dw0     = feat_dw0;
      end
      OPC_ADM_ABORT: begin
        // Only an I/O queue's command can be aborted, so the others complete
        // at once as not aborted.
        dec_dw0 = 32'h1;
        if ((abort_sqid != '0) && (abort_sqid <= LAST_QID)) begin
          dec_action = ACT_ABORT;
        end
      end
      OPC_ADM_AER: begin
        if (aer_full) begin
          dec_status = ST_AER_LIMIT;
        end else begin
          dec_action = ACT_PARK;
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
      dec_feature = 1'b0;
      dec_dw0     = '0;
    end
  end

  // COMMAND SEQUENCE
  logic    [STATUS_W-1:0] status_q;
  logic    [        31:0] dw0_q;
  page_e                  page_q;
  logic    [        12:0] nbytes_q;
  logic    [         8:0] beats_q;
  logic                   ns_listed_q;
  sm_qop_t                qop_q;
  logic                   data_done;
  logic                   abort_done;
  logic                   cqe_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      state_q <= AD_IDLE;
    end else begin
      live_q <= 1'b1;
      case (state_q)
        AD_IDLE:       if (accept) state_q <= AD_DECODE;
        AD_DECODE: begin
          case (dec_action)
            ACT_QOP:   state_q <= AD_QOP;
            ACT_XFER:  state_q <= (dec_page == PG_LOG) ? AD_LOG_REQ : AD_XFER_REQ;
            ACT_ABORT: state_q <= AD_ABORT;
            ACT_PARK:  state_q <= AD_IDLE;
            default:   state_q <= AD_CQE;
          endcase
        end
        AD_QOP:        if (queue_admin_qop_ready) state_q <= AD_QOP_WAIT;
        AD_QOP_WAIT:   if (queue_admin_qop_done_valid) state_q <= AD_CQE;
        AD_LOG_REQ:    if (log_admin_page_ready) state_q <= AD_XFER_REQ;
        AD_XFER_REQ:   if (dma_admin_req_ready) state_q <= AD_XFER_DATA;
        AD_XFER_DATA:  if (data_done) state_q <= AD_XFER_WAIT;
        AD_XFER_WAIT:  if (dma_admin_done_valid) state_q <= AD_CQE;
        AD_ABORT:      if (vector_admin_abort_ready) state_q <= abort_done ? AD_CQE : AD_ABORT_WAIT;
        AD_ABORT_WAIT: if (abort_done) state_q <= AD_CQE;
        default:       if (cqe_done) state_q <= AD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == AD_DECODE) begin
      status_q    <= dec_status;
      dw0_q       <= dec_dw0;
      page_q      <= dec_page;
      nbytes_q    <= dec_nbytes;
      beats_q     <= dec_beats;
      ns_listed_q <= (nsid_q == '0);
      qop_q       <= dec_qop;
    end else if (state_q == AD_QOP_WAIT && queue_admin_qop_done_valid) begin
      status_q <= queue_admin_qop_status;
    end else if (state_q == AD_XFER_WAIT && dma_admin_done_valid) begin
      status_q <= dma_admin_done_error ? ST_DATA_XFER_ERROR : ST_SUCCESS;
    end else if (abort_done) begin
      dw0_q <= {31'h0, !vector_admin_abort_found};
    end
  end

  // FEATURES
  sm_admin_feat u_feat (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (regs_all_ctrl.queues_clear),
      .is_set      (opcode_q == OPC_ADM_SET_FEATURES),
      .commit      ((state_q == AD_DECODE) && dec_feature),
      .cdw10       (cdw10_q),
      .cdw11       (cdw11_q),
      .status      (feat_status),
      .dw0         (feat_dw0),
      .arb         (admin_queue_arb),
      .coal        (admin_queue_coal),
      .coal_off    (admin_queue_coal_off),
      .event_enable(event_enable)
  );

  // QUEUE OPERATIONS
  assign admin_queue_qop_valid = (state_q == AD_QOP);
  assign admin_queue_qop = qop_q;

  // ABORT
  assign admin_vector_abort_valid = (state_q == AD_ABORT);
  assign admin_vector_abort = '{sqid: QID_W'(abort_sqid), cid: cdw10_q[31:16]};
  assign abort_done = vector_admin_abort_done_valid
                   && ((state_q == AD_ABORT_WAIT) || ((state_q == AD_ABORT) && vector_admin_abort_ready));

  // LOG PAGE STREAM
  // An offset that is not a multiple of 16 takes one beat more from the log
  // than is sent, for the realignment.
  logic [            7:0] log_lid_q;
  logic                   log_rae_q;
  logic [            1:0] log_shift_q;
  logic [            8:0] log_first_q;
  logic [            8:0] log_beats_q;
  logic                   read_done_q;
  logic                   log_in_valid;
  logic                   log_in_ready;
  logic [HOST_DATA_W-1:0] log_in_data;
  logic                   log_out_valid;
  logic                   log_out_ready;
  logic [HOST_DATA_W-1:0] log_out_data;

  always_ff @(posedge clk) begin
    if (state_q == AD_DECODE) begin
      log_lid_q   <= lid;
      log_rae_q   <= cdw10_q[15];
      log_shift_q <= log_offset[3:2];
      log_first_q <= log_offset[12:4];
      log_beats_q <= 9'(log_dwords[9:2]) + 9'd1 + 9'(log_offset[3:2] != '0);
    end
  end

  assign admin_log_page_valid = (state_q == AD_LOG_REQ);
  assign admin_log_page       = '{lid: log_lid_q, first_beat: log_first_q, beats: log_beats_q};

  // The beat ready must not follow the host side's ready in the same cycle.
  // Every stream is taken to its last beat, so the slice is empty when the
  // next page starts.
  sm_skid #(
      .WIDTH(HOST_DATA_W)
  ) u_log_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_admin_beat_valid),
      .in_ready (admin_log_beat_ready),
      .in_data  (log_admin_beat),
      .out_valid(log_in_valid),
      .out_ready(log_in_ready),
      .out_data (log_in_data)
  );

  sm_admin_align u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (state_q == AD_DECODE),
      .shift    (log_shift_q),
      .in_valid (log_in_valid),
      .in_ready (log_in_ready),
      .in_data  (log_in_data),
      .out_valid(log_out_valid),
      .out_ready(log_out_ready),
      .out_data (log_out_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= (state_q == AD_XFER_WAIT) && dma_admin_done_valid && !dma_admin_done_error
                  && (page_q == PG_LOG) && !log_rae_q;
    end
  end

  assign admin_log_read_done_valid = read_done_q;
  assign admin_log_read_done_lid   = log_lid_q;

  // PAGE TRANSFER
  assign admin_dma_req_valid       = (state_q == AD_XFER_REQ);
  assign admin_dma_req             = '{prp1: prp1_q, prp2: prp2_q, nbytes: nbytes_q};

  logic [            8:0] beat_q;
  logic [HOST_DATA_W-1:0] constant_beat;
  logic                   out_valid_q;
  logic [HOST_DATA_W-1:0] out_data_q;
  logic                   out_last_q;
  logic                   out_load;
  logic                   beat_ready;
  logic [HOST_DATA_W-1:0] beat_data;

  assign data_done = out_valid_q && out_last_q && dma_admin_data_ready;
  assign out_load  = (state_q == AD_XFER_DATA) && (beat_q != beats_q) && beat_ready
                  && (!out_valid_q || dma_admin_data_ready);
  assign log_out_ready = out_load && (page_q == PG_LOG);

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
      out_last_q <= (beat_q == beats_q - 1'b1);
    end
  end

  assign admin_dma_data_valid = out_valid_q;
  assign admin_dma_data       = out_data_q;
  assign admin_dma_data_last  = out_last_q;

  // CHUNK INFORMATION LOG
  logic                   chunk_beat_valid;
  logic [HOST_DATA_W-1:0] chunk_beat;

  sm_admin_chunk u_chunk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (state_q == AD_DECODE),
      .offset              (log_offset),
      .nbytes              (dec_nbytes),
      .active              ((state_q == AD_XFER_DATA) && (page_q == PG_CHUNK_LOG)),
      .beat_take           (out_load),
      .beat_high           (beat_q[0]),
      .beat_valid          (chunk_beat_valid),
      .beat_data           (chunk_beat),
      .admin_chunk_rd_valid(admin_chunk_rd_valid),
      .admin_chunk_rd_idx  (admin_chunk_rd_idx),
      .chunk_admin_rd_ready(chunk_admin_rd_ready),
      .chunk_admin_rd_valid(chunk_admin_rd_valid),
      .chunk_admin_rd      (chunk_admin_rd)
  );

  always_comb begin
    case (page_q)
      PG_CHUNK_LOG: begin
        beat_ready = chunk_beat_valid;
        beat_data  = chunk_beat;
      end
      PG_LOG: begin
        beat_ready = log_out_valid;
        beat_data  = log_out_data;
      end
      default: begin
        beat_ready = 1'b1;
        beat_data  = constant_beat;
      end
    endcase
  end

  // ASYNCHRONOUS EVENTS
  logic                aer_park;
  logic                aer_parked;
  logic                aer_cqe_valid;
  logic                aer_cqe_ready;
  logic [        15:0] aer_cqe_cid;
  logic [STATUS_W-1:0] aer_cqe_status;
  logic [        31:0] aer_cqe_dw0;

  assign aer_park = (state_q == AD_DECODE) && (dec_action == ACT_PARK);

  sm_admin_aer u_aer (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_all_ctrl    (regs_all_ctrl),
      .park_valid       (aer_park),
      .park_cid         (cid_q),
      .full             (aer_full),
      .parked           (aer_parked),
      .smart_enable     (event_enable),
      .error_event_valid(log_admin_error_event_valid),
      .error_event_info (log_admin_error_event_info),
      .smart_event_valid(log_admin_smart_event_valid),
      .smart_event_info (log_admin_smart_event_info),
      .note_event_valid (log_admin_note_event_valid),
      .read_done_valid  (read_done_q),
      .read_done_lid    (log_lid_q),
      .cqe_valid        (aer_cqe_valid),
      .cqe_cid          (aer_cqe_cid),
      .cqe_status       (aer_cqe_status),
      .cqe_dw0          (aer_cqe_dw0),
      .cqe_ready        (aer_cqe_ready)
  );

  // COMPLETION
  // The port stays with the side that offered first until its entry is taken,
  // so neither offer is withdrawn. The command sequence wins a tie.
  logic main_cqe_valid;
  logic cqe_aer_q;
  logic cqe_busy_q;
  logic cqe_aer;

  assign main_cqe_valid = (state_q == AD_CQE);
  assign cqe_aer        = cqe_busy_q ? cqe_aer_q : !main_cqe_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_busy_q <= 1'b0;
      cqe_aer_q  <= 1'b0;
    end else begin
      cqe_busy_q <= admin_queue_cqe_valid && !queue_admin_cqe_ready;
      cqe_aer_q  <= cqe_aer;
    end
  end

  assign admin_queue_cqe_valid = cqe_aer ? aer_cqe_valid : main_cqe_valid;
  assign aer_cqe_ready = cqe_aer && queue_admin_cqe_ready;
  assign cqe_done = !cqe_aer && queue_admin_cqe_ready;
  assign admin_queue_cqe = '{
          sqid: '0,
          cid: cqe_aer ? aer_cqe_cid : cid_q,
          status: cqe_aer ? aer_cqe_status : status_q,
          dw0: cqe_aer ? aer_cqe_dw0 : dw0_q,
          dw1: '0,
          has_tag: 1'b0,
          tag: '0
      };

  // Parked requests keep the unit busy only in a drain, where they must
  // complete before the queues go. One that is completing counts as busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_regs_idle <= 1'b0;
    end else begin
      admin_regs_idle <= (state_q == AD_IDLE) && !accept && !aer_cqe_valid
                      && !(aer_parked && regs_all_ctrl.cancel);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{queue_admin_cmd.sqid, queue_admin_cmd.sqe, regs_all_ctrl, cdw11_q[15:3],
                    cdw10_q[30:16], log_dwords[31:11], log_offset[63:13]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
