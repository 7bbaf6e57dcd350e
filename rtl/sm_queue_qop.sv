// Create and delete of I/O queues: the NVMe checks and the delete sequence.
module sm_queue_qop
  import sm_pkg::*;
#(
    localparam int INFLIGHT_W = TAG_W + 1
) (
    input logic clk,
    input logic rst_n,

    // REQUEST FROM SM_ADMIN
    input  logic                   qop_valid,
    input  sm_qop_t                qop_in,
    output logic                   qop_ready,
    output logic                   done_valid,
    output logic    [STATUS_W-1:0] done_status,
    input  logic    [         3:0] iosqes,       // CC.IOSQES
    input  logic    [         3:0] iocqes,       // CC.IOCQES

    // QUEUE STATE
    input logic [NUM_QUEUES-1:0]                 sq_valid,
    input logic [NUM_QUEUES-1:0]                 cq_valid,
    input logic [NUM_QUEUES-1:0][     QID_W-1:0] sq_cqid,
    input logic [NUM_QUEUES-1:0][     QID_W-1:0] cq_sqs,
    input logic [NUM_QUEUES-1:0][INFLIGHT_W-1:0] sq_inflight,
    input logic                                  fetch_quiet,

    // CONTEXT UPDATES
    output sm_qop_t             qop,            // operation being applied
    output logic    [QID_W-1:0] qop_index,      // its queue, 0 when out of range
    output logic                create_sq,
    output logic                create_cq,
    output logic                remove_sq,
    output logic                remove_cq,
    output logic    [QID_W-1:0] remove_sq_cq,   // CQ of the SQ being removed
    output logic                mark_deleting,  // SQ stops fetching, its delete has begun
    output logic                hold,           // fetch held while an SQ delete quiesces

    // SQ DELETE ABORT (sm_vector)
    output logic             queue_vector_abort_sq_valid,
    output logic [QID_W-1:0] queue_vector_abort_sq,
    input  logic             vector_queue_abort_sq_done
);

  localparam int QID_SPAN = 1 << QID_W;
  // I/O queue IDs 1 to NUM_IO_QUEUES as a table, since in a build that uses
  // every ID a compare would be constant
  localparam logic [QID_SPAN-1:0] IO_IDS = ({QID_SPAN{1'b1}} >> (QID_SPAN - NUM_QUEUES)) & ~QID_SPAN'(1);
  localparam logic [3:0] SQE_SIZE_LOG2 = 4'd6;  // 64-byte SQEs
  localparam logic [3:0] CQE_SIZE_LOG2 = 4'd4;  // 16-byte CQEs

  typedef enum logic [2:0] {
    QOP_IDLE,
    QOP_CHECK,
    QOP_APPLY,
    QOP_QUIESCE,
    QOP_ABORT,
    QOP_DRAIN,
    QOP_DONE
  } qop_state_e;

  qop_state_e                                qop_state_q;
  sm_qop_t                                   qop_q;
  logic       [STATUS_W-1:0]                 qop_status_q;
  logic                                      qop_done_q;
  logic                                      qop_id_ok;
  logic       [QID_SPAN-1:0]                 sq_valid_span;
  logic       [QID_SPAN-1:0]                 cq_valid_span;
  logic       [QID_SPAN-1:0][     QID_W-1:0] sq_cqid_span;
  logic       [QID_SPAN-1:0][     QID_W-1:0] cq_sqs_span;
  logic       [QID_SPAN-1:0][INFLIGHT_W-1:0] sq_inflight_span;
  logic       [STATUS_W-1:0]                 qop_check;
  logic       [   QID_W-1:0]                 remove_sq_cq_q;
  logic                                      hold_q;
  logic                                      abort_valid_q;

  // CHECKS
  assign sq_valid_span = QID_SPAN'(sq_valid);
  assign cq_valid_span = QID_SPAN'(cq_valid);
  assign sq_cqid_span = (QID_SPAN * QID_W)'(sq_cqid);
  assign cq_sqs_span = (QID_SPAN * QID_W)'(cq_sqs);
  assign sq_inflight_span = (QID_SPAN * INFLIGHT_W)'(sq_inflight);
  assign qop_id_ok = IO_IDS[qop_q.qid];
  assign qop_index = qop_id_ok ? qop_q.qid : '0;

  always_comb begin
    qop_check = ST_SUCCESS;
    case (qop_q.op)
      QOP_CREATE_CQ: begin
        if (iocqes != CQE_SIZE_LOG2) begin
          qop_check = ST_INVALID_FIELD;
        end else if (!qop_id_ok || cq_valid_span[qop_q.qid]) begin
          qop_check = ST_QID_INVALID;
        end else if (qop_q.size == '0) begin
          qop_check = ST_QSIZE_INVALID;
        end else if (qop_q.vector_bad) begin
          qop_check = ST_INVALID_VECTOR;
        end
      end
      QOP_CREATE_SQ: begin
        if (iosqes != SQE_SIZE_LOG2) begin
          qop_check = ST_INVALID_FIELD;
        end else if (!qop_id_ok || sq_valid_span[qop_q.qid]) begin
          qop_check = ST_QID_INVALID;
        end else if (qop_q.size == '0) begin
          qop_check = ST_QSIZE_INVALID;
        end else if ((qop_q.cqid == '0) || !cq_valid_span[qop_q.cqid]) begin
          qop_check = ST_CQ_INVALID;
        end
      end
      QOP_DELETE_CQ: begin
        if (!qop_id_ok || !cq_valid_span[qop_q.qid]) begin
          qop_check = ST_QID_INVALID;
        end else if (cq_sqs_span[qop_index] != '0) begin
          qop_check = ST_INVALID_QDELETE;
        end
      end
      default: begin
        if (!qop_id_ok || !sq_valid_span[qop_q.qid]) begin
          qop_check = ST_QID_INVALID;
        end
      end
    endcase
  end

  // SEQUENCE
  // Deleting an SQ first holds every fetch until the SQEs already requested
  // have been handed on, so that sm_vector sees all of them before the abort.
  assign qop_ready = (qop_state_q == QOP_IDLE);
  assign done_valid = qop_done_q;
  assign done_status = qop_status_q;
  assign queue_vector_abort_sq_valid = abort_valid_q;
  assign queue_vector_abort_sq = qop_index;

  assign create_cq = (qop_state_q == QOP_APPLY) && (qop_q.op == QOP_CREATE_CQ);
  assign create_sq = (qop_state_q == QOP_APPLY) && (qop_q.op == QOP_CREATE_SQ);
  assign remove_cq = (qop_state_q == QOP_APPLY) && (qop_q.op == QOP_DELETE_CQ);
  assign remove_sq = (qop_state_q == QOP_DRAIN) && (sq_inflight_span[qop_index] == '0);
  assign mark_deleting = (qop_state_q == QOP_CHECK) && (qop_check == ST_SUCCESS) && (qop_q.op == QOP_DELETE_SQ);
  assign remove_sq_cq = remove_sq_cq_q;
  assign qop = qop_q;
  assign hold = hold_q;

  always_ff @(posedge clk) begin
    if (qop_valid && qop_ready) begin
      qop_q <= qop_in;
    end
    if (qop_state_q == QOP_CHECK) begin
      remove_sq_cq_q <= sq_cqid_span[qop_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_state_q   <= QOP_IDLE;
      qop_status_q  <= ST_SUCCESS;
      qop_done_q    <= 1'b0;
      hold_q        <= 1'b0;
      abort_valid_q <= 1'b0;
    end else begin
      qop_done_q    <= 1'b0;
      abort_valid_q <= 1'b0;
      case (qop_state_q)
        QOP_IDLE: begin
          if (qop_valid) begin
            qop_state_q <= QOP_CHECK;
          end
        end
        QOP_CHECK: begin
          qop_status_q <= qop_check;
          if (qop_check != ST_SUCCESS) begin
            qop_state_q <= QOP_DONE;
          end else if (qop_q.op == QOP_DELETE_SQ) begin
            qop_state_q <= QOP_QUIESCE;
            hold_q      <= 1'b1;
          end else begin
            qop_state_q <= QOP_APPLY;
          end
        end
        QOP_APPLY: begin
          qop_state_q <= QOP_DONE;
        end
        QOP_QUIESCE: begin
          if (fetch_quiet) begin
            abort_valid_q <= 1'b1;
            hold_q        <= 1'b0;
            qop_state_q   <= QOP_ABORT;
          end
        end
        QOP_ABORT: begin
          if (vector_queue_abort_sq_done) begin
            qop_state_q <= QOP_DRAIN;
          end
        end
        QOP_DRAIN: begin
          if (remove_sq) begin
            qop_state_q <= QOP_DONE;
          end
        end
        default: begin
          qop_done_q  <= 1'b1;
          qop_state_q <= QOP_IDLE;
        end
      endcase
    end
  end

endmodule
