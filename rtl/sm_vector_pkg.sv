// Types shared by the parts of sm_vector.
package sm_vector_pkg;

  import sm_pkg::*;

  localparam int FILL_DEPTH = 512;  // queued slot fills, also an admission resource
  localparam int FILL_CNT_W = $clog2(FILL_DEPTH + 1);
  localparam int LBA_WORD_W = LBA_W + 1;  // {out of range, LBA}
  localparam int PAIR_W = $clog2(NUM_TAGS * MAX_ENTRIES / 2);

  typedef enum logic [1:0] {
    CMD_READ,
    CMD_WRITE,
    CMD_RESET,
    CMD_FAIL
  } sm_cmd_kind_e;

  // one entry on its way from the walk to dispatch
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [ENTRY_W-1:0]  entry;
    logic                last;      // last entry of its command
    sm_cmd_kind_e        kind;
    logic                check;     // answered by the chunk table
    logic                follower;  // later entry of a write run
    logic [STATUS_W-1:0] status;    // outcome known before the check
    logic [DIE_W-1:0]    die;
    logic [CHUNK_W-1:0]  chunk;
    logic [WL_W-1:0]     wl;
    logic [1:0]          page;      // page within the word line
    logic [1:0]          slice;     // sector within the page
    logic                credit;    // holds an op credit
    logic                slot;      // holds a slot and fill room
  } sm_vec_entry_t;

endpackage
