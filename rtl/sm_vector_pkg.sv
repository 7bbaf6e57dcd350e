// Types shared by the parts of sm_vector.
package sm_vector_pkg;

  import sm_pkg::*;

  localparam int FILL_DEPTH = 512;  // queued slot fills, also an admission resource
  localparam int FILL_CNT_W = $clog2(FILL_DEPTH + 1);
  localparam int LBA_WORD_W = LBA_W + 1;  // {out of range, LBA}
  localparam int LIST_ADDR_W = 1 + TAG_W + ENTRY_W;  // {destination list, tag, entry}
  localparam int QUAD_ENTRIES = 4;  // list entries in one RAM word
  localparam int QUAD_ADDR_W = LIST_ADDR_W - 2;
  localparam int RUN_ADDR_W = TAG_W + 1;  // {destination list, tag}
  localparam int CREDIT_RET_W = 3;  // credits given back in one cycle

  typedef enum logic [2:0] {
    CMD_READ,
    CMD_WRITE,
    CMD_RESET,
    CMD_FAIL,
    CMD_COPY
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
    logic                dest;      // copy destination, after its source
  } sm_vec_entry_t;

  // what fills a reserved slot
  typedef enum logic [1:0] {
    FILL_HOST,
    FILL_NAND,  // copy source read from NAND
    FILL_SLOT,  // copy source in the buffer
    FILL_NONE   // copy source failed its check
  } sm_fill_kind_e;

  typedef struct packed {
    sm_reserve_t        reserve;
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    sm_fill_kind_e      fill;
    logic [SLOT_W-1:0]  source;   // FILL_SLOT
  } reserve_fill_t;

  // Op credits a copy of last + 1 entries holds for its destination word
  // lines, floor((last + 1) / 12).
  function automatic logic [2:0] wl_credits(input logic [ENTRY_W-1:0] last);
    return 3'(last >= ENTRY_W'(11)) + 3'(last >= ENTRY_W'(23)) + 3'(last >= ENTRY_W'(35))
         + 3'(last >= ENTRY_W'(47)) + 3'(last >= ENTRY_W'(59));
  endfunction

endpackage
