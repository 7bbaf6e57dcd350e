// Types shared by the parts of the chunk table.
package sm_chunk_pkg;

  import sm_pkg::*;

  // GEOMETRY
  localparam int NUM_PU = NUM_CHANNELS * DIES_PER_CHANNEL;
  localparam int PU_W = (DIES_PER_CHANNEL == 1) ? CH_W : DIE_W;
  localparam int WP_W = SECTOR_W + 1;
  localparam int RUN_W = 7;

  localparam logic [WP_W-1:0] WP_FULL = WP_W'(SECTORS_PER_CHUNK);

  // ROW FORMAT
  // While the scan works on a chunk, the wear field holds the scan's own
  // progress. The scan writes the final row with wear 0 before the chunk is
  // ever checked.
  typedef struct packed {
    sm_chunk_state_e     state;
    logic [WP_W-1:0]     wp;
    logic [SECTOR_W-1:0] rp;             // reservation pointer while a window is attached
    logic [15:0]         wear;
    logic                win_valid;
    logic                win_kept;       // released, held for the pending erase
    logic [WIN_W-1:0]    window;
    logic                reset_pending;
    logic [WL_W:0]       pending;        // word lines reserved and not yet ended
    logic                draining;       // a word line was dropped, writes wait for pending to end
  } chunk_row_t;

  localparam int TABLE_ROW_W = $bits(chunk_row_t);

  typedef enum logic [1:0] {
    SCAN_PHASE_MARKER,
    SCAN_PHASE_SEARCH,
    SCAN_PHASE_DECODE,
    SCAN_PHASE_PAD
  } scan_phase_e;

  typedef struct packed {
    scan_phase_e     phase;
    logic [1:0]      pads;   // padding word lines found below the first erased one
    logic [WL_W-1:0] found;  // word lines known programmed, minus one
    logic [WL_W-1:0] step;   // one-hot probe distance
  } scan_scratch_t;

  typedef enum logic [3:0] {
    REQ_EVENT,
    REQ_RELEASE,
    REQ_ADMIN,
    REQ_CHECK,
    REQ_SCAN_START,
    REQ_PAD_WALK,  // close an open chunk and pad it
    REQ_PAD_END,  // a chunk's padding passed or failed
    REQ_OFFLINE,  // row of a die gone offline, from its walk
    REQ_DRAIN_END  // the die queues have dropped the chunk's failure mark
  } req_kind_e;

  typedef struct packed {
    req_kind_e              kind;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic                   scan_offline;  // scan start of a chunk set in the record
    logic                   scan_unknown;  // scan start on a retired unit
    logic                   pad_failed;
    sm_check_req_t          check;
    sm_chunk_event_t        cev;
    logic [WIN_W-1:0]       window;        // release
  } chunk_req_t;

  // Values worked out one stage ahead of the row update.
  typedef struct packed {
    logic                run_ok;   // whole word lines that end inside the chunk
    logic [2:0]          run_wls;  // run_len / 12
    logic [SECTOR_W-1:0] run_end;  // sector + run_len
    logic [WP_W-1:0]     wl_end;   // 12 * (wl + 1)
  } chunk_pre_t;

  // The run length and word line end of a request, worked out in S1.
  function automatic chunk_pre_t chunk_lookahead(input logic [SECTOR_W-1:0] sector,
                                                 input logic [RUN_W-1:0] run_len,
                                                 input logic [WL_W-1:0] wl);
    chunk_pre_t              pre;
    logic       [SECTOR_W:0] run_end;
    logic       [  WP_W-1:0] wl_start;
    run_end = (SECTOR_W + 1)'(sector) + (SECTOR_W + 1)'(run_len);
    wl_start = (WP_W'(wl) << 3) + (WP_W'(wl) << 2);
    pre.run_ok = ((run_len == RUN_W'(12)) || (run_len == RUN_W'(24)) || (run_len == RUN_W'(36))
               || (run_len == RUN_W'(48)) || (run_len == RUN_W'(60)))
              && (run_end <= (SECTOR_W + 1)'(SECTORS_PER_CHUNK));
    pre.run_end = run_end[SECTOR_W-1:0];
    case (run_len)
      RUN_W'(12): pre.run_wls = 3'd1;
      RUN_W'(24): pre.run_wls = 3'd2;
      RUN_W'(36): pre.run_wls = 3'd3;
      RUN_W'(48): pre.run_wls = 3'd4;
      default:    pre.run_wls = 3'd5;
    endcase
    pre.wl_end = wl_start + WP_W'(SECTORS_PER_WL);
    return pre;
  endfunction

  function automatic logic [PU_W-1:0] die_pu(input logic [DIE_W-1:0] die);
    if (DIES_PER_CHANNEL == 1) begin
      return PU_W'(die[DIE_W-1:LUN_W]);
    end else begin
      return PU_W'(die);
    end
  endfunction

endpackage
