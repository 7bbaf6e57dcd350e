// Doorbell checks: context read, range check and the update to apply.
module sm_queue_db
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DOORBELL EVENTS
    input  logic         regs_queue_db_valid,
    input  sm_doorbell_t regs_queue_db,
    output logic         queue_regs_db_ready,

    // QUEUE STATE
    input logic [QUEUE_SLOTS-1:0]      sq_valid,
    input logic [QUEUE_SLOTS-1:0]      cq_valid,
    input logic [QUEUE_SLOTS-1:0][9:0] sq_size,
    input logic [QUEUE_SLOTS-1:0][9:0] cq_size,
    input logic [QUEUE_SLOTS-1:0][9:0] cq_head,
    input logic [QUEUE_SLOTS-1:0][9:0] cq_tail,

    // UPDATE
    output logic             apply_sq,     // SQ tail moves to apply_value
    output logic             apply_cq,     // CQ head moves to apply_value
    output logic [QID_W-1:0] apply_index,
    output logic [      9:0] apply_value,
    output logic [      9:0] apply_delta,  // CQ entries the host consumed

    // ERROR EVENT
    output logic         queue_log_db_error_valid,
    output sm_db_error_t queue_log_db_error
);

  logic                     db_valid_q;
  sm_doorbell_t             db_q;
  logic                     db_in_range;
  logic         [QID_W-1:0] db_index;
  logic                     check_valid_q;
  sm_doorbell_t             check_db_q;
  logic         [QID_W-1:0] check_index_q;
  logic                     check_exists_q;
  logic         [      9:0] check_size_q;
  logic         [      9:0] check_head_q;
  logic         [      9:0] check_tail_q;
  logic         [     10:0] entries;
  logic         [      9:0] value;
  logic         [     10:0] delta;
  logic         [     10:0] occupied;
  logic                     value_ok;
  logic                     apply_valid_q;
  logic                     apply_error_q;
  logic                     apply_missing_q;
  sm_doorbell_t             apply_db_q;
  logic         [QID_W-1:0] apply_index_q;
  logic         [      9:0] apply_delta_q;

  // INTAKE
  // One doorbell is in the three stages at a time.
  assign queue_regs_db_ready = !db_valid_q && !check_valid_q && !apply_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid_q <= 1'b0;
    end else begin
      db_valid_q <= regs_queue_db_valid && queue_regs_db_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_queue_db_valid && queue_regs_db_ready) begin
      db_q <= regs_queue_db;
    end
  end

  // CONTEXT READ
  assign db_in_range = ({1'b0, db_q.qid} < (QID_W + 1)'(NUM_QUEUES));
  assign db_index = db_in_range ? db_q.qid : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= db_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (db_valid_q) begin
      check_db_q     <= db_q;
      check_index_q  <= db_index;
      check_exists_q <= db_in_range && (db_q.is_cq ? cq_valid[db_index] : sq_valid[db_index]);
      check_size_q   <= db_q.is_cq ? cq_size[db_index] : sq_size[db_index];
      check_head_q   <= cq_head[db_index];
      check_tail_q   <= cq_tail[db_index];
    end
  end

  // RANGE CHECK
  // The CQ head may only move over entries already posted.
  assign entries = {1'b0, check_size_q} + 1'b1;
  assign value = check_db_q.value[9:0];
  assign delta    = (value >= check_head_q) ? {1'b0, value - check_head_q}
                                            : entries - {1'b0, check_head_q - value};
  assign occupied = (check_tail_q >= check_head_q) ? {1'b0, check_tail_q - check_head_q}
                                                   : entries - {1'b0, check_head_q - check_tail_q};
  assign value_ok = check_exists_q && (check_db_q.value[15:10] == '0) && (value <= check_size_q)
                 && (!check_db_q.is_cq || (delta <= occupied));

  // APPLY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_q   <= 1'b0;
      apply_error_q   <= 1'b0;
      apply_missing_q <= 1'b0;
    end else begin
      apply_valid_q   <= check_valid_q;
      apply_error_q   <= check_valid_q && !value_ok;
      apply_missing_q <= check_valid_q && !check_exists_q;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      apply_db_q    <= check_db_q;
      apply_index_q <= check_index_q;
      apply_delta_q <= delta[9:0];
    end
  end

  assign apply_sq                 = apply_valid_q && !apply_error_q && !apply_db_q.is_cq;
  assign apply_cq                 = apply_valid_q && !apply_error_q && apply_db_q.is_cq;
  assign apply_index              = apply_index_q;
  assign apply_value              = apply_db_q.value[9:0];
  assign apply_delta              = apply_delta_q;

  assign queue_log_db_error_valid = apply_valid_q && apply_error_q;
  assign queue_log_db_error       = '{missing: apply_missing_q, doorbell: apply_db_q};

endmodule
