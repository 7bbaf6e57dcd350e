// Window sequencer: the micro-op steps of a pass, an erase start, a drop and a release.
module sm_wbuf_win_seq
  import sm_pkg::*;
  import sm_wbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic hold,       // issue nothing new this cycle
    input logic init_valid,

    // STEP STARTS
    input logic attach_pop,
    input logic [WIN_W-1:0] attach_window,
    input logic event_pop,
    input sm_wbuf_event_t event_head,
    input logic [WL_W-1:0] header_rd_data,  // word line of the event's op, a cycle after the pop

    // WINDOW STATE AND STEP RESULT
    input logic                   state_valid,
    input logic [CHUNK_IDX_W-1:0] state_chunk,
    input logic                   result_valid,   // a pass, erase or attach has updated its window
    input logic [            1:0] result_first,   // first word line mod 4, its ring turn
    input logic [ WL_COUNT_W-1:0] result_count,
    input logic                   result_release,

    // MICRO-OPS
    output logic                     idle,
    output logic                     seq_uop_valid,
    output uop_t                     seq_uop,
    output logic [OPSLOT_ADDR_W-1:0] seq_opslot_addr,

    // RELEASE REQUEST AND OP RECORDS DONE
    output logic                  release_valid,
    output sm_window_t            release_window,
    input  logic                  release_ready,
    output logic                  op_done_valid,
    output logic       [OP_W-1:0] op_done
);

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_HEADER,
    SEQ_MOVE,
    SEQ_PASS,
    SEQ_ERASE,
    SEQ_WAIT,
    SEQ_DROP_SETUP,
    SEQ_DROP_RING,
    SEQ_DROP_OP,
    SEQ_RELEASE
  } seq_state_e;

  // STATE
  seq_state_e                     seq_state_q;
  logic       [        WIN_W-1:0] seq_window_q;
  logic       [  RING_ADDR_W-1:0] seq_window_base_q;  // window * 48
  logic       [         WL_W-1:0] seq_wl_q;
  logic       [OPSLOT_ADDR_W-1:0] seq_opslot_addr_q;
  logic       [  RING_ADDR_W-1:0] seq_ring_addr_q;
  logic       [   RING_POS_W-1:0] seq_ring_pos_q;
  logic       [       DROP_W-1:0] seq_count_q;  // micro-ops left in this step
  logic                           seq_release_q;
  logic       [  CHUNK_IDX_W-1:0] seq_chunk_q;
  logic       [  CHUNK_IDX_W-1:0] seq_owner_q;  // chunk of the event's op
  logic       [         OP_W-1:0] seq_op_q;

  // STEPS
  // A pass first copies the op's 12 slots into the ring, then moves WP and
  // the safe pointer, then drops residency of the word lines that became
  // safe. An erase start or a release request clears the window and drops
  // every ring slot.
  //
  // A pass can reach a window that its chunk no longer holds: the erase
  // start of its chunk overtook it on the way here, or the reset of its
  // offline chunk released the window while the chunk's programs still
  // drained, and the window may since hold another chunk. Its slots then
  // only drop residency, like a failed word line, and the window stays as
  // it is.
  logic                           seq_issue;
  logic       [   RING_POS_W-1:0] header_ring_pos;
  logic       [   RING_POS_W-1:0] result_ring_pos;
  logic       [       DROP_W-1:0] result_drops;

  assign seq_issue = !hold && !init_valid && seq_uop_valid;
  assign header_ring_pos  = RING_POS_W'({header_rd_data[1:0], 3'b000}) + RING_POS_W'({header_rd_data[1:0], 2'b00});
  assign result_ring_pos = RING_POS_W'({result_first, 3'b000}) + RING_POS_W'({result_first, 2'b00});
  assign result_drops = DROP_W'({result_count, 3'b000}) + DROP_W'({result_count, 2'b00});

  always_comb begin
    seq_uop_valid     = 1'b0;
    seq_uop           = '0;
    seq_uop.window    = seq_window_q;
    seq_uop.chunk     = seq_owner_q;
    seq_uop.wl        = seq_wl_q;
    seq_uop.ring_addr = seq_ring_addr_q;
    case (seq_state_q)
      SEQ_MOVE: begin
        seq_uop_valid = 1'b1;
        seq_uop.kind  = UOP_MOVE;
      end
      SEQ_PASS: begin
        seq_uop_valid = 1'b1;
        seq_uop.kind  = UOP_PASS;
      end
      SEQ_ERASE: begin
        seq_uop_valid = 1'b1;
        seq_uop.kind  = UOP_ERASE;
      end
      SEQ_DROP_RING: begin
        seq_uop_valid = 1'b1;
        seq_uop.kind  = UOP_DROP_RING;
      end
      SEQ_DROP_OP: begin
        seq_uop_valid = 1'b1;
        seq_uop.kind  = UOP_DROP_OP;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
    end else begin
      case (seq_state_q)
        SEQ_IDLE: begin
          if (attach_pop) begin
            seq_state_q <= SEQ_WAIT;
          end else if (event_pop) begin
            case (event_head.kind)
              WEV_PROGRAM_PASS: seq_state_q <= SEQ_HEADER;
              WEV_ERASE_START:  seq_state_q <= SEQ_ERASE;
              default:          seq_state_q <= SEQ_DROP_OP;
            endcase
          end
        end
        SEQ_HEADER:
        seq_state_q <= (state_valid && (state_chunk == seq_owner_q)) ? SEQ_MOVE : SEQ_DROP_OP;
        SEQ_MOVE: begin
          if (seq_issue && (seq_count_q == DROP_W'(1))) begin
            seq_state_q <= SEQ_PASS;
          end
        end
        SEQ_PASS, SEQ_ERASE: begin
          if (seq_issue) begin
            seq_state_q <= SEQ_WAIT;
          end
        end
        SEQ_WAIT: begin
          if (result_valid) begin
            seq_state_q <= SEQ_DROP_SETUP;
          end
        end
        SEQ_DROP_SETUP: begin
          if (seq_count_q != '0) begin
            seq_state_q <= SEQ_DROP_RING;
          end else if (seq_release_q) begin
            seq_state_q <= SEQ_RELEASE;
          end else begin
            seq_state_q <= SEQ_IDLE;
          end
        end
        SEQ_DROP_RING: begin
          if (seq_issue && (seq_count_q == DROP_W'(1))) begin
            seq_state_q <= seq_release_q ? SEQ_RELEASE : SEQ_IDLE;
          end
        end
        SEQ_DROP_OP: begin
          if (seq_issue && (seq_count_q == DROP_W'(1))) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
        SEQ_RELEASE: begin
          if (release_ready) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
        default: seq_state_q <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (seq_state_q)
      SEQ_IDLE: begin
        if (attach_pop) begin
          seq_window_q <= attach_window;
          seq_window_base_q <= RING_ADDR_W'({attach_window, 5'b00000})
                             + RING_ADDR_W'({attach_window, 4'b0000});
        end else if (event_pop) begin
          seq_window_q <= event_head.window;
          seq_window_base_q <= RING_ADDR_W'({event_head.window, 5'b00000})
                             + RING_ADDR_W'({event_head.window, 4'b0000});
          seq_opslot_addr_q <= {event_head.op, 4'b0000};
          seq_op_q <= event_head.op;
          seq_owner_q <= event_head.chunk;
          seq_count_q <= DROP_W'(SECTORS_PER_WL);
        end
      end
      SEQ_HEADER: begin
        seq_wl_q        <= header_rd_data;
        seq_ring_addr_q <= seq_window_base_q + RING_ADDR_W'(header_ring_pos);
      end
      SEQ_MOVE, SEQ_DROP_OP: begin
        if (seq_issue) begin
          seq_count_q       <= seq_count_q - 1'b1;
          seq_opslot_addr_q <= seq_opslot_addr_q + 1'b1;
          seq_ring_addr_q   <= seq_ring_addr_q + 1'b1;
        end
      end
      SEQ_WAIT: begin
        if (result_valid) begin
          seq_count_q    <= result_drops;
          seq_ring_pos_q <= result_ring_pos;
          seq_release_q  <= result_release;
          seq_chunk_q    <= state_chunk;
        end
      end
      SEQ_DROP_SETUP: begin
        seq_ring_addr_q <= seq_window_base_q + RING_ADDR_W'(seq_ring_pos_q);
      end
      SEQ_DROP_RING: begin
        if (seq_issue) begin
          seq_count_q <= seq_count_q - 1'b1;
          if (seq_ring_pos_q == RING_POS_W'(RING_ENTRIES - 1)) begin
            seq_ring_pos_q  <= '0;
            seq_ring_addr_q <= seq_ring_addr_q - RING_ADDR_W'(RING_ENTRIES - 1);
          end else begin
            seq_ring_pos_q  <= seq_ring_pos_q + 1'b1;
            seq_ring_addr_q <= seq_ring_addr_q + 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  assign release_valid = (seq_state_q == SEQ_RELEASE);
  assign release_window.window = seq_window_q;
  assign release_window.chunk = seq_chunk_q;

  // OP RECORDS DONE
  // An op's records are read for the last time by its last move or drop.
  // sm_recover gives the op id back only after this notice, because the id
  // is reserved again at once under full write load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_done_valid <= 1'b0;
    end else begin
      op_done_valid <= seq_issue && ((seq_state_q == SEQ_MOVE) || (seq_state_q == SEQ_DROP_OP))
                    && (seq_count_q == DROP_W'(1));
    end
  end

  assign op_done = seq_op_q;

  assign idle = (seq_state_q == SEQ_IDLE);
  assign seq_opslot_addr = seq_opslot_addr_q;

endmodule
