// Types shared by the host DMA engines.
package sm_dma_pkg;

  import sm_pkg::*;

  // READ ENGINE
  localparam int NUM_READ_IDS = 32;
  localparam int READ_ID_W = $clog2(NUM_READ_IDS);
  localparam int BURST_BEATS = 16;  // 256 bytes
  localparam int NUM_RD_CLIENTS = 4;
  localparam int RD_QUEUE = 0;
  localparam int RD_VECTOR = 1;
  localparam int RD_PRP = 2;
  localparam int RD_FILL = 3;

  // HOST ADDRESS TRANSLATION
  // A tag's data offset plus its PRP1 page offset gives a virtual address
  // whose bits [18:12] index the tag's page table (0 to 64).
  localparam int VADDR_W = 19;
  localparam int VBEAT_W = VADDR_W - 4;
  localparam int PAGE_IDX_W = 7;
  localparam int PAGE_OFS_W = 12;
  localparam int PAGE_BASE_W = HOST_ADDR_W - PAGE_OFS_W;
  localparam int NUM_WALKS = 4;  // PRP lists walked at once
  localparam int WALK_W = $clog2(NUM_WALKS);

  // WRITE LANES
  localparam int NUM_LANES = 3 + NUM_DECODERS;
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int LANE_QUEUE = 0;
  localparam int LANE_ADMIN = 1;
  localparam int LANE_BUFRD = 2;
  localparam int LANE_BCH = 3;  // first decoder lane
  localparam int UNIT_BEATS_W = 9;  // up to 256 beats

  typedef struct packed {
    logic                   lookup;  // base[PAGE_IDX_W-1:0] is a page index of the tag's table
    logic [TAG_W-1:0]       tag;
    logic [PAGE_BASE_W-1:0] base;
    logic [7:0]             beat;    // first beat within the 4 KiB page
    logic [3:0]             len;     // beats minus one
  } sm_dma_burst_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [15:0]            strb;
    logic                   last;
  } sm_dma_wbeat_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0]  slot;
  } sm_dma_info_t;

  // transfer unit into a write lane
  typedef struct packed {
    logic                    skip;    // nothing to write, report the unit failed
    logic [TAG_W-1:0]        tag;
    logic [VADDR_W-1:0]      offset;  // data offset, or the page offset of the first byte
    logic [UNIT_BEATS_W-1:0] beats;
    sm_dma_info_t            info;
  } sm_dma_unit_t;

  // fill read context, returned with every beat
  typedef struct packed {
    logic [13:0] reserved;
    logic        marker;     // no data: the fill stopped early
    logic        fill_last;  // last read of the fill
  } sm_dma_fill_ctx_t;

  // decoded beat held in a decoder's input slice
  typedef struct packed {
    sm_cw_meta_t meta;
    logic        last;
    logic [63:0] data;
  } sm_dma_cw_beat_t;

  // BYTE LANES
  // byte i moves to lane (i + lanes) % 16
  function automatic logic [HOST_DATA_W-1:0] rotate_up(input logic [HOST_DATA_W-1:0] value,
                                                       input logic [3:0] lanes);
    logic [HOST_DATA_W-1:0] result;
    logic [            3:0] source;
    for (int i = 0; i < 16; i++) begin
      source         = 4'(i) - lanes;
      result[8*i+:8] = value[8*source+:8];
    end
    return result;
  endfunction

  // byte i moves to lane (i - lanes) % 16
  function automatic logic [HOST_DATA_W-1:0] rotate_down(input logic [HOST_DATA_W-1:0] value,
                                                         input logic [3:0] lanes);
    logic [HOST_DATA_W-1:0] result;
    logic [            3:0] source;
    for (int i = 0; i < 16; i++) begin
      source         = 4'(i) + lanes;
      result[8*i+:8] = value[8*source+:8];
    end
    return result;
  endfunction

  function automatic logic [HOST_DATA_W-1:0] expand_strobe(input logic [15:0] strobe);
    logic [HOST_DATA_W-1:0] mask;
    for (int i = 0; i < 16; i++) begin
      mask[8*i+:8] = {8{strobe[i]}};
    end
    return mask;
  endfunction

endpackage
