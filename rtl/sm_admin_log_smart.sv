// SMART / Health counters and the beats of their page.
module sm_admin_log_smart
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SOURCES
    input logic               stat_valid,
    input sm_io_stat_t        stat,
    input logic               io_busy,
    input logic               unsafe_disable,
    input logic               die_offline,
    input logic        [63:0] error_count,

    // PAGE
    input  logic                   beat_valid,
    input  logic [ LOG_BEAT_W-1:0] beat_idx,
    output logic [HOST_DATA_W-1:0] beat_data,   // two cycles after beat_valid

    // EVENTS
    output logic       event_valid,
    output logic [7:0] event_info
);

  localparam int UNITS_W = 10;
  localparam logic [UNITS_W-1:0] UNITS_PER_DATA_UNIT = 10'd1000;  // 512-byte units
  localparam int SECTOR_UNITS_SHIFT = 3;  // eight 512-byte units in a 4 KiB entry

  // A minute is 34,500,000,000 cycles, split as 256 cycles times 134,765,625.
  localparam int PRESCALE_W = 8;
  localparam int MINUTE_W = 28;
  localparam logic [MINUTE_W-1:0] TICKS_PER_MINUTE = MINUTE_W'(134_765_625);

  // INPUT STAGE
  logic        stat_valid_q;
  sm_io_stat_t stat_q;
  logic        busy_q;
  logic        unsafe_q;
  logic        offline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= 1'b0;
      busy_q       <= 1'b0;
      unsafe_q     <= 1'b0;
      offline_q    <= 1'b0;
    end else begin
      stat_valid_q <= stat_valid;
      busy_q       <= io_busy;
      unsafe_q     <= unsafe_disable;
      offline_q    <= die_offline;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_valid) begin
      stat_q <= stat;
    end
  end

  // DATA UNITS
  // Each counter holds the rounded-up thousands, and its credit is the
  // number of 512-byte units that still fit before the next thousand. A
  // command adds at most 512 units, so it passes at most one thousand, and
  // the new credit is below 1,000 in either case.
  logic               is_read;
  logic               is_write;
  logic [UNITS_W-1:0] entry_units;
  logic [UNITS_W-1:0] read_credit_q;
  logic [UNITS_W-1:0] write_credit_q;
  logic               read_over;
  logic               write_over;

  assign is_read     = stat_valid_q && (stat_q.kind == IO_READ);
  assign is_write    = stat_valid_q && (stat_q.kind == IO_WRITE);
  assign entry_units = UNITS_W'(stat_q.entries) << SECTOR_UNITS_SHIFT;
  assign read_over   = entry_units > read_credit_q;
  assign write_over  = entry_units > write_credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_credit_q  <= '0;
      write_credit_q <= '0;
    end else begin
      if (is_read) begin
        read_credit_q <= read_credit_q - entry_units + (read_over ? UNITS_PER_DATA_UNIT : '0);
      end
      if (is_write) begin
        write_credit_q <= write_credit_q - entry_units + (write_over ? UNITS_PER_DATA_UNIT : '0);
      end
    end
  end

  // BUSY TIME
  logic [PRESCALE_W-1:0] prescale_q;
  logic                  tick_q;
  logic [  MINUTE_W-1:0] minute_left_q;
  logic                  minute_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q    <= '0;
      tick_q        <= 1'b0;
      minute_left_q <= TICKS_PER_MINUTE - 1'b1;
      minute_q      <= 1'b0;
    end else begin
      if (busy_q) begin
        prescale_q <= prescale_q + 1'b1;
      end
      tick_q   <= busy_q && (prescale_q == '1);
      minute_q <= tick_q && (minute_left_q == '0);
      if (tick_q) begin
        minute_left_q <= (minute_left_q == '0) ? TICKS_PER_MINUTE - 1'b1 : minute_left_q - 1'b1;
      end
    end
  end

  // COUNTERS
  typedef enum int {
    CNT_UNITS_READ,
    CNT_UNITS_WRITTEN,
    CNT_HOST_READS,
    CNT_HOST_WRITES,
    CNT_BUSY_MINUTES,
    CNT_UNSAFE,
    CNT_MEDIA_ERRORS,
    NUM_COUNTERS
  } counter_e;

  logic [NUM_COUNTERS-1:0] counter_inc;
  logic [NUM_COUNTERS-1:0] counter_inc_q;
  logic [            63:0] counter_value [NUM_COUNTERS];

  assign counter_inc[CNT_UNITS_READ]    = is_read && read_over;
  assign counter_inc[CNT_UNITS_WRITTEN] = is_write && write_over;
  assign counter_inc[CNT_HOST_READS]    = is_read;
  assign counter_inc[CNT_HOST_WRITES]   = is_write;
  assign counter_inc[CNT_BUSY_MINUTES]  = minute_q;
  assign counter_inc[CNT_UNSAFE]        = unsafe_q;
  assign counter_inc[CNT_MEDIA_ERRORS]  = stat_valid_q && stat_q.media_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_inc_q <= '0;
    end else begin
      counter_inc_q <= counter_inc;
    end
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] raw_low;
    logic [31:0] raw_high;
    logic        raw_carry;
    /* verilator lint_on UNUSEDSIGNAL */

    sm_admin_log_count #(
        .INC_W(1)
    ) u_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc      (counter_inc_q[c]),
        .raw_low  (raw_low),
        .raw_high (raw_high),
        .raw_carry(raw_carry),
        .value    (counter_value[c])
    );
  end

  // EVENTS
  logic offline_seen_q;
  logic event_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_seen_q <= 1'b0;
      event_valid_q  <= 1'b0;
    end else begin
      offline_seen_q <= offline_q;
      event_valid_q  <= offline_q && !offline_seen_q;
    end
  end

  assign event_valid = event_valid_q;
  assign event_info  = SMART_INFO_RELIABILITY;

  // PAGE BEATS
  // Every 128-bit counter fills one beat, so a beat carries at most one
  // 64-bit value in its low half.
  logic [63:0] beat_value;

  always_comb begin
    case (beat_idx)
      LOG_BEAT_W'(0):  beat_value = 64'({offline_seen_q, 2'b00});
      LOG_BEAT_W'(2):  beat_value = counter_value[CNT_UNITS_READ];
      LOG_BEAT_W'(3):  beat_value = counter_value[CNT_UNITS_WRITTEN];
      LOG_BEAT_W'(4):  beat_value = counter_value[CNT_HOST_READS];
      LOG_BEAT_W'(5):  beat_value = counter_value[CNT_HOST_WRITES];
      LOG_BEAT_W'(6):  beat_value = counter_value[CNT_BUSY_MINUTES];
      LOG_BEAT_W'(9):  beat_value = counter_value[CNT_UNSAFE];
      LOG_BEAT_W'(10): beat_value = counter_value[CNT_MEDIA_ERRORS];
      LOG_BEAT_W'(11): beat_value = error_count;
      default:         beat_value = '0;
    endcase
  end

  logic        stage1_valid_q;
  logic [63:0] stage1_value_q;
  logic [63:0] stage2_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage1_value_q <= beat_value;
    end
    if (stage1_valid_q) begin
      stage2_value_q <= stage1_value_q;
    end
  end

  assign beat_data = {64'b0, stage2_value_q};

endmodule
