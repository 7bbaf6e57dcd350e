// Checks of the error count and of the Error Count field of the error log page.
module sm_admin_log_errors_checker
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cqe_error_valid,
    input logic                   db_error_valid,
    input logic                   snap,
    input logic                   beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats past the page end are zeroed by the page stream
    input logic [ LOG_BEAT_W-1:0] beat_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [HOST_DATA_W-1:0] beat_data,
    input logic [           63:0] error_count
);

  // ERRORS COUNTED
  // The ring and the snapshot see an error one cycle after its input, and
  // the count output two cycles after.
  logic [ 1:0] errors_now;
  logic [ 1:0] errors_last_q;
  logic [ 1:0] errors_before_q;
  logic [63:0] errors_q;
  logic [63:0] in_ring;
  logic [63:0] snap_count_q;

  assign errors_now = 2'(cqe_error_valid) + 2'(db_error_valid);
  assign in_ring    = errors_q - 64'(errors_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_q        <= '0;
      errors_last_q   <= '0;
      errors_before_q <= '0;
      snap_count_q    <= '0;
    end else begin
      errors_q        <= errors_q + 64'(errors_now);
      errors_last_q   <= errors_now;
      errors_before_q <= errors_last_q;
      if (snap) begin
        snap_count_q <= in_ring;
      end
    end
  end

  // PAGE BEATS
  // Entry e holds the error numbered snapshot minus e, and an entry past
  // the number of errors reads as zero.
  logic [ERROR_IDX_W-1:0] entry;
  logic [            1:0] beat1_valid_q;
  logic [            1:0] beat_empty_q;
  logic [            1:0] beat_first_q;  // quarter holding the Error Count
  logic [           63:0] beat_count_q                                     [2];

  assign entry = beat_idx[2+:ERROR_IDX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_valid_q <= '0;
    end else begin
      beat1_valid_q <= {beat1_valid_q[0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_empty_q    <= {beat_empty_q[0], (snap_count_q <= 64'(entry)) || (beat_idx[1:0] >= 2'd2)};
    beat_first_q    <= {beat_first_q[0], beat_idx[1:0] == 2'd0};
    beat_count_q[0] <= snap_count_q - 64'(entry);
    beat_count_q[1] <= beat_count_q[0];
  end

  // PROPERTIES
  assert property (@(posedge clk) disable iff (!rst_n) error_count == in_ring - 64'(errors_before_q))
  else $error("error log: count %0d, expected %0d", error_count, in_ring - 64'(errors_before_q));

  assert property (@(posedge clk) disable iff (!rst_n) !(snap && beat_valid))
  else $error("error log: snapshot taken with a beat in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beat1_valid_q[1] && beat_empty_q[1] |-> (beat_data == '0))
  else $error("error log: empty entry or reserved quarter not zero");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beat1_valid_q[1] && !beat_empty_q[1] && beat_first_q[1]
                   |-> (beat_data[63:0] == beat_count_q[1]))
  else $error("error log: Error Count %0d, expected %0d", beat_data[63:0], beat_count_q[1]);

endmodule

bind sm_admin_log_errors sm_admin_log_errors_checker u_errors_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cqe_error_valid(cqe_error_valid),
    .db_error_valid (db_error_valid),
    .snap           (snap),
    .beat_valid     (beat_valid),
    .beat_idx       (beat_idx),
    .beat_data      (beat_data),
    .error_count    (error_count)
);
