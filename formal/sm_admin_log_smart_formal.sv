// Proof harness of the SMART / Health counters, busy minutes included.
module sm_admin_log_smart_formal
  import sm_pkg::*;
  import sm_admin_log_pkg::*;
#(
    parameter bit BUSY       = 1'b0,  // busy time rather than the other counters
    parameter bit FREE_START = 1'b0   // start from any state the helpers allow
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                         stat_valid,
    input sm_io_stat_t                  stat,
    input logic                         io_busy,
    input logic                         unsafe_disable,
    input logic                         die_offline,
    input logic        [          63:0] error_count,
    input logic                         beat_valid,
    input logic        [LOG_BEAT_W-1:0] beat_idx
);

  // A minute of busy time and the 512-byte units in a data unit
  localparam logic [35:0] MINUTE_CYCLES = 36'd34_500_000_000;
  localparam int UNITS_W = 10;
  localparam logic [UNITS_W:0] DATA_UNIT = 11'd1000;

  // Input to page value: four cycles for a statistic, six for busy time
  localparam int STAT_LAG = 4;
  localparam int BUSY_LAG = 6;

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = FREE_START || !first_q;

  // CONTRACT
  // A command has 1 to 64 entries, and a die once offline stays offline
  // until rst_n.
  logic offline_input_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_input_q <= 1'b0;
    end else begin
      offline_input_q <= die_offline;
    end
  end

  always_comb begin
    if (stat_valid) begin
      assume ((stat.entries != '0) && (stat.entries <= (ENTRY_W + 1)'(MAX_ENTRIES)));
    end
    if (rst_n && offline_input_q) begin
      assume (die_offline);
    end
  end

  // UNIT
  logic [HOST_DATA_W-1:0] beat_data;
  logic                   event_valid;
  logic [            7:0] event_info;

  sm_admin_log_smart u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stat_valid    (stat_valid),
      .stat          (stat),
      .io_busy       (io_busy),
      .unsafe_disable(unsafe_disable),
      .die_offline   (die_offline),
      .error_count   (error_count),
      .beat_valid    (beat_valid),
      .beat_idx      (beat_idx),
      .beat_data     (beat_data),
      .event_valid   (event_valid),
      .event_info    (event_info)
  );

  // SPECIFICATION COUNTS
  // Every count takes the events of the inputs up to the last cycle. The
  // history keeps the events of the last cycles, which the page does not
  // show yet.
  logic               read_event;
  logic               write_event;
  logic               media_event;
  logic [UNITS_W-1:0] read_units;
  logic [UNITS_W-1:0] write_units;
  logic               minute_event;
  logic [       35:0] busy_next;

  assign read_event  = stat_valid && (stat.kind == IO_READ);
  assign write_event = stat_valid && (stat.kind == IO_WRITE);
  assign media_event = stat_valid && stat.media_error;
  assign read_units  = read_event ? UNITS_W'(stat.entries) * UNITS_W'(8) : '0;
  assign write_units = write_event ? UNITS_W'(stat.entries) * UNITS_W'(8) : '0;

  logic [63:0] host_reads_q;
  logic [63:0] host_writes_q;
  logic [63:0] unsafe_q;
  logic [63:0] media_q;
  logic [35:0] busy_cycles_q;  // busy cycles since the last whole minute
  logic [63:0] minutes_q;

  assign busy_next    = busy_cycles_q + 36'(io_busy);
  assign minute_event = busy_next == MINUTE_CYCLES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reads_q  <= '0;
      host_writes_q <= '0;
      unsafe_q      <= '0;
      media_q       <= '0;
      busy_cycles_q <= '0;
      minutes_q     <= '0;
    end else begin
      host_reads_q  <= host_reads_q + 64'(read_event);
      host_writes_q <= host_writes_q + 64'(write_event);
      unsafe_q      <= unsafe_q + 64'(unsafe_disable);
      media_q       <= media_q + 64'(media_event);
      busy_cycles_q <= minute_event ? '0 : busy_next;
      minutes_q     <= minutes_q + 64'(minute_event);
    end
  end

  // EVENT HISTORY
  // Only busy time needs the whole depth.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUSY_LAG-1:0]              read_hist_q;
  logic [BUSY_LAG-1:0]              write_hist_q;
  logic [BUSY_LAG-1:0]              unsafe_hist_q;
  logic [BUSY_LAG-1:0]              media_hist_q;
  logic [BUSY_LAG-1:0]              minute_hist_q;
  logic [BUSY_LAG-1:0]              offline_hist_q;
  logic [BUSY_LAG-1:0]              busy_hist_q;
  logic [BUSY_LAG-1:0][UNITS_W-1:0] read_units_hist_q;
  logic [BUSY_LAG-1:0][UNITS_W-1:0] write_units_hist_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hist_q        <= '0;
      write_hist_q       <= '0;
      unsafe_hist_q      <= '0;
      media_hist_q       <= '0;
      minute_hist_q      <= '0;
      offline_hist_q     <= '0;
      busy_hist_q        <= '0;
      read_units_hist_q  <= '0;
      write_units_hist_q <= '0;
    end else begin
      read_hist_q        <= {read_hist_q[BUSY_LAG-2:0], read_event};
      write_hist_q       <= {write_hist_q[BUSY_LAG-2:0], write_event};
      unsafe_hist_q      <= {unsafe_hist_q[BUSY_LAG-2:0], unsafe_disable};
      media_hist_q       <= {media_hist_q[BUSY_LAG-2:0], media_event};
      minute_hist_q      <= {minute_hist_q[BUSY_LAG-2:0], minute_event};
      offline_hist_q     <= {offline_hist_q[BUSY_LAG-2:0], die_offline};
      busy_hist_q        <= {busy_hist_q[BUSY_LAG-2:0], io_busy};
      read_units_hist_q  <= {read_units_hist_q[BUSY_LAG-2:0], read_units};
      write_units_hist_q <= {write_units_hist_q[BUSY_LAG-2:0], write_units};
    end
  end

  // The counts as the page must show them now
  function automatic logic [63:0] lagged(input logic [63:0] count, input logic [BUSY_LAG-1:0] hist,
                                         input int lag);
    logic [63:0] value;
    value = count;
    for (int k = 0; k < lag - 1; k++) begin
      value = value - 64'(hist[k]);
    end
    return value;
  endfunction

  logic [63:0] shown_host_reads;
  logic [63:0] shown_host_writes;
  logic [63:0] shown_unsafe;
  logic [63:0] shown_media;
  logic [63:0] shown_minutes;
  logic        shown_offline;

  assign shown_host_reads  = lagged(host_reads_q, read_hist_q, STAT_LAG);
  assign shown_host_writes = lagged(host_writes_q, write_hist_q, STAT_LAG);
  assign shown_unsafe      = lagged(unsafe_q, unsafe_hist_q, STAT_LAG);
  assign shown_media       = lagged(media_q, media_hist_q, STAT_LAG);
  assign shown_minutes     = lagged(minutes_q, minute_hist_q, BUSY_LAG);
  assign shown_offline     = offline_hist_q[1];

  // Data units are the rounded-up thousands of 512-byte units. The totals
  // take the commands up to two cycles ago, as the credit does, and the
  // page shows the totals of two cycles before.
  typedef struct packed {
    logic [63:0]        thousands;
    logic [UNITS_W-1:0] rest;
  } units_total_t;

  function automatic units_total_t add_units(input units_total_t total,
                                             input logic [UNITS_W-1:0] amount);
    logic [UNITS_W:0] rest;
    rest = {1'b0, total.rest} + {1'b0, amount};
    if (rest >= DATA_UNIT) begin
      return '{thousands: total.thousands + 64'd1, rest: UNITS_W'(rest - DATA_UNIT)};
    end
    return '{thousands: total.thousands, rest: UNITS_W'(rest)};
  endfunction

  function automatic logic [63:0] rounded_up(input units_total_t total);
    return total.thousands + 64'(total.rest != '0);
  endfunction

  function automatic logic [UNITS_W-1:0] credit_of(input logic [UNITS_W-1:0] rest);
    return (rest == '0) ? '0 : UNITS_W'(DATA_UNIT - {1'b0, rest});
  endfunction

  units_total_t       read_total_q;
  units_total_t       write_total_q;
  units_total_t [1:0] read_total_hist_q;
  units_total_t [1:0] write_total_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_total_q       <= '0;
      write_total_q      <= '0;
      read_total_hist_q  <= '0;
      write_total_hist_q <= '0;
    end else begin
      read_total_q       <= add_units(read_total_q, read_units_hist_q[0]);
      write_total_q      <= add_units(write_total_q, write_units_hist_q[0]);
      read_total_hist_q  <= {read_total_hist_q[0], read_total_q};
      write_total_hist_q <= {write_total_hist_q[0], write_total_q};
    end
  end

  // PAGE VALUES
  // Expected beat of a page index, by the layout of the page
  function automatic logic [63:0] expected_beat(input logic [LOG_BEAT_W-1:0] idx);
    case (idx)
      LOG_BEAT_W'(0):  return 64'({shown_offline, 2'b00});
      LOG_BEAT_W'(2):  return rounded_up(read_total_hist_q[1]);
      LOG_BEAT_W'(3):  return rounded_up(write_total_hist_q[1]);
      LOG_BEAT_W'(4):  return shown_host_reads;
      LOG_BEAT_W'(5):  return shown_host_writes;
      LOG_BEAT_W'(6):  return shown_minutes;
      LOG_BEAT_W'(9):  return shown_unsafe;
      LOG_BEAT_W'(10): return shown_media;
      LOG_BEAT_W'(11): return error_count;
      default:         return '0;
    endcase
  endfunction

  logic        beat1_valid_q;
  logic        beat2_valid_q;
  logic [63:0] beat1_expected_q;
  logic [63:0] beat2_expected_q;
  logic        beat1_busy_q;
  logic        beat2_busy_q;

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
    beat1_expected_q <= expected_beat(beat_idx);
    beat2_expected_q <= beat1_expected_q;
    beat1_busy_q     <= beat_idx == LOG_BEAT_W'(6);
    beat2_busy_q     <= beat1_busy_q;
  end

  // HELPERS
  // The inner state of each counter holds one cycle more than its value,
  // and the data unit credit closes the gap to the next thousand. The busy
  // prescaler and the tick count hold the busy cycles of the current
  // minute, less the one still in the input stage.
  localparam int COUNTERS = 7;
  localparam logic [27:0] TICKS = 28'd134_765_625;

  logic [COUNTERS-1:0][63:0] count_inner;
  logic [COUNTERS-1:0]       count_low_small;
  logic [COUNTERS-1:0]       count_inc;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count
    assign count_inner[c] = {
      u_dut.g_counter[c].u_count.high_q + 32'(u_dut.g_counter[c].u_count.carry_q),
      u_dut.g_counter[c].u_count.low_q
    };
    assign count_low_small[c] = !u_dut.g_counter[c].u_count.carry_q
                                || (u_dut.g_counter[c].u_count.low_q == '0);
  end

  assign count_inc = u_dut.counter_inc_q;

  logic [36:0] busy_held;
  logic [36:0] busy_phase;

  assign busy_held  = 37'({28'd0, TICKS - 28'd1 - u_dut.minute_left_q} + 28'(u_dut.tick_q)) * 37'd256
                      + 37'(u_dut.prescale_q) + 37'(u_dut.busy_q);
  assign busy_phase = (busy_held >= 37'(MINUTE_CYCLES)) ? busy_held - 37'(MINUTE_CYCLES) : busy_held;

  localparam int STAT_HELPERS = 23;
  localparam int BUSY_HELPERS = 9;

  logic [STAT_HELPERS-1:0] stat_helpers;
  logic [BUSY_HELPERS-1:0] busy_helpers;

  assign stat_helpers = {
    count_low_small[0],
    count_low_small[1],
    count_low_small[2],
    count_low_small[3],
    count_low_small[5],
    count_low_small[6],
    read_total_q.rest < UNITS_W'(DATA_UNIT),
    write_total_q.rest < UNITS_W'(DATA_UNIT),
    u_dut.read_credit_q == credit_of(read_total_q.rest),
    u_dut.write_credit_q == credit_of(write_total_q.rest),
    count_inner[0] + 64'(count_inc[0]) == rounded_up(read_total_q),
    count_inner[1] + 64'(count_inc[1]) == rounded_up(write_total_q),
    count_inner[2] == host_reads_q - 64'(read_hist_q[0]) - 64'(read_hist_q[1]),
    count_inner[3] == host_writes_q - 64'(write_hist_q[0]) - 64'(write_hist_q[1]),
    count_inner[5] == unsafe_q - 64'(unsafe_hist_q[0]) - 64'(unsafe_hist_q[1]),
    count_inner[6] == media_q - 64'(media_hist_q[0]) - 64'(media_hist_q[1]),
    count_inc[2] == read_hist_q[1],
    count_inc[3] == write_hist_q[1],
    count_inc[5] == unsafe_hist_q[1],
    count_inc[6] == media_hist_q[1],
    u_dut.offline_q == offline_hist_q[0],
    u_dut.offline_seen_q == offline_hist_q[1],
    !beat1_valid_q || beat1_busy_q || (u_dut.stage1_value_q == beat1_expected_q)
  };

  assign busy_helpers = {
    count_low_small[4],
    count_inner[4] == minutes_q - 64'(minute_hist_q[0]) - 64'(minute_hist_q[1])
        - 64'(minute_hist_q[2]) - 64'(minute_hist_q[3]),
    count_inc[4] == minute_hist_q[3],
    u_dut.busy_q == busy_hist_q[0],
    u_dut.minute_left_q < TICKS,
    !u_dut.tick_q || (u_dut.prescale_q == '0),
    busy_cycles_q < MINUTE_CYCLES,
    37'(busy_cycles_q) == busy_phase,
    !beat1_valid_q || !beat1_busy_q || (u_dut.stage1_value_q == beat1_expected_q)
  };

  always_comb begin
    if (rst_n) begin
      if (FREE_START && first_q) begin
        assume (&stat_helpers);
        assume (&busy_helpers);
      end else if (BUSY) begin
        for (int k = 0; k < BUSY_HELPERS; k++) begin
          assert (busy_helpers[k]);
        end
      end else begin
        for (int k = 0; k < STAT_HELPERS; k++) begin
          assert (stat_helpers[k]);
        end
      end
    end
  end

  // PROPERTIES
  localparam int STAT_PROPS = 9;
  localparam int BUSY_PROPS = 3;

  logic [STAT_PROPS-1:0] stat_props;
  logic [BUSY_PROPS-1:0] busy_props;

  assign stat_props = {
    u_dut.counter_value[0] == rounded_up(read_total_hist_q[1]),
    u_dut.counter_value[1] == rounded_up(write_total_hist_q[1]),
    u_dut.counter_value[2] == shown_host_reads,
    u_dut.counter_value[3] == shown_host_writes,
    u_dut.counter_value[5] == shown_unsafe,
    u_dut.counter_value[6] == shown_media,
    event_valid == (offline_hist_q[1] && !offline_hist_q[2]),
    event_info == 8'h00,
    !beat2_valid_q || beat2_busy_q || (beat_data == {64'b0, beat2_expected_q})
  };

  assign busy_props = {
    u_dut.minute_q == minute_hist_q[2],
    u_dut.counter_value[4] == shown_minutes,
    !beat2_valid_q || !beat2_busy_q || (beat_data == {64'b0, beat2_expected_q})
  };

  always_comb begin
    if (rst_n) begin
      if (FREE_START && first_q) begin
        assume (&stat_props);
        assume (&busy_props);
      end else if (BUSY) begin
        for (int k = 0; k < BUSY_PROPS; k++) begin
          assert (busy_props[k]);
        end
      end else begin
        for (int k = 0; k < STAT_PROPS; k++) begin
          assert (stat_props[k]);
        end
      end
    end
  end

  // COVERS
  // From a free start: the busy minutes and the data units read pass 2^32
  // on the page, late enough that the busy cycle ending the minute and the
  // read that adds the units both come after the start.
  logic [63:0] minutes_shown_q;
  logic [63:0] units_shown_q;
  logic [ 3:0] steps_q = '0;

  always_ff @(posedge clk) begin
    minutes_shown_q <= u_dut.counter_value[4];
    units_shown_q   <= u_dut.counter_value[0];
    if (steps_q != '1) begin
      steps_q <= steps_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      cover ((steps_q >= 4'd7) && (minutes_shown_q == 64'h0000_0000_FFFF_FFFF)
             && (u_dut.counter_value[4] == 64'h0000_0001_0000_0000));
      cover ((steps_q >= 4'd5) && (units_shown_q == 64'h0000_0000_FFFF_FFFF)
             && (u_dut.counter_value[0] == 64'h0000_0001_0000_0000));
    end
  end

endmodule
