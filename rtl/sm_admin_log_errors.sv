// Error information ring, error count and the beats of the error log page.
module sm_admin_log_errors
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ERROR SOURCES
    input logic          cqe_error_valid,
    input sm_cqe_error_t cqe_error,
    input logic          db_error_valid,
    input sm_db_error_t  db_error,

    // PAGE
    input  logic                   snap,        // take the page as it stands now
    input  logic                   beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats past the page end are zeroed by the page stream
    input  logic [ LOG_BEAT_W-1:0] beat_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [HOST_DATA_W-1:0] beat_data,   // two cycles after beat_valid

    // COUNT AND EVENTS
    output logic [63:0] error_count,
    output logic        event_valid,
    output logic [ 7:0] event_info
);

  // INPUT STAGE
  logic            cqe_valid_q;
  sm_cqe_error_t   cqe_q;
  logic            db_valid_q;
  sm_db_error_t    db_q;
  sm_error_entry_t cqe_entry;
  sm_error_entry_t db_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= 1'b0;
      db_valid_q  <= 1'b0;
    end else begin
      cqe_valid_q <= cqe_error_valid;
      db_valid_q  <= db_error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_error_valid) begin
      cqe_q <= cqe_error;
    end
    if (db_error_valid) begin
      db_q <= db_error;
    end
  end

  assign cqe_entry = '{doorbell: 1'b0, sqid: cqe_q.sqid, cid: cqe_q.cid, status: cqe_q.status};
  assign db_entry  = '{doorbell: 1'b1, sqid: db_q.doorbell.qid, cid: NO_CID, status: ST_SUCCESS};

  // RING
  // Entry 0 is the newest. Both sources can log in one cycle, so the ring
  // shifts by up to two and the completion error takes the older place.
  sm_error_entry_t ring_q[ERROR_LOG_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < ERROR_LOG_ENTRIES; k++) begin
        ring_q[k] <= '0;
      end
    end else if (cqe_valid_q && db_valid_q) begin
      ring_q[0] <= db_entry;
      ring_q[1] <= cqe_entry;
      for (int k = 2; k < ERROR_LOG_ENTRIES; k++) begin
        ring_q[k] <= ring_q[k-2];
      end
    end else if (cqe_valid_q || db_valid_q) begin
      ring_q[0] <= db_valid_q ? db_entry : cqe_entry;
      for (int k = 1; k < ERROR_LOG_ENTRIES; k++) begin
        ring_q[k] <= ring_q[k-1];
      end
    end
  end

  // ERROR COUNT
  logic [ 1:0] count_inc;
  logic [31:0] count_low;
  logic [31:0] count_high;
  logic        count_carry;

  assign count_inc = 2'(cqe_valid_q) + 2'(db_valid_q);

  sm_admin_log_count #(
      .INC_W(2)
  ) u_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .inc      (count_inc),
      .raw_low  (count_low),
      .raw_high (count_high),
      .raw_carry(count_carry),
      .value    (error_count)
  );

  // EVENTS
  logic       event_valid_q;
  logic [7:0] event_info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_info_q  <= '0;
    end else begin
      event_valid_q <= (cqe_valid_q && (cqe_q.kind == ERR_CQE_DROPPED)) || db_valid_q;
      if (cqe_valid_q && (cqe_q.kind == ERR_CQE_DROPPED)) begin
        event_info_q <= ERR_INFO_DROP;
      end else if (db_valid_q) begin
        event_info_q <= db_q.missing ? ERR_INFO_DB_REG : ERR_INFO_DB_VAL;
      end
    end
  end

  assign event_valid = event_valid_q;
  assign event_info  = event_info_q;

  // PAGE SNAPSHOT
  // The ring and the raw count are taken in the same cycle, so the counts
  // of the entries match the entries themselves.
  sm_error_entry_t        shadow_q                                [ERROR_LOG_ENTRIES];
  logic            [31:0] snap_low_q;
  logic            [31:0] snap_high_q;  // upper half of the count
  logic            [31:0] snap_high_less_q;  // the same less one
  logic                   snap_small_q;  // count below 2^32

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < ERROR_LOG_ENTRIES; k++) begin
        shadow_q[k] <= '0;
      end
      snap_low_q       <= '0;
      snap_high_q      <= '0;
      snap_high_less_q <= '1;
      snap_small_q     <= 1'b1;
    end else if (snap) begin
      shadow_q         <= ring_q;
      snap_low_q       <= count_low;
      snap_high_q      <= count_high + 32'(count_carry);
      snap_high_less_q <= count_high + 32'(count_carry) - 32'd1;
      snap_small_q     <= (count_high == '0) && !count_carry;
    end
  end

  // PAGE BEATS
  logic [ERROR_IDX_W-1:0] beat_entry;
  logic [            1:0] beat_quarter;
  logic [           32:0] beat_low_diff;

  assign beat_entry    = beat_idx[2+:ERROR_IDX_W];
  assign beat_quarter  = beat_idx[1:0];
  assign beat_low_diff = {1'b0, snap_low_q} - 33'(beat_entry);

  logic                   stage1_valid_q;
  sm_error_entry_t        stage1_entry_q;
  logic            [ 1:0] stage1_quarter_q;
  logic            [31:0] stage1_low_q;
  logic                   stage1_borrow_q;
  logic                   stage1_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage1_entry_q   <= shadow_q[beat_entry];
      stage1_quarter_q <= beat_quarter;
      stage1_low_q     <= beat_low_diff[31:0];
      stage1_borrow_q  <= beat_low_diff[32];
      stage1_empty_q   <= snap_small_q && (snap_low_q <= 32'(beat_entry));
    end
  end

  // Error Count of entry e is the snapshot count minus e.
  logic [           31:0] stage1_high;
  logic [HOST_DATA_W-1:0] stage1_data;

  assign stage1_high = stage1_borrow_q ? snap_high_less_q : snap_high_q;

  always_comb begin
    stage1_data = '0;
    if (!stage1_empty_q) begin
      case (stage1_quarter_q)
        2'd0: begin
          stage1_data[63:0]    = {stage1_high, stage1_low_q};
          stage1_data[79:64]   = 16'(stage1_entry_q.sqid);
          stage1_data[95:80]   = stage1_entry_q.cid;
          stage1_data[111:96]  = {4'b0, stage1_entry_q.status, 1'b0};
          stage1_data[127:112] = NO_PARAM_LOC;
        end
        2'd1: begin
          stage1_data[95:64] = 32'(!stage1_entry_q.doorbell && (stage1_entry_q.sqid != '0));
        end
        default: begin
          stage1_data = '0;
        end
      endcase
    end
  end

  logic [HOST_DATA_W-1:0] stage2_data_q;

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_data_q <= stage1_data;
    end
  end

  assign beat_data = stage2_data_q;

endmodule
