// Checks of the SMART / Health counters against counts kept from their inputs.
module sm_admin_log_smart_checker
  import sm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               stat_valid,
    input sm_io_stat_t        stat,
    input logic               io_busy,
    input logic               unsafe_disable,
    input logic               minute,
    input logic        [63:0] units_read,
    input logic        [63:0] units_written,
    input logic        [63:0] host_reads,
    input logic        [63:0] host_writes,
    input logic        [63:0] busy_minutes,
    input logic        [63:0] unsafe_shutdowns,
    input logic        [63:0] media_errors
);

  localparam logic [35:0] MINUTE_CYCLES = 36'd34_500_000_000;
  localparam int UNITS_W = 10;
  localparam logic [UNITS_W:0] DATA_UNIT = 11'd1000;
  localparam int STAT_HIST = 3;  // input to page value, less one
  localparam int BUSY_HIST = 5;

  // INPUT EVENTS
  logic               read_event;
  logic               write_event;
  logic               media_event;
  logic [UNITS_W-1:0] read_units;
  logic [UNITS_W-1:0] write_units;
  logic               minute_event;
  logic [       35:0] busy_next;
  logic [       35:0] busy_cycles_q;  // busy cycles of the current minute

  assign read_event   = stat_valid && (stat.kind == IO_READ);
  assign write_event  = stat_valid && (stat.kind == IO_WRITE);
  assign media_event  = stat_valid && stat.media_error;
  assign read_units   = read_event ? UNITS_W'(stat.entries) * UNITS_W'(8) : '0;
  assign write_units  = write_event ? UNITS_W'(stat.entries) * UNITS_W'(8) : '0;
  assign busy_next    = busy_cycles_q + 36'(io_busy);
  assign minute_event = busy_next == MINUTE_CYCLES;

  logic [STAT_HIST-1:0] read_hist_q;
  logic [STAT_HIST-1:0] write_hist_q;
  logic [STAT_HIST-1:0] unsafe_hist_q;
  logic [STAT_HIST-1:0] media_hist_q;
  logic [BUSY_HIST-1:0] minute_hist_q;
  logic [  UNITS_W-1:0] read_units_q;
  logic [  UNITS_W-1:0] write_units_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
      read_hist_q   <= '0;
      write_hist_q  <= '0;
      unsafe_hist_q <= '0;
      media_hist_q  <= '0;
      minute_hist_q <= '0;
      read_units_q  <= '0;
      write_units_q <= '0;
    end else begin
      busy_cycles_q <= minute_event ? '0 : busy_next;
      read_hist_q   <= {read_hist_q[STAT_HIST-2:0], read_event};
      write_hist_q  <= {write_hist_q[STAT_HIST-2:0], write_event};
      unsafe_hist_q <= {unsafe_hist_q[STAT_HIST-2:0], unsafe_disable};
      media_hist_q  <= {media_hist_q[STAT_HIST-2:0], media_event};
      minute_hist_q <= {minute_hist_q[BUSY_HIST-2:0], minute_event};
      read_units_q  <= read_units;
      write_units_q <= write_units;
    end
  end

  // COUNTS AS THE PAGE SHOWS THEM
  // A statistic reaches the page four cycles after its input and a busy
  // cycle six, so the counts below leave out the newest events.
  logic [63:0] host_reads_q;
  logic [63:0] host_writes_q;
  logic [63:0] unsafe_q;
  logic [63:0] media_q;
  logic [63:0] minutes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reads_q  <= '0;
      host_writes_q <= '0;
      unsafe_q      <= '0;
      media_q       <= '0;
      minutes_q     <= '0;
    end else begin
      host_reads_q  <= host_reads_q + 64'(read_hist_q[2]);
      host_writes_q <= host_writes_q + 64'(write_hist_q[2]);
      unsafe_q      <= unsafe_q + 64'(unsafe_hist_q[2]);
      media_q       <= media_q + 64'(media_hist_q[2]);
      minutes_q     <= minutes_q + 64'(minute_hist_q[4]);
    end
  end

  // Data units are the rounded-up thousands of 512-byte units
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
      read_total_q       <= add_units(read_total_q, read_units_q);
      write_total_q      <= add_units(write_total_q, write_units_q);
      read_total_hist_q  <= {read_total_hist_q[0], read_total_q};
      write_total_hist_q <= {write_total_hist_q[0], write_total_q};
    end
  end

  // PROPERTIES
  assert property (@(posedge clk) disable iff (!rst_n) minute == minute_hist_q[2])
  else $error("smart: busy minute not after exactly 34,500,000,000 busy cycles");

  assert property (@(posedge clk) disable iff (!rst_n) busy_minutes == minutes_q)
  else $error("smart: busy time %0d minutes, expected %0d", busy_minutes, minutes_q);

  assert property (@(posedge clk) disable iff (!rst_n) units_read == rounded_up(
      read_total_hist_q[1]
  ))
  else
    $error(
        "smart: data units read %0d, expected %0d", units_read, rounded_up(read_total_hist_q[1])
    );

  assert property (@(posedge clk) disable iff (!rst_n) units_written == rounded_up(
      write_total_hist_q[1]
  ))
  else
    $error(
        "smart: data units written %0d, expected %0d",
        units_written,
        rounded_up(
            write_total_hist_q[1]
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) host_reads == host_reads_q)
  else $error("smart: host reads %0d, expected %0d", host_reads, host_reads_q);

  assert property (@(posedge clk) disable iff (!rst_n) host_writes == host_writes_q)
  else $error("smart: host writes %0d, expected %0d", host_writes, host_writes_q);

  assert property (@(posedge clk) disable iff (!rst_n) unsafe_shutdowns == unsafe_q)
  else $error("smart: unsafe shutdowns %0d, expected %0d", unsafe_shutdowns, unsafe_q);

  assert property (@(posedge clk) disable iff (!rst_n) media_errors == media_q)
  else $error("smart: media errors %0d, expected %0d", media_errors, media_q);

endmodule

bind sm_admin_log_smart sm_admin_log_smart_checker u_smart_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .stat_valid      (stat_valid),
    .stat            (stat),
    .io_busy         (io_busy),
    .unsafe_disable  (unsafe_disable),
    .minute          (minute_q),
    .units_read      (counter_value[0]),
    .units_written   (counter_value[1]),
    .host_reads      (counter_value[2]),
    .host_writes     (counter_value[3]),
    .busy_minutes    (counter_value[4]),
    .unsafe_shutdowns(counter_value[5]),
    .media_errors    (counter_value[6])
);
