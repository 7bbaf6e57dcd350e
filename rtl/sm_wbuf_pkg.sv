// Micro-op types shared by the window pipeline and its sequencer.
package sm_wbuf_pkg;
  import sm_pkg::*;

  localparam int OPSLOT_ADDR_W = OP_W + 4;  // op and sector within its word line
  localparam int OPSLOT_LANES = 3;  // records to a RAM word
  localparam int OPSLOT_WORDS = NUM_OPS * SECTORS_PER_WL / OPSLOT_LANES;
  localparam int OPSLOT_WORD_W = OP_W + 2;
  localparam int RING_DEPTH = NUM_WINDOWS * RING_ENTRIES;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int WL_COUNT_W = WL_W + 1;  // 0 to 64 word lines
  localparam int RING_POS_W = $clog2(RING_ENTRIES);  // position within a window ring
  localparam int DROP_W = $clog2(RING_ENTRIES + 1);

  typedef enum logic [2:0] {
    UOP_LOOKUP,
    UOP_ATTACH,
    UOP_MOVE,
    UOP_PASS,
    UOP_ERASE,
    UOP_DROP_RING,
    UOP_DROP_OP,
    UOP_PEEK
  } uop_kind_e;

  typedef struct packed {
    uop_kind_e              kind;
    logic [WIN_W-1:0]       window;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [WL_W-1:0]        wl;
    logic [RING_POS_W-1:0]  ring_pos;   // lookup: sector mod 48
    logic [RING_ADDR_W-1:0] ring_addr;  // move and ring drop
  } uop_t;

endpackage
