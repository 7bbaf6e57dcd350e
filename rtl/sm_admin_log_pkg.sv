// Types and sizes shared by the log page modules.
package sm_admin_log_pkg;
  import sm_pkg::*;

  // PAGE SIZES IN 16-BYTE BEATS
  localparam int LOG_BEAT_W = 10;  // first_beat + beats reaches 767
  localparam int ERROR_PAGE_BEATS = 64;  // 1,024 bytes
  localparam int SMART_PAGE_BEATS = 32;  // 512 bytes
  localparam int NOTE_PAGE_BEATS = 130;  // 2,080 bytes
  localparam int NOTE_HEADER_BEATS = 2;
  localparam int ERROR_IDX_W = $clog2(ERROR_LOG_ENTRIES);

  // beats in flight between the request and the output register
  localparam int LOG_BEAT_DEPTH = 4;

  localparam logic [15:0] NO_CID = 16'hFFFF;
  localparam logic [15:0] NO_PARAM_LOC = 16'hFFFF;
  localparam logic [7:0] ERR_INFO_DB_REG = 8'h00;  // invalid doorbell register
  localparam logic [7:0] ERR_INFO_DB_VAL = 8'h01;  // invalid doorbell write value
  localparam logic [7:0] ERR_INFO_DROP = 8'h03;  // persistent internal error
  localparam logic [7:0] SMART_INFO_RELIABILITY = 8'h00;

  // error information entry as the ring keeps it
  typedef struct packed {
    logic                doorbell;  // doorbell write: CID 0xFFFF, status 0, NSID 0
    logic [QID_W-1:0]    sqid;
    logic [15:0]         cid;
    logic [STATUS_W-1:0] status;
  } sm_error_entry_t;

endpackage
