// Buffer windows: word-line rings, reservation records, lookups and safety releases.
module sm_wbuf_win
  import sm_pkg::*;
  import sm_wbuf_pkg::*;
#(
    localparam int DELTA_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic              init_valid,
    input logic [SLOT_W-1:0] init_index,
    input logic              hold,        // issue nothing new this cycle

    // SM_VECTOR
    input  logic           lookup_valid,
    input  sm_lookup_req_t lookup,
    output logic           lookup_ready,
    output logic           lookup_rsp_valid,
    output sm_lookup_rsp_t lookup_rsp,

    // reservation record write, one sector a cycle
    input logic                     record_valid,
    input logic [OPSLOT_ADDR_W-1:0] record_addr,
    input logic [         OP_W-1:0] record_op,
    input logic [         WL_W-1:0] record_wl,
    input logic [       SLOT_W-1:0] record_slot,

    // SM_CHUNK AND SM_RECOVER
    input  logic           attach_valid,
    input  sm_window_t     attach,
    output logic           attach_ready,
    input  logic           wbuf_event_valid,
    input  sm_wbuf_event_t wbuf_event,
    output logic           wbuf_event_ready,
    output logic           release_valid,
    output sm_window_t     release_window,
    input  logic           release_ready,

    // reference count updates, always taken
    output logic                      ref_valid,
    output logic        [ SLOT_W-1:0] ref_slot,
    output logic signed [DELTA_W-1:0] ref_delta,

    // slot of an op's sector for the encoder reads, answered one cycle later
    input  logic                     enc_slot_valid,
    input  logic [OPSLOT_ADDR_W-1:0] enc_slot_addr,
    output logic                     enc_slot_ready,
    output logic                     enc_slot_rsp_valid,
    output logic [       SLOT_W-1:0] enc_slot_rsp,

    // reservation records of an op read for the last time
    output logic            op_done_valid,
    output logic [OP_W-1:0] op_done,

    output logic busy,
    output logic pass_out_of_order,  // for the checker
    output logic pass_foreign        // for the checker
);

  localparam int WL_RECIP = 683;  // floor(s * 683 / 8192) = s / 12 for s < 2048
  localparam int WL_RECIP_SHIFT = 13;
  localparam int NUM_SOURCES = 3;

  typedef struct packed {
    logic                   valid;   // attached
    logic                   empty;   // no word line passed since the attach
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [WL_COUNT_W-1:0]  safe;    // word lines below are safe
    logic [WL_COUNT_W-1:0]  passed;  // word lines below have passed, WP / 12
  } win_state_t;

  typedef struct packed {
    logic [WIN_W-1:0]       window;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [SECTOR_W-1:0]    sector;
    logic [WL_W-1:0]        wl;
  } lookup_entry_t;


  // INPUT QUEUES
  lookup_entry_t                                lookup_in;
  lookup_entry_t                                lookup_head;
  sm_window_t                                   attach_head;
  sm_wbuf_event_t                               event_head;
  logic                                         lookup_pending;
  logic                                         attach_pending;
  logic                                         event_pending;
  logic           [SECTOR_W+WL_RECIP_SHIFT-1:0] lookup_product;

  logic                                         lookup_port_valid;
  sm_lookup_req_t                               lookup_port;
  logic                                         lookup_port_ready;

  // A lookup is registered at the port, and its word line is divided out a
  // cycle later, because the multiply would not fit behind the port's half
  // cycle and the hold delay of the input.
  sm_skid #(
      .WIDTH($bits(sm_lookup_req_t))
  ) u_lookup_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_valid),
      .in_ready (lookup_ready),
      .in_data  (lookup),
      .out_valid(lookup_port_valid),
      .out_ready(lookup_port_ready),
      .out_data (lookup_port)
  );

  assign lookup_product   = (SECTOR_W + WL_RECIP_SHIFT)'(lookup_port.sector) * (SECTOR_W + WL_RECIP_SHIFT)'(WL_RECIP);
  assign lookup_in.window = lookup_port.window;
  assign lookup_in.chunk = lookup_port.chunk;
  assign lookup_in.sector = lookup_port.sector;
  assign lookup_in.wl = WL_W'(lookup_product >> WL_RECIP_SHIFT);

  logic       lookup_pop;
  logic       attach_pop;
  logic       event_pop;

  // Queue depths and the arbiter's index are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] lookup_count;
  logic [1:0] attach_count;
  logic [1:0] event_count;
  logic [1:0] source_index;
  logic       source_any;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH($bits(lookup_entry_t)),
      .DEPTH(2)
  ) u_lookup_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_port_valid),
      .in_ready (lookup_port_ready),
      .in_data  (lookup_in),
      .out_valid(lookup_pending),
      .out_ready(lookup_pop),
      .out_data (lookup_head),
      .count    (lookup_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_window_t)),
      .DEPTH(2)
  ) u_attach_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (attach_valid),
      .in_ready (attach_ready),
      .in_data  (attach),
      .out_valid(attach_pending),
      .out_ready(attach_pop),
      .out_data (attach_head),
      .count    (attach_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_wbuf_event_t)),
      .DEPTH(2)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_event_valid),
      .in_ready (wbuf_event_ready),
      .in_data  (wbuf_event),
      .out_valid(event_pending),
      .out_ready(event_pop),
      .out_data (event_head),
      .count    (event_count)
  );

  // SEQUENCER OUTPUTS
  logic                     seq_idle;
  logic                     seq_uop_valid;
  uop_t                     seq_uop;
  logic [OPSLOT_ADDR_W-1:0] seq_opslot_addr;
  logic                     seq_result_valid;

  // ISSUE
  logic [  NUM_SOURCES-1:0] source_request;
  logic [  NUM_SOURCES-1:0] source_grant;
  logic                     source_advance;
  logic                     issue_valid;
  uop_t                     issue_uop;
  logic                     opslot_stall;  // a move or drop waits for the record RAM

  localparam int SRC_ATTACH = 0;
  localparam int SRC_EVENT = 1;
  localparam int SRC_LOOKUP = 2;

  // An attach may turn out to be a release request, which needs the
  // sequencer's drop steps, so it waits for an idle sequencer like an event.
  assign source_request[SRC_ATTACH] = attach_pending && seq_idle;
  assign source_request[SRC_EVENT] = event_pending && seq_idle;
  assign source_request[SRC_LOOKUP] = lookup_pending;

  // The sequencer goes first whenever it has a micro-op. Other sources fill
  // its wait cycles, which is safe because each step's window update is made
  // only after the ring writes it exposes.
  assign source_advance = !hold && !init_valid && !seq_uop_valid && (source_request != '0);

  sm_rr_arb #(
      .N(NUM_SOURCES)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (source_advance),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_any)
  );

  assign attach_pop = source_advance && source_grant[SRC_ATTACH];
  assign event_pop  = source_advance && source_grant[SRC_EVENT];
  assign lookup_pop = source_advance && source_grant[SRC_LOOKUP];

  logic [RING_POS_W-1:0] lookup_ring_pos;
  logic [      WL_W-3:0] lookup_ring_turn;  // word line / 4

  // sector mod 48, from the word line already divided by 12
  assign lookup_ring_turn = lookup_head.wl[WL_W-1:2];
  assign lookup_ring_pos  = RING_POS_W'(lookup_head.sector - {lookup_ring_turn, 5'b00000}
                                        - {lookup_ring_turn, 4'b0000});

  always_comb begin
    issue_uop   = '0;
    issue_valid = 1'b0;
    if (!hold && !init_valid && seq_uop_valid) begin
      issue_valid = !opslot_stall;
      issue_uop   = seq_uop;
    end else if (lookup_pop) begin
      issue_valid        = 1'b1;
      issue_uop.kind     = UOP_LOOKUP;
      issue_uop.window   = lookup_head.window;
      issue_uop.chunk    = lookup_head.chunk;
      issue_uop.wl       = lookup_head.wl;
      issue_uop.ring_pos = lookup_ring_pos;
    end else if (attach_pop) begin
      issue_valid      = 1'b1;
      issue_uop.kind   = UOP_ATTACH;
      issue_uop.window = attach_head.window;
      issue_uop.chunk  = attach_head.chunk;
    end else if (event_pop && (event_head.kind == WEV_PROGRAM_PASS)) begin
      issue_valid      = 1'b1;
      issue_uop.kind   = UOP_PEEK;
      issue_uop.window = event_head.window;
      issue_uop.chunk  = event_head.chunk;
    end
  end

  // RESERVATION RECORDS
  // The slot of sector i of op o sits at {o, i}, the word line at o. A move
  // or drop that meets a record write on the RAM port waits a cycle.
  logic              opslot_seq_valid;
  logic              opslot_seq_ready;
  logic [SLOT_W-1:0] opslot_rd_data;
  logic [  WL_W-1:0] header_rd_data;

  assign opslot_seq_valid = !hold && !init_valid && seq_uop_valid
                         && ((seq_uop.kind == UOP_MOVE) || (seq_uop.kind == UOP_DROP_OP));
  assign opslot_stall = opslot_seq_valid && !opslot_seq_ready;

  sm_wbuf_opslot u_opslot (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_valid(record_valid),
      .record_addr (record_addr),
      .record_slot (record_slot),
      .seq_valid   (opslot_seq_valid),
      .seq_addr    (seq_opslot_addr),
      .seq_ready   (opslot_seq_ready),
      .enc_valid   (enc_slot_valid),
      .enc_addr    (enc_slot_addr),
      .enc_ready   (enc_slot_ready),
      .seq_rd_data (opslot_rd_data),
      .enc_rd_data (enc_slot_rsp)
  );

  sm_ram_1r1w #(
      .DEPTH(NUM_OPS),
      .WIDTH(WL_W)
  ) u_header_ram (
      .clk    (clk),
      .rd_en  (event_pop),
      .rd_addr(event_head.op),
      .rd_data(header_rd_data),
      .wr_en  (record_valid),
      .wr_addr(record_op),
      .wr_data(record_wl)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_slot_rsp_valid <= 1'b0;
    end else begin
      enc_slot_rsp_valid <= enc_slot_valid && enc_slot_ready;
    end
  end

  // WINDOW STATE
  logic                   state_rd_en;
  win_state_t             state_rd_data;
  logic                   state_wr_en;
  logic       [WIN_W-1:0] state_wr_addr;
  win_state_t             state_wr_data;
  logic                   init_window;

  logic                   modify_valid_q;
  uop_t                   modify_q;
  logic                   modify_forward_q;
  win_state_t             written_state_q;
  win_state_t             state;
  logic                   modify_writes;

  assign init_window = init_valid && (init_index < SLOT_W'(NUM_WINDOWS));
  assign state_rd_en = issue_valid;

  sm_ram_1r1w #(
      .DEPTH(NUM_WINDOWS),
      .WIDTH($bits(win_state_t))
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(issue_uop.window),
      .rd_data(state_rd_data),
      .wr_en  (init_window || state_wr_en),
      .wr_addr(init_window ? WIN_W'(init_index) : state_wr_addr),
      .wr_data(init_window ? '0 : state_wr_data)
  );

  // STAGE 1: WINDOW READ-MODIFY-WRITE
  assign modify_writes = modify_valid_q && ((modify_q.kind == UOP_ATTACH) || (modify_q.kind == UOP_PASS)
                                            || (modify_q.kind == UOP_ERASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid_q   <= 1'b0;
      modify_forward_q <= 1'b0;
    end else begin
      modify_valid_q   <= issue_valid;
      modify_forward_q <= issue_valid && modify_writes && (issue_uop.window == modify_q.window);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      modify_q <= issue_uop;
    end
    if (state_wr_en) begin
      written_state_q <= state_wr_data;
    end
  end

  assign state = modify_forward_q ? written_state_q : state_rd_data;

  // word line pass and erase outcomes
  logic [WL_COUNT_W-1:0] pass_base;
  logic [WL_COUNT_W-1:0] pass_passed;
  logic [WL_COUNT_W-1:0] pass_safe;
  logic                  pass_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WL_COUNT_W-1:0] result_first;  // only its ring position is kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WL_COUNT_W-1:0] result_count;
  logic                  result_release;
  logic                  owned;  // the window is attached to the micro-op's chunk
  logic                  lookup_hit;

  assign pass_base   = state.empty ? WL_COUNT_W'(modify_q.wl) : state.safe;
  assign pass_passed = WL_COUNT_W'(modify_q.wl) + 1'b1;
  assign pass_full   = (pass_passed == WL_COUNT_W'(WORDLINES_PER_BLK));

  // A word line is safe once three later ones of its chunk have passed.
  always_comb begin
    if (pass_full) begin
      pass_safe = pass_passed;
    end else if (pass_passed > pass_base + WL_COUNT_W'(3)) begin
      pass_safe = pass_passed - WL_COUNT_W'(3);
    end else begin
      pass_safe = pass_base;
    end
  end

  // An attach of a window that is already attached to the same chunk is a
  // release request from sm_chunk. A window only returns to sm_chunk's pool
  // through a release, which clears it here, so a new attach always finds
  // the window free.
  assign owned = state.valid && (state.chunk == modify_q.chunk);

  always_comb begin
    state_wr_en    = 1'b0;
    state_wr_addr  = modify_q.window;
    state_wr_data  = state;
    result_first   = pass_base;
    result_count   = pass_safe - pass_base;
    result_release = pass_full;
    if (modify_valid_q) begin
      case (modify_q.kind)
        UOP_ATTACH: begin
          state_wr_en = 1'b1;
          if (owned) begin
            state_wr_data.valid = 1'b0;
            result_first        = state.safe;
            result_count        = state.empty ? '0 : state.passed - state.safe;
            result_release      = 1'b1;
          end else begin
            state_wr_data       = '0;
            state_wr_data.valid = 1'b1;
            state_wr_data.empty = 1'b1;
            state_wr_data.chunk = modify_q.chunk;
            result_count        = '0;
            result_release      = 1'b0;
          end
        end
        UOP_PASS: begin
          state_wr_en          = 1'b1;
          state_wr_data.valid  = !pass_full;
          state_wr_data.empty  = 1'b0;
          state_wr_data.safe   = pass_safe;
          state_wr_data.passed = pass_passed;
        end
        // An erase of a window that its chunk no longer holds (the chunk
        // filled before the erase started) does nothing, so the window is
        // never released twice.
        UOP_ERASE: begin
          state_wr_en         = owned;
          state_wr_data.valid = 1'b0;
          result_first        = state.safe;
          result_count        = (owned && !state.empty) ? state.passed - state.safe : '0;
          result_release      = owned;
        end
        default: ;
      endcase
    end
  end

  assign pass_out_of_order = modify_valid_q && (modify_q.kind == UOP_PASS)
                          && (!state.valid || (!state.empty && (state.passed != WL_COUNT_W'(modify_q.wl))));
  assign pass_foreign = modify_valid_q && ((modify_q.kind == UOP_PASS) || (modify_q.kind == UOP_MOVE))
                     && !owned;

  assign lookup_hit = state.valid && !state.empty && (state.chunk == modify_q.chunk)
                   && (WL_COUNT_W'(modify_q.wl) >= state.safe) && (WL_COUNT_W'(modify_q.wl) < state.passed);

  // RING
  logic                   ring_rd_en;
  logic [RING_ADDR_W-1:0] ring_rd_addr;
  logic [     SLOT_W-1:0] ring_rd_data;
  logic [RING_ADDR_W-1:0] lookup_ring_addr;

  assign lookup_ring_addr = RING_ADDR_W'({modify_q.window, 5'b00000}) + RING_ADDR_W'({modify_q.window, 4'b0000})
                          + RING_ADDR_W'(modify_q.ring_pos);

  assign ring_rd_en   = modify_valid_q && ((modify_q.kind == UOP_LOOKUP) || (modify_q.kind == UOP_DROP_RING));
  assign ring_rd_addr = (modify_q.kind == UOP_LOOKUP) ? lookup_ring_addr : modify_q.ring_addr;

  sm_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(SLOT_W)
  ) u_ring_ram (
      .clk    (clk),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data),
      .wr_en  (modify_valid_q && (modify_q.kind == UOP_MOVE)),
      .wr_addr(modify_q.ring_addr),
      .wr_data(opslot_rd_data)
  );

  // STAGE 2: SLOT SELECT
  logic                   select_valid_q;
  uop_kind_e              select_kind_q;
  logic                   select_hit_q;
  logic      [SLOT_W-1:0] select_slot_q;
  logic      [SLOT_W-1:0] select_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= modify_valid_q && ((modify_q.kind == UOP_LOOKUP) || (modify_q.kind == UOP_DROP_RING)
                                           || (modify_q.kind == UOP_DROP_OP));
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid_q) begin
      select_kind_q <= modify_q.kind;
      select_hit_q  <= lookup_hit;
      select_slot_q <= opslot_rd_data;
    end
  end

  assign select_slot = ((select_kind_q == UOP_LOOKUP) || (select_kind_q == UOP_DROP_RING)) ? ring_rd_data
                                                                                          : select_slot_q;

  // STAGE 3: REFERENCE UPDATE AND LOOKUP ANSWER
  // The lookup answer leaves in the same cycle as its reference update, so a
  // reader can never drop a reference that has not been counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid        <= 1'b0;
      lookup_rsp_valid <= 1'b0;
    end else begin
      ref_valid        <= select_valid_q && ((select_kind_q != UOP_LOOKUP) || select_hit_q);
      lookup_rsp_valid <= select_valid_q && (select_kind_q == UOP_LOOKUP);
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      ref_slot        <= select_slot;
      lookup_rsp.hit  <= (select_kind_q == UOP_LOOKUP) && select_hit_q;
      lookup_rsp.slot <= select_hit_q ? select_slot : '0;
      ref_delta       <= (select_kind_q == UOP_LOOKUP) ? DELTA_W'(1) : -DELTA_W'(1);
    end
  end

  // SEQUENCER
  assign seq_result_valid = modify_valid_q && ((modify_q.kind == UOP_PASS) || (modify_q.kind == UOP_ERASE)
                                              || (modify_q.kind == UOP_ATTACH));

  sm_wbuf_win_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold           (hold || opslot_stall),
      .init_valid     (init_valid),
      .attach_pop     (attach_pop),
      .attach_window  (attach_head.window),
      .event_pop      (event_pop),
      .event_head     (event_head),
      .header_rd_data (header_rd_data),
      .state_valid    (state.valid),
      .state_chunk    (state.chunk),
      .result_valid   (seq_result_valid),
      .result_first   (result_first[1:0]),
      .result_count   (result_count),
      .result_release (result_release),
      .idle           (seq_idle),
      .seq_uop_valid  (seq_uop_valid),
      .seq_uop        (seq_uop),
      .seq_opslot_addr(seq_opslot_addr),
      .release_valid  (release_valid),
      .release_window (release_window),
      .release_ready  (release_ready),
      .op_done_valid  (op_done_valid),
      .op_done        (op_done)
  );

  // IDLE
  assign busy = lookup_port_valid || lookup_pending || attach_pending || event_pending
             || !seq_idle || modify_valid_q || select_valid_q || ref_valid || lookup_rsp_valid;

endmodule
