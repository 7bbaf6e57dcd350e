// Proof harness of the error count and the Error Count field of the error log.
module sm_admin_log_errors_formal
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
#(
    parameter bit FREE_START = 1'b0  // start from any state the helpers allow
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                           cqe_error_valid,
    input sm_cqe_error_t                  cqe_error,
    input logic                           db_error_valid,
    input sm_db_error_t                   db_error,
    input logic                           snap,
    input logic                           beat_valid,
    input logic          [LOG_BEAT_W-1:0] beat_idx
);

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = FREE_START || !first_q;

  // CONTRACT
  // The page stream takes the snapshot only when no beat is in flight. At
  // two errors a cycle the count would need centuries to reach 2^64, so it
  // is kept below.
  logic [63:0] errors_q;

  always_comb begin
    assume (!(snap && beat_valid));
    assume (errors_q < 64'hFFFF_FFFF_FFFF_FFF0);
  end

  // UNIT
  logic [HOST_DATA_W-1:0] beat_data;
  logic [           63:0] error_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   event_valid;
  logic [            7:0] event_info;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_admin_log_errors u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cqe_error_valid(cqe_error_valid),
      .cqe_error      (cqe_error),
      .db_error_valid (db_error_valid),
      .db_error       (db_error),
      .snap           (snap),
      .beat_valid     (beat_valid),
      .beat_idx       (beat_idx),
      .beat_data      (beat_data),
      .error_count    (error_count),
      .event_valid    (event_valid),
      .event_info     (event_info)
  );

  // SPECIFICATION COUNT
  // The count takes every error up to the last cycle, one or two a cycle.
  // The ring and the snapshot see an error one cycle later, and the count
  // output two cycles later.
  logic [ 1:0] errors_now;
  logic [ 1:0] errors_last_q;
  logic [ 1:0] errors_before_q;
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

  // EXPECTED BEATS
  // Entry e of the page is the error numbered snapshot minus e, and an
  // entry past the number of errors reads as zero.
  logic [ERROR_IDX_W-1:0] entry;
  logic [            1:0] quarter;
  logic                   entry_empty;

  assign entry       = beat_idx[2+:ERROR_IDX_W];
  assign quarter     = beat_idx[1:0];
  assign entry_empty = snap_count_q <= 64'(entry);

  logic        beat1_valid_q;
  logic        beat2_valid_q;
  logic        beat1_empty_q;
  logic        beat2_empty_q;
  logic [ 1:0] beat1_quarter_q;
  logic [ 1:0] beat2_quarter_q;
  logic [63:0] beat1_count_q;
  logic [63:0] beat2_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_valid_q <= 1'b0;
      beat2_valid_q <= 1'b0;
    end else begin
      beat1_valid_q <= beat_valid;
      beat2_valid_q <= beat1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    beat1_empty_q   <= entry_empty;
    beat1_quarter_q <= quarter;
    beat1_count_q   <= snap_count_q - 64'(entry);
    beat2_empty_q   <= beat1_empty_q;
    beat2_quarter_q <= beat1_quarter_q;
    beat2_count_q   <= beat1_count_q;
  end

  // HELPERS
  // The inner count holds one cycle more than the output. After a carry
  // out of the low half the low half is below the largest step.
  logic [63:0] count_inner;

  assign count_inner = {u_dut.u_count.high_q + 32'(u_dut.u_count.carry_q), u_dut.u_count.low_q};

  localparam int HELPERS = 9;
  localparam int PROPS = 3;

  logic [HELPERS-1:0] helpers;
  logic [  PROPS-1:0] props;

  assign helpers = {
    count_inner == in_ring,
    !u_dut.u_count.carry_q || (u_dut.u_count.low_q < 32'd2),
    u_dut.snap_low_q == snap_count_q[31:0],
    u_dut.snap_high_q == snap_count_q[63:32],
    u_dut.snap_high_less_q == snap_count_q[63:32] - 32'd1,
    u_dut.snap_small_q == (snap_count_q[63:32] == '0),
    !beat1_valid_q || (u_dut.stage1_empty_q == beat1_empty_q),
    !beat1_valid_q || (u_dut.stage1_quarter_q == beat1_quarter_q),
    !beat1_valid_q || ({u_dut.stage1_high, u_dut.stage1_low_q} == beat1_count_q)
  };

  // PROPERTIES
  assign props = {
    error_count == in_ring - 64'(errors_before_q),
    !beat2_valid_q || !(beat2_empty_q || (beat2_quarter_q >= 2'd2)) || (beat_data == '0),
    !beat2_valid_q || beat2_empty_q || (beat2_quarter_q != 2'd0) || (beat_data[63:0] == beat2_count_q)
  };

  always_comb begin
    if (rst_n) begin
      if (FREE_START && first_q) begin
        assume (&helpers);
        assume (&props);
      end else begin
        for (int k = 0; k < HELPERS; k++) begin
          assert (helpers[k]);
        end
        for (int k = 0; k < PROPS; k++) begin
          assert (props[k]);
        end
      end
    end
  end

  // COVERS
  // From a free start: a page across 2^32, with entry 0 at 2^32 + 1 and
  // entry 2 at 2^32 - 1, and a count output that passes 2^32.
  logic [63:0] error_count_q;

  always_ff @(posedge clk) begin
    error_count_q <= error_count;
  end

  always_comb begin
    if (rst_n && !first_q) begin
      cover (beat2_valid_q && !beat2_empty_q && (beat2_quarter_q == 2'd0)
             && (beat_data[63:0] == 64'h0000_0000_FFFF_FFFF) && (snap_count_q == 64'h0000_0001_0000_0001));
      cover ((error_count_q == 64'h0000_0000_FFFF_FFFF) && (error_count == 64'h0000_0001_0000_0001));
    end
  end

endmodule
