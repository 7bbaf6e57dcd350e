// Bus sequences and per-die requests shared by the channel sequencer modules.
package sm_chan_pkg;

  import sm_pkg::*;

  // BUS GEOMETRY IN 16-BIT WORDS
  localparam int CW_WORDS = CW_BYTES / 2;  // 547
  localparam int SECTOR_WORDS = SECTOR_RAW_BYTES / 2;  // 2,188
  localparam int PAGE_DATA_WORDS = PAGE_CW_BYTES / 2;  // 8,752 codeword words of a page
  localparam int PROG_WORDS = PAGE_DATA_WORDS + 2;  // 8,754 with the programmed and padding marks
  localparam int RECORD_PROG_WORDS = CW_WORDS + 2;  // 549, first codeword and the marks
  localparam int WORD_CNT_W = $clog2(PROG_WORDS + 1);
  localparam int CW_BEAT_W = $clog2(CW_BEATS64);
  localparam int CW_WORD_W = $clog2(CW_WORDS);
  localparam int CW_CNT_W = 5;  // codewords of one transfer, 1 to 16
  localparam int BUF_DEPTH = 2 * CW_BEATS64;  // two codewords of 64-bit beats
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int FREE_W = $clog2(2 * CW_WORDS + 1);

  // STATUS BYTE
  localparam int STATUS_RDY = 6;
  localparam int STATUS_FAIL = 0;
  localparam int STATUS_P0_FAIL = 2;
  localparam int STATUS_P1_FAIL = 3;

  typedef enum logic [2:0] {
    SEQ_PAGE_READ,  // 00h, column and row, 30h
    SEQ_ERASE,      // 60h, row, D0h
    SEQ_POLL,       // 78h, row, one status read
    SEQ_XFER,       // 06h, column and row, E0h, data out
    SEQ_PROG,       // 80h, column and row, page data (85h inside a record page), 1Ah or 10h
    SEQ_SETF        // EFh, 89h, four parameter bytes
  } sm_seq_kind_e;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_CMD1,  // first command
    PH_ADDR,
    PH_CMD2,  // command after the address
    PH_DIN,   // data latch cycles
    PH_DOUT,  // read cycles
    PH_CMD3,  // command after the data
    PH_WCOL   // 85h, record page: write column to the marks
  } sm_seq_phase_e;

  typedef enum logic [1:0] {
    SINK_STATUS,
    SINK_MARKER,  // factory bad-block marker word
    SINK_MARK,    // programmed mark word
    SINK_CW       // codeword data to the read buffers
  } sm_sink_e;

  // what a die asks of the sequencer next
  typedef struct packed {
    logic         valid;
    sm_seq_kind_e kind;
    logic [1:0]   page;     // program: page within the word line
    logic         plane;    // pair: the plane 1 part
    logic         multi;    // pair: plane 0 part, ends in 11h or without D0h
    logic         second;   // scan marker: the programmed mark word
    logic [7:0]   feature;  // set features: read offset value
  } sm_die_req_t;

endpackage
