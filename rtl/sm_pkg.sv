// Build parameters, geometry and the messages exchanged between units.
`ifndef SM_NUM_CHANNELS
`define SM_NUM_CHANNELS 8
`endif
`ifndef SM_DIES_PER_CHANNEL
`define SM_DIES_PER_CHANNEL 4
`endif
`ifndef SM_NUM_IO_QUEUES
`define SM_NUM_IO_QUEUES 16
`endif
`ifndef SM_CHUNKS_PER_PU
`define SM_CHUNKS_PER_PU 1024
`endif

package sm_pkg;

  // BUILD
  localparam int NUM_CHANNELS = `SM_NUM_CHANNELS;  // 2 to 16
  localparam int DIES_PER_CHANNEL = `SM_DIES_PER_CHANNEL;  // 1, 2, 4 or 8
  localparam int NUM_IO_QUEUES = `SM_NUM_IO_QUEUES;  // 2 to 64
  localparam int NUM_QUEUES = NUM_IO_QUEUES + 1;  // admin queue is 0
  localparam int NUM_VECTORS = NUM_QUEUES;  // MSI-X table entries
  localparam int NUM_DECODERS = (NUM_CHANNELS + 3) / 4;
  localparam int NUM_ENCODERS = (NUM_CHANNELS + 7) / 8;

  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int LUN_W = (DIES_PER_CHANNEL > 1) ? $clog2(DIES_PER_CHANNEL) : 1;
  localparam int DIE_W = CH_W + LUN_W;  // die index is {channel, lun}
  localparam int NUM_DIE_IDS = NUM_CHANNELS << LUN_W;  // size of die-indexed tables
  localparam int QID_W = $clog2(NUM_QUEUES);
  localparam int VEC_W = $clog2(NUM_VECTORS);
  localparam int QUEUE_SLOTS = 1 << QID_W;  // entries a queue ID can address
  localparam int VECTOR_SLOTS = 1 << VEC_W;  // entries a vector number can address

  // MEDIA GEOMETRY
  localparam int CHUNKS_PER_PU = `SM_CHUNKS_PER_PU;  // 64 to 1,024, a power of two
  localparam int PLANES = 2;
  localparam int BLOCKS_PER_PLANE = CHUNKS_PER_PU / PLANES;
  localparam int WORDLINES_PER_BLK = 64;
  localparam int PAGES_PER_WL = 3;
  localparam int SECTORS_PER_PAGE = 4;
  localparam int SECTORS_PER_WL = PAGES_PER_WL * SECTORS_PER_PAGE;  // ws_min, 12
  localparam int SECTORS_PER_CHUNK = WORDLINES_PER_BLK * SECTORS_PER_WL;  // 768
  localparam int PAGES_PER_BLK = WORDLINES_PER_BLK * PAGES_PER_WL;  // 192
  localparam int CW_PER_SECTOR = 4;
  localparam int CW_DATA_BYTES = 1024;
  localparam int CW_PARITY_BYTES = 70;
  localparam int CW_BYTES = CW_DATA_BYTES + CW_PARITY_BYTES;  // 1,094
  localparam int CW_BEATS64 = (CW_BYTES + 7) / 8;  // 137
  localparam int SECTOR_BYTES = 4096;
  localparam int SECTOR_RAW_BYTES = CW_PER_SECTOR * CW_BYTES;  // 4,376
  localparam int PAGE_BYTES = 18432;
  localparam int PAGE_CW_BYTES = SECTORS_PER_PAGE * SECTOR_RAW_BYTES;  // 17,504
  localparam int MARK_COLUMN = PAGE_CW_BYTES;  // programmed mark, two bytes written 0x00
  localparam int PAGE_PROG_BYTES    = PAGE_CW_BYTES + 4;                        // bytes a page program transfers, marks included
  localparam int MARKER_COLUMN = PAGE_BYTES - 2;  // factory bad-block marker, 18,430, never written
  localparam int TOTAL_CHUNKS = NUM_CHANNELS * DIES_PER_CHANNEL * CHUNKS_PER_PU;
  localparam int PAD_MARK_COLUMN = MARK_COLUMN + 2;  // padding mark, 17,506
  localparam int RECORD_BLOCK = BLOCKS_PER_PLANE - 1;  // offline record, both planes
  localparam int RECORD_BITS = 1024;  // record bitmap, fixed by its page layout
  localparam int RECORD_UNITS = 128;  // retired unit mask of a record, fixed by its page layout

  localparam int CHUNK_W = $clog2(CHUNKS_PER_PU);  // 10
  localparam int SECTOR_W = $clog2(SECTORS_PER_CHUNK);  // 10
  localparam int WL_W = $clog2(WORDLINES_PER_BLK);  // 6
  localparam int PAGE_W = $clog2(PAGES_PER_BLK);  // 8
  localparam int BLOCK_W = $clog2(BLOCKS_PER_PLANE);  // 9
  localparam int COL_W = 16;
  localparam int ROW_W = 24;  // three address cycles
  localparam int CHUNK_IDX_W = DIE_W + CHUNK_W;  // {die, chunk}

  // LBA as the host packs it: {group, pu, chunk, sector}, upper bits zero
  localparam int LBA_W = CH_W + LUN_W + CHUNK_W + SECTOR_W;

  // COMMANDS AND RESOURCES
  localparam int NUM_TAGS = 128;
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int MAX_ENTRIES = 64;
  localparam int ENTRY_W = $clog2(MAX_ENTRIES);
  localparam int NUM_OPS = 1024;  // op table, also the op credits
  localparam int OP_W = $clog2(NUM_OPS);
  localparam int NUM_SLOTS = 8192;  // 4 KiB slots in 32 MiB
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int NUM_WINDOWS = 128;
  localparam int WIN_W = $clog2(NUM_WINDOWS);
  localparam int WINDOWS_PER_PU = 4;
  localparam int RING_ENTRIES = 48;
  localparam int UNIT_W = 10;  // completion units, 4 per entry, 8 per copy entry
  localparam int RETRY_W = 4;  // read offset level 0 to 8
  localparam int MEDIA_OPS = 64;  // op ids kept for record and padding ops

  // HOST PORTS
  localparam int HOST_ADDR_W = 64;
  localparam int HOST_DATA_W = 128;
  localparam int HOST_ID_W = 6;
  localparam int DRAM_ADDR_W = 32;
  localparam int DRAM_DATA_W = 128;
  localparam int DRAM_ID_W = 5;
  localparam int REG_ADDR_W = 16;
  localparam int NAND_DQ_W = 16;

  // REGISTER MAP
  localparam logic [REG_ADDR_W-1:0] REG_CAP = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_VS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_INTMS = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_INTMC = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_CC = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_CSTS = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_AQA = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_ASQ = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_DOORBELL = 16'h1000;  // SQ y tail at 0x1000 + 8y, CQ y head at 0x1004 + 8y
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_TBL = 16'h2000;  // 16 bytes a vector
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_PBA = 16'h3000;
  localparam logic [REG_ADDR_W-1:0] REG_VENDOR = 16'h4000;

  // NVMe STATUS (status code type in [10:8], status code in [7:0])
  localparam int STATUS_W = 11;
  localparam logic [STATUS_W-1:0] ST_SUCCESS = 11'h000;
  localparam logic [STATUS_W-1:0] ST_INVALID_OPCODE = 11'h001;
  localparam logic [STATUS_W-1:0] ST_INVALID_FIELD = 11'h002;
  localparam logic [STATUS_W-1:0] ST_DATA_XFER_ERROR = 11'h004;
  localparam logic [STATUS_W-1:0] ST_INTERNAL_ERROR = 11'h006;
  localparam logic [STATUS_W-1:0] ST_ABORT_REQUESTED = 11'h007;
  localparam logic [STATUS_W-1:0] ST_ABORT_SQ_DELETED = 11'h008;
  localparam logic [STATUS_W-1:0] ST_INVALID_NS = 11'h00B;
  localparam logic [STATUS_W-1:0] ST_LBA_OUT_OF_RANGE = 11'h080;
  localparam logic [STATUS_W-1:0] ST_CQ_INVALID = 11'h100;
  localparam logic [STATUS_W-1:0] ST_QID_INVALID = 11'h101;
  localparam logic [STATUS_W-1:0] ST_QSIZE_INVALID = 11'h102;
  localparam logic [STATUS_W-1:0] ST_ABORT_LIMIT = 11'h103;
  localparam logic [STATUS_W-1:0] ST_AER_LIMIT = 11'h105;
  localparam logic [STATUS_W-1:0] ST_INVALID_LOG_PAGE = 11'h109;
  localparam logic [STATUS_W-1:0] ST_INVALID_VECTOR = 11'h108;
  localparam logic [STATUS_W-1:0] ST_FEATURE_NOT_SAVE = 11'h10D;
  localparam logic [STATUS_W-1:0] ST_INVALID_QDELETE = 11'h10C;
  localparam logic [STATUS_W-1:0] ST_WRITE_FAULT = 11'h280;
  localparam logic [STATUS_W-1:0] ST_UNRECOVERED_READ = 11'h281;
  // vendor media status (SCT 2, codes 0xC0 and up)
  localparam logic [STATUS_W-1:0] ST_OFFLINE_CHUNK = 11'h2C0;
  localparam logic [STATUS_W-1:0] ST_INVALID_RESET = 11'h2C1;
  localparam logic [STATUS_W-1:0] ST_WRITE_NEXT_UNIT    = 11'h2F0;  // write not at RP or not whole word lines
  localparam logic [STATUS_W-1:0] ST_TOO_MANY_OPEN = 11'h2F1;
  localparam logic [STATUS_W-1:0] ST_UNWRITTEN = 11'h2F2;  // read at or past WP, or reset pending
  localparam logic [STATUS_W-1:0] ST_COPY_SOURCE_FAILED = 11'h2F3;  // copy destination dropped for a failed source

  // OPCODES
  localparam logic [7:0] OPC_ADM_DELETE_SQ = 8'h00;
  localparam logic [7:0] OPC_ADM_CREATE_SQ = 8'h01;
  localparam logic [7:0] OPC_ADM_GET_LOG = 8'h02;
  localparam logic [7:0] OPC_ADM_DELETE_CQ = 8'h04;
  localparam logic [7:0] OPC_ADM_CREATE_CQ = 8'h05;
  localparam logic [7:0] OPC_ADM_IDENTIFY = 8'h06;
  localparam logic [7:0] OPC_ADM_ABORT = 8'h08;
  localparam logic [7:0] OPC_ADM_SET_FEATURES = 8'h09;
  localparam logic [7:0] OPC_ADM_GET_FEATURES = 8'h0A;
  localparam logic [7:0] OPC_ADM_AER = 8'h0C;
  localparam logic [7:0] OPC_ADM_GEOMETRY = 8'hE2;
  localparam logic [7:0] OPC_IO_CHUNK_RESET = 8'h90;
  localparam logic [7:0] OPC_IO_VEC_WRITE = 8'h91;
  localparam logic [7:0] OPC_IO_VEC_READ = 8'h92;
  localparam logic [7:0] OPC_IO_VEC_COPY = 8'h93;

  // ONFI COMMANDS
  localparam logic [7:0] NAND_READ_1 = 8'h00;
  localparam logic [7:0] NAND_READ_2 = 8'h30;
  localparam logic [7:0] NAND_CHG_COL_ENH_1 = 8'h06;
  localparam logic [7:0] NAND_CHG_COL_2 = 8'hE0;
  localparam logic [7:0] NAND_PROG_1 = 8'h80;
  localparam logic [7:0] NAND_CHG_WR_COL = 8'h85;
  localparam logic [7:0] NAND_PROG_PAGE_NEXT = 8'h1A;
  localparam logic [7:0] NAND_PROG_MP_NEXT = 8'h11;
  localparam logic [7:0] NAND_PROG_2 = 8'h10;
  localparam logic [7:0] NAND_ERASE_1 = 8'h60;
  localparam logic [7:0] NAND_ERASE_2 = 8'hD0;
  localparam logic [7:0] NAND_STATUS_ENH = 8'h78;
  localparam logic [7:0] NAND_SET_FEATURES = 8'hEF;
  localparam logic [7:0] NAND_FEAT_READ_OFS = 8'h89;

  // CONTROLLER CONTROL (sm_regs to every unit)
  typedef struct packed {
    logic enabled;         // CC.EN accepted; queues may exist
    logic fetch;           // SQ fetch allowed
    logic cancel;          // cancel work that has not started, complete it with the abort status
    logic drop_cqe;        // completions with no room may be dropped and counted
    logic scan_start;      // one-cycle pulse: rebuild the chunk table from the media
    logic pad_start;       // one-cycle pulse: pad every open chunk
    logic queues_clear;    // one-cycle pulse: delete every I/O queue, forget admin queue state
    logic unsafe_disable;  // one-cycle pulse: CC.EN cleared without a completed shutdown
  } sm_ctrl_t;

  typedef struct packed {
    logic [3:0]  iosqes;  // CC.IOSQES
    logic [3:0]  iocqes;  // CC.IOCQES
    logic [2:0]  ams;     // CC.AMS
    logic [3:0]  mps;     // CC.MPS
    logic [11:0] asqs;    // AQA.ASQS, zero based
    logic [11:0] acqs;    // AQA.ACQS, zero based
    logic [63:0] asq;
    logic [63:0] acq;
  } sm_admin_queue_cfg_t;

  typedef struct packed {
    logic [3:0] read_guard;  // reads before an eligible program or erase, 0 reads as 1
    logic [15:0] poll_delay_read;  // cycles from confirm to first status poll
    logic [15:0] poll_delay_prog;
    logic [15:0] poll_delay_erase;
    logic [15:0] poll_interval;  // cycles between later polls
    logic [23:0] timeout_read;  // busy limit in cycles
    logic [23:0] timeout_prog;
    logic [23:0] timeout_erase;
    logic [7:0] erased_zero_limit;  // raw zero bits at or below which a codeword reads erased
    logic [RETRY_W-1:0] retry_levels;  // offsets tried after the first read, 0 to 8
    logic [7:0][7:0] retry_offset;  // read-offset feature value per level
  } sm_vendor_cfg_t;

  // DOORBELLS
  typedef struct packed {
    logic             is_cq;
    logic [QID_W-1:0] qid;
    logic [15:0]      value;
  } sm_doorbell_t;

  // MSI-X
  typedef struct packed {
    logic [63:0] addr;
    logic [31:0] data;
  } sm_msi_t;

  // HOST MEMORY ACCESS (sm_dma clients)
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [8:0]             nbytes;  // 1 to 256, never across a 4 KiB page
    logic [15:0]            ctx;     // returned with the data
  } sm_host_rd_req_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;   // host byte a at bits [8*(a%16)+7 -: 8]
    logic                   last;
    logic                   error;  // SLVERR or DECERR on this request
    logic [15:0]            ctx;
  } sm_host_rd_rsp_t;

  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;    // CQE (16 bytes, 16-byte aligned) or MSI-X (4 bytes)
    logic [HOST_DATA_W-1:0] data;
    logic [4:0]             nbytes;  // 4 or 16
    logic                   is_msi;
  } sm_host_wr_req_t;

  // SUBMISSION AND COMPLETION
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [511:0]     sqe;   // SQE dword n at bits [32*n+31 -: 32]
  } sm_sqe_t;

  typedef struct packed {
    logic [QID_W-1:0]    sqid;
    logic [15:0]         cid;
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;      // I/O: bitmap [31:0]
    logic [31:0]         dw1;      // I/O: bitmap [63:32]
    logic                has_tag;  // I/O command: return tag when the CQE write is acknowledged
    logic [TAG_W-1:0]    tag;
  } sm_cqe_req_t;

  // queue create and delete (sm_admin to sm_queue)
  typedef enum logic [1:0] {
    QOP_CREATE_CQ,
    QOP_CREATE_SQ,
    QOP_DELETE_CQ,
    QOP_DELETE_SQ
  } sm_qop_e;

  typedef struct packed {
    sm_qop_e          op;
    logic [QID_W-1:0] qid;
    logic [63:0]      base;
    logic [9:0]       size;        // entries minus one
    logic [QID_W-1:0] cqid;        // create SQ: its CQ
    logic [1:0]       prio;        // create SQ: WRR class
    logic             ien;         // create CQ: interrupts enabled
    logic [VEC_W-1:0] vector;      // create CQ
    logic             vector_bad;  // create CQ: field not below NUM_VECTORS
  } sm_qop_t;

  typedef struct packed {
    logic [2:0] burst;          // Arbitration Burst, log2
    logic [7:0] weight_low;     // weights, zero based
    logic [7:0] weight_medium;
    logic [7:0] weight_high;
  } sm_arb_cfg_t;

  // COMMAND TAGS (sm_vector to sm_recover)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [QID_W-1:0]   sqid;
    logic [15:0]        cid;
    logic [7:0]         opcode;
    logic [ENTRY_W-1:0] last_entry;  // entries minus one
    logic               copy;        // a copy past intake checks, eight units an entry
  } sm_cmd_hdr_t;

  // PRP setup for a tag (sm_vector to sm_dma)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [63:0]        prp1;
    logic [63:0]        prp2;
    logic [ENTRY_W-1:0] last_entry;  // transfer is (last_entry + 1) sectors of 4 KiB
  } sm_prp_req_t;

  // CHUNK CHECK (sm_vector to sm_chunk and back, in order)
  typedef enum logic [2:0] {
    CHK_READ,
    CHK_WRITE,    // first entry of a write run
    CHK_RESET,
    CHK_COPY_DST
  } sm_check_kind_e;

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OPEN,
    CHUNK_CLOSED,
    CHUNK_OFFLINE
  } sm_chunk_state_e;

  typedef struct packed {
    sm_check_kind_e         kind;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [SECTOR_W-1:0]    sector;
    logic [6:0]             run_len;  // write run length in sectors, whole word lines
    logic [TAG_W-1:0]       tag;
    logic [ENTRY_W-1:0]     entry;
  } sm_check_req_t;

  typedef struct packed {
    logic [STATUS_W-1:0] status;     // ST_SUCCESS or the entry's error
    sm_chunk_state_e     state;
    logic [SECTOR_W:0]   wp;
    logic                win_valid;
    logic [WIN_W-1:0]    window;
    logic                win_new;    // window attached by this check
  } sm_check_rsp_t;

  // chunk table events (sm_recover to sm_chunk)
  typedef enum logic [2:0] {
    CEV_PROGRAM_PASS,  // WP to (wl + 1) * 12
    CEV_PROGRAM_FAIL,
    CEV_ERASE_START,
    CEV_ERASE_PASS,
    CEV_ERASE_FAIL,
    CEV_RP_RETURN,     // RP back to wl * 12 after a failed reservation
    CEV_SCAN_RESULT,
    CEV_RESET_CANCEL   // erase dropped before it started, clear reset_pending
  } sm_chunk_event_e;

  typedef enum logic [2:0] {
    SCAN_MARKER_SET,  // factory bad block
    SCAN_ERASED,      // programmed mark reads erased
    SCAN_PROGRAMMED,  // programmed mark set
    SCAN_GOOD,        // first codeword decoded
    SCAN_UNREADABLE   // first codeword neither decoded nor erased
  } sm_scan_result_e;

  typedef struct packed {
    sm_chunk_event_e        kind;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [WL_W-1:0]        wl;
    sm_scan_result_e        scan;
  } sm_chunk_event_t;

  // window attach and release (sm_chunk and sm_wbuf)
  typedef struct packed {
    logic [WIN_W-1:0]       window;
    logic [CHUNK_IDX_W-1:0] chunk;
  } sm_window_t;

  // BUFFER
  typedef struct packed {
    logic [WIN_W-1:0]       window;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [SECTOR_W-1:0]    sector;
  } sm_lookup_req_t;

  typedef struct packed {
    logic              hit;   // reference taken on slot
    logic [SLOT_W-1:0] slot;
  } sm_lookup_rsp_t;

  // word line reservation (sm_vector to sm_wbuf): one message a sector
  typedef struct packed {
    logic [OP_W-1:0]   op;
    logic [WIN_W-1:0]  window;
    logic [WL_W-1:0]   wl;
    logic [3:0]        index;   // sector within the word line, 0 to 11
    logic [SLOT_W-1:0] slot;
  } sm_reserve_t;

  // host data fill of a slot (sm_vector to sm_dma)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0]  slot;
  } sm_fill_req_t;

  // buffer read to the host (sm_vector to sm_dma)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0]  slot;
  } sm_bufrd_req_t;

  // DRAM write stream into a slot (sm_dma to sm_wbuf)
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [7:0] beat;  // 16-byte beat within the slot
    logic [DRAM_DATA_W-1:0] data;
    logic last;  // last beat of this slot's fill
    logic                   cancel;   // fill ends without data; drop the fill reference once earlier writes are acknowledged
  } sm_dram_wr_t;

  // DRAM read of a whole slot (sm_dma to sm_wbuf), returned as 256 beats in order
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [15:0]       ctx;
  } sm_dram_rd_req_t;

  // Why a reserved word line ends without being programmed. The cause
  // decides the status its entries report.
  typedef enum logic [1:0] {
    DROP_NONE,
    DROP_PROGRAM_FAIL,  // an earlier word line of the chunk failed on the die
    DROP_TRANSFER,      // host data of the word line did not arrive
    DROP_COPY_SOURCE    // a copy source of the word line failed
  } sm_drop_cause_e;

  // program data complete or failed for an op (sm_wbuf to sm_sched)
  typedef struct packed {
    logic [OP_W-1:0] op;
    logic            failed;
    logic            copy_source;  // failed because a copy source failed
  } sm_fill_done_t;

  // COPIES
  // destination slot of a copy entry read from NAND (sm_vector to sm_dma)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0]  slot;
  } sm_copy_dest_t;

  typedef enum logic [1:0] {
    SCOPY_COPY,         // source slot to destination slot
    SCOPY_DROP_SOURCE,  // destination failed its check: drop the source's reader reference
    SCOPY_CANCEL_DEST   // source failed its check: cancel the destination's fill
  } sm_slot_copy_e;

  // copy inside the buffer (sm_vector to sm_wbuf)
  typedef struct packed {
    sm_slot_copy_e     kind;
    logic [SLOT_W-1:0] source;
    logic [SLOT_W-1:0] dest;
  } sm_slot_copy_t;

  // NAND copy source that failed for good (sm_recover to sm_dma)
  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic [ENTRY_W-1:0]       entry;
    logic [CW_PER_SECTOR-1:0] good;   // codewords whose data was delivered
  } sm_copy_fail_t;

  // DIE OPERATIONS
  typedef enum logic [2:0] {
    OPK_READ,
    OPK_PROGRAM,
    OPK_ERASE,
    OPK_SCAN_MARKER,  // page 0: marker and programmed mark words
    OPK_SCAN_PAGE,    // programmed mark word of a page
    OPK_SCAN_DECODE,  // first codeword of a page, through the decoder
    OPK_SCAN_PAD      // padding mark word of a page
  } sm_op_kind_e;

  typedef enum logic [1:0] {
    DEST_HOST,
    DEST_COPY,
    DEST_SCAN,
    DEST_MEDIA  // record or padding program and record erase, no command
  } sm_dest_e;

  typedef struct packed {
    logic [OP_W-1:0]    id;
    sm_op_kind_e        kind;
    logic [DIE_W-1:0]   die;
    logic [CHUNK_W-1:0] chunk;      // block chunk/2 of plane chunk%2
    logic [PAGE_W-1:0]  page;       // read: page in block; program: first page of the word line
    logic [1:0]         sector;     // read: first sector in the page
    logic [2:0]         nsectors;   // read: 1 to 4
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;      // entry of the first sector
    sm_dest_e           dest;
    logic [RETRY_W-1:0] retry;      // read offset level, 0 for the first read
    logic               win_valid;
    logic [WIN_W-1:0]   window;     // erase: window to release at start
  } sm_op_t;

  // partner of a two-plane op (sched to chan): plane 1 of the offered op's block
  typedef struct packed {
    logic            valid;
    logic [OP_W-1:0] id;
  } sm_op_pair_t;

  // two-plane op whose final confirm went to its die (chan to sched), one cycle a pair
  typedef struct packed {
    logic             valid;
    logic             erase;  // else a program
    logic [LUN_W-1:0] lun;
  } sm_pair_start_t;

  typedef enum logic [1:0] {
    OPST_PASS,
    OPST_FAIL,
    OPST_TIMEOUT
  } sm_op_status_e;

  typedef struct packed {
    logic [OP_W-1:0]   id;
    sm_op_status_e     status;
    logic [PLANES-1:0] plane_fail;
    logic              marker_set;  // scan: factory marker found
    logic              programmed;  // scan: programmed mark found
  } sm_op_done_t;

  typedef struct packed {
    sm_op_t            op;
    sm_op_status_e     status;
    logic [PLANES-1:0] plane_fail;
    logic              marker_set;
    logic              programmed;
    sm_drop_cause_e    cause;       // dropped program: why, DROP_NONE otherwise
  } sm_op_end_t;

  // CODEWORDS
  typedef struct packed {
    sm_dest_e           dest;
    logic [OP_W-1:0]    op;
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [1:0]         cw;      // codeword within the sector
    logic               last;    // last codeword of the op
    logic [SLOT_W-1:0]  slot;    // copy destination
    logic [RETRY_W-1:0] retry;
    logic               erased;
  } sm_cw_meta_t;

  typedef struct packed {
    sm_cw_meta_t meta;
    logic        uncorrectable;
    logic [5:0]  corrected;
  } sm_cw_status_t;

  // where an encoder takes a codeword's data from
  typedef enum logic [1:0] {
    ENC_SRC_BUFFER,  // the op's slot in the write buffer
    ENC_SRC_ZERO,    // padding
    ENC_SRC_RECORD   // the offline record image
  } sm_enc_source_e;

  // encode request: codeword cw of sector index of the op's word line
  typedef struct packed {
    logic [OP_W-1:0] op;
    logic [3:0]      index;
    logic [1:0]      cw;
    sm_enc_source_e  source;
  } sm_enc_req_t;

  // COMPLETION UNITS (sm_dma to sm_recover)
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [ENTRY_W-1:0] entry;
    logic [2:0]         unit_count;  // 1 for a codeword, 4 for a whole sector
    logic               error;       // host transfer failed
  } sm_xfer_done_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [ENTRY_W-1:0] entry;
    logic [STATUS_W-1:0] status;
    logic failed;  // flags the entry; a copy source that is not read settles units only
    logic [3:0] unit_count;  // completion units settled, 4 an entry, 8 a whole copy entry
  } sm_entry_err_t;

  // buffer events (sm_recover to sm_wbuf)
  typedef enum logic [1:0] {
    WEV_PROGRAM_PASS,   // move the op's slots into the ring, update safety
    WEV_PROGRAM_FAIL,   // the op's word line and later reserved ones fail
    WEV_ERASE_START,    // release the window
    WEV_RESERVE_CANCEL  // a reserved word line that never started fails
  } sm_wbuf_event_e;

  typedef struct packed {
    sm_wbuf_event_e         kind;
    logic [OP_W-1:0]        op;
    logic [WIN_W-1:0]       window;
    logic [CHUNK_IDX_W-1:0] chunk;   // owner the window must still have
  } sm_wbuf_event_t;

  // chunk table row as the admin logs see it
  typedef struct packed {
    sm_chunk_state_e   state;
    logic [SECTOR_W:0] wp;
    logic [15:0]       wear;
    logic              reset_pending;
  } sm_chunk_info_t;

  // admin data to the host (sm_admin to sm_dma), 4 KiB at most
  typedef struct packed {
    logic [63:0] prp1;
    logic [63:0] prp2;
    logic [12:0] nbytes;
  } sm_admin_xfer_t;

  // LOG PAGES AND ASYNCHRONOUS EVENTS
  localparam logic [7:0] LID_ERROR = 8'h01;
  localparam logic [7:0] LID_SMART = 8'h02;
  localparam logic [7:0] LID_CHUNK_INFO = 8'hCA;
  localparam logic [7:0] LID_CHUNK_NOTE = 8'hD0;
  localparam int ERROR_LOG_ENTRIES = 16;
  localparam int NOTE_DEPTH = 64;  // chunk notification ring
  localparam int NOTE_IDX_W = $clog2(NOTE_DEPTH);
  localparam int COAL_TICK_CYCLES = 57500;  // 100 us at 575 MHz

  // error information sources (sm_queue to sm_admin_log)
  typedef enum logic [0:0] {
    ERR_CQE_STATUS,  // a completion posted with a status other than success
    ERR_CQE_DROPPED  // a completion dropped at the drain limit
  } sm_cqe_error_kind_e;

  typedef struct packed {
    sm_cqe_error_kind_e  kind;
    logic [QID_W-1:0]    sqid;
    logic [15:0]         cid;
    logic [STATUS_W-1:0] status;
  } sm_cqe_error_t;

  typedef struct packed {
    logic         missing;   // queue does not exist (invalid doorbell register)
    sm_doorbell_t doorbell;  // otherwise the value was out of range
  } sm_db_error_t;

  // per-command statistics at completion (sm_recover to sm_admin_log)
  typedef enum logic [1:0] {
    IO_READ,
    IO_WRITE,
    IO_COPY,
    IO_OTHER
  } sm_io_kind_e;

  typedef struct packed {
    sm_io_kind_e      kind;
    logic [ENTRY_W:0] entries;      // 1 to 64
    logic             media_error;  // an entry ended with Write Fault or Unrecovered Read Error
  } sm_io_stat_t;

  // chunk notification ring entry (sm_chunk to sm_admin_log)
  typedef enum logic [2:0] {
    NOTE_EMPTY,
    NOTE_PROGRAM_FAIL,
    NOTE_ERASE_FAIL,
    NOTE_DIE_TIMEOUT,
    NOTE_REBUILD
  } sm_note_cause_e;

  typedef struct packed {
    logic [63:0]            seq;    // 0 for a slot never written
    logic [CHUNK_IDX_W-1:0] chunk;
    sm_chunk_state_e        state;
    sm_note_cause_e         cause;
  } sm_chunk_note_t;

  // log page stream (sm_admin to sm_admin_log)
  typedef struct packed {
    logic [7:0] lid;         // LID_ERROR, LID_SMART or LID_CHUNK_NOTE
    logic [8:0] first_beat;  // page offset in 16-byte beats
    logic [8:0] beats;       // beats wanted, 1 to 257
  } sm_log_page_req_t;

  // Abort (sm_admin to sm_vector)
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [15:0]      cid;
  } sm_abort_req_t;

  // interrupt coalescing (sm_admin to sm_queue)
  typedef struct packed {
    logic [7:0] time_100us;  // aggregation time
    logic [7:0] threshold;   // aggregation threshold, zero based
  } sm_coal_cfg_t;

endpackage
