// Types shared by the parts of sm_recover.
package sm_recover_pkg;

  import sm_pkg::*;

  localparam int DELTA_W = 7;  // signed unit change of one tag update
  localparam int MASK_W = SECTORS_PER_WL;
  localparam int CW_SLOTS = SECTORS_PER_PAGE * CW_PER_SECTOR;  // codewords of one read op
  localparam int CW_CNT_W = $clog2(CW_SLOTS + 1);

  typedef enum logic [2:0] {
    TAG_NONE,
    TAG_FIXED,     // units, mask and status as given
    TAG_ADD_BACK,  // delivered codewords come again on a retry
    TAG_OWED,      // a started read ended before its data came
    TAG_UNSETTLED  // a cut pass has delivered what it could
  } sm_tag_action_e;

  // one op event after its record update, on its way to the output queues
  typedef struct packed {
    logic [OP_W-1:0]             id;
    sm_op_t                      op;
    sm_tag_action_e              tag_action;
    logic [TAG_W-1:0]            tag;
    logic [ENTRY_W-1:0]          entry;
    logic signed [DELTA_W-1:0]   completed;
    logic [MASK_W-1:0]           mask;
    logic [STATUS_W-1:0]         status;
    logic [CW_SLOTS-1:0]         settled;      // covered codewords settled so far
    logic [CW_SLOTS-1:0]         open;         // covered codewords not settled
    logic [SECTORS_PER_PAGE-1:0] open_entry;   // by entry % 4
    logic                        chunk_valid;
    sm_chunk_event_t             chunk_ev;
    logic                        wbuf_valid;
    sm_wbuf_event_t              wbuf_ev;
    logic                        free;
    logic                        free_later;   // waits for sm_wbuf's notice
    logic                        retry;
    logic                        requeue;
    logic                        die_timeout;
    logic [SECTORS_PER_PAGE-1:0] copy_failed;  // by sector of the op
    logic [CW_SLOTS-1:0]         copy_good;    // by sector of the op
  } sm_op_outcome_t;

  // copy sources of one read op that failed for good
  typedef struct packed {
    logic [TAG_W-1:0]            tag;
    logic [ENTRY_W-1:0]          entry;   // first entry of the op
    logic [SECTORS_PER_PAGE-1:0] failed;
    logic [CW_SLOTS-1:0]         good;
  } sm_copy_op_fail_t;

endpackage
