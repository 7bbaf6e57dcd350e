// Media scan sequencer: starts chunks on every die and queues their probe reads.
module sm_chunk_scan
  import sm_pkg::*;
#(
    parameter int NUM_PU     = 32,
    parameter int PU_W       = 5,
    parameter int SCAN_SLOTS = 4    // chunks in flight on one die
) (
    input logic clk,
    input logic rst_n,
    input logic scan_start,

    output logic                   start_valid,
    output logic [CHUNK_IDX_W-1:0] start_chunk,
    output logic                   start_offline,  // set in the die's record, or a retired unit
    output logic                   start_unknown,  // on a retired unit
    input  logic                   start_ready,

    // RECORD
    input  logic [ NUM_PU-1:0] record_ready,
    input  logic [ NUM_PU-1:0] retired,
    output logic               lookup_valid,
    output logic [   PU_W-1:0] lookup_pu,
    output logic [CHUNK_W-1:0] lookup_chunk,
    input  logic               lookup_ready,
    input  logic               answer_valid,
    input  logic               answer_offline,

    input logic            final_valid,  // a chunk's row got its final value
    input logic [PU_W-1:0] final_pu,

    input logic                          probe_valid,
    input sm_op_kind_e                   probe_kind,
    input logic        [CHUNK_IDX_W-1:0] probe_chunk,
    input logic        [     PAGE_W-1:0] probe_page,

    output logic   chunk_sched_scan_valid,
    output sm_op_t chunk_sched_scan,
    input  logic   sched_chunk_scan_ready,

    output logic scan_done
);

  localparam int SLOT_CNT_W = $clog2(SCAN_SLOTS + 1);
  localparam int NEXT_W = CHUNK_W + 1;
  localparam int DONE_W = $clog2(TOTAL_CHUNKS + 1);
  localparam int PROBE_DEPTH = SCAN_SLOTS * NUM_PU;
  localparam int PROBE_W = $bits(sm_op_kind_e) + CHUNK_IDX_W + PAGE_W;

  function automatic logic [PU_W-1:0] die_pu(input logic [DIE_W-1:0] die);
    if (DIES_PER_CHANNEL == 1) begin
      return PU_W'(die[DIE_W-1:LUN_W]);
    end else begin
      return PU_W'(die);
    end
  endfunction

  function automatic logic [DIE_W-1:0] pu_die(input logic [PU_W-1:0] pu);
    if (DIES_PER_CHANNEL == 1) begin
      return DIE_W'({pu, 1'b0});
    end else begin
      return DIE_W'(pu);
    end
  endfunction

  // SCAN STATE
  logic              active_q;
  logic              done_q;
  logic [DONE_W-1:0] finished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      done_q     <= 1'b0;
      finished_q <= '0;
    end else begin
      if (scan_start && !active_q && !done_q) begin
        active_q   <= 1'b1;
        finished_q <= '0;
      end else if (active_q && (finished_q == DONE_W'(TOTAL_CHUNKS))) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end else if (final_valid) begin
        finished_q <= finished_q + 1'b1;
      end
    end
  end

  assign scan_done = done_q;

  // PER-DIE PROGRESS
  // Each die starts its two record chunks first and the others only once
  // every die's record has been read back, because the record of one die
  // can retire another. Chunk c is start number (c + 2) % 1024.
  typedef enum logic [1:0] {
    START_PICK,
    START_LOOKUP,
    START_ANSWER,
    START_OFFER
  } start_state_e;

  logic         [ NUM_PU-1:0][    NEXT_W-1:0] next_q;
  logic         [ NUM_PU-1:0][SLOT_CNT_W-1:0] busy_q;
  logic         [ NUM_PU-1:0][    NEXT_W-1:0] next_d;
  logic         [ NUM_PU-1:0][SLOT_CNT_W-1:0] busy_d;
  start_state_e                               start_state_q;
  logic         [   PU_W-1:0]                 start_pu_q;
  logic         [   PU_W-1:0]                 pointer_q;
  logic                                       offline_q;
  logic                                       unknown_q;
  logic                                       records_read_q;
  logic                                       start_taken;
  logic                                       pointer_eligible;
  logic                                       pointer_record;
  logic         [CHUNK_W-1:0]                 start_number;

  assign start_taken = (start_state_q == START_OFFER) && start_ready;

  always_comb begin
    next_d = next_q;
    busy_d = busy_q;
    for (int pu = 0; pu < NUM_PU; pu++) begin
      if (start_taken && (start_pu_q == PU_W'(pu))) begin
        next_d[pu] = next_q[pu] + 1'b1;
      end
      busy_d[pu] = busy_q[pu]
                 + SLOT_CNT_W'(start_taken && (start_pu_q == PU_W'(pu)))
                 - SLOT_CNT_W'(final_valid && (final_pu == PU_W'(pu)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_read_q <= 1'b0;
    end else begin
      records_read_q <= &record_ready;
    end
  end

  assign pointer_record = (next_d[pointer_q] < NEXT_W'(2));
  assign pointer_eligible = active_q && (start_state_q == START_PICK)
                         && (next_d[pointer_q] != NEXT_W'(CHUNKS_PER_PU))
                         && (busy_d[pointer_q] != SLOT_CNT_W'(SCAN_SLOTS))
                         && (pointer_record || records_read_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q        <= '0;
      busy_q        <= '0;
      start_state_q <= START_PICK;
      start_pu_q    <= '0;
      pointer_q     <= '0;
      offline_q     <= 1'b0;
      unknown_q     <= 1'b0;
    end else if (scan_start && !active_q && !done_q) begin
      next_q        <= '0;
      busy_q        <= '0;
      start_state_q <= START_PICK;
      pointer_q     <= '0;
    end else begin
      next_q <= next_d;
      busy_q <= busy_d;
      case (start_state_q)
        START_PICK: begin
          pointer_q <= (pointer_q == PU_W'(NUM_PU - 1)) ? '0 : pointer_q + 1'b1;
          if (pointer_eligible) begin
            start_pu_q    <= pointer_q;
            offline_q     <= 1'b0;
            unknown_q     <= 1'b0;
            start_state_q <= pointer_record ? START_OFFER : START_LOOKUP;
          end
        end
        START_LOOKUP: begin
          if (lookup_ready) begin
            start_state_q <= START_ANSWER;
          end
        end
        START_ANSWER: begin
          if (answer_valid) begin
            offline_q     <= answer_offline || retired[start_pu_q];
            unknown_q     <= retired[start_pu_q];
            start_state_q <= START_OFFER;
          end
        end
        default: begin
          if (start_ready) begin
            start_state_q <= START_PICK;
          end
        end
      endcase
    end
  end

  assign start_number  = next_q[start_pu_q][CHUNK_W-1:0] + CHUNK_W'(CHUNKS_PER_PU - 2);
  assign start_valid   = (start_state_q == START_OFFER);
  assign start_chunk   = {pu_die(start_pu_q), start_number};
  assign start_offline = offline_q;
  assign start_unknown = unknown_q;
  assign lookup_valid = (start_state_q == START_LOOKUP);
  assign lookup_pu    = start_pu_q;
  assign lookup_chunk = start_number;

  // PROBE QUEUE
  // Every chunk in flight owns at most one probe, so the queue never fills.
  logic                                    probe_out_valid;
  logic        [              PROBE_W-1:0] probe_out;
  sm_op_kind_e                             out_kind;
  logic        [          CHUNK_IDX_W-1:0] out_chunk;
  logic        [               PAGE_W-1:0] out_page;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    probe_in_ready;
  logic        [$clog2(PROBE_DEPTH+3)-1:0] probe_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo_ram #(
      .WIDTH(PROBE_W),
      .DEPTH(PROBE_DEPTH)
  ) u_probe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (probe_valid),
      .in_ready (probe_in_ready),
      .in_data  ({probe_kind, probe_chunk, probe_page}),
      .out_valid(probe_out_valid),
      .out_ready(sched_chunk_scan_ready),
      .out_data (probe_out),
      .count    (probe_count)
  );

  assign {out_kind, out_chunk, out_page} = probe_out;

  always_comb begin
    chunk_sched_scan          = '0;
    chunk_sched_scan.kind     = out_kind;
    chunk_sched_scan.die      = out_chunk[CHUNK_IDX_W-1:CHUNK_W];
    chunk_sched_scan.chunk    = out_chunk[CHUNK_W-1:0];
    chunk_sched_scan.page     = out_page;
    chunk_sched_scan.nsectors = 3'd1;
    chunk_sched_scan.dest     = DEST_SCAN;
    // The decoded record copy is told apart at the decoder output by these.
    if ((out_kind == OPK_SCAN_DECODE) && (out_chunk[CHUNK_W-1:1] == (CHUNK_W - 1)'(RECORD_BLOCK))) begin
      chunk_sched_scan.tag   = TAG_W'(die_pu(out_chunk[CHUNK_IDX_W-1:CHUNK_W]));
      chunk_sched_scan.entry = {{(ENTRY_W - 2) {1'b0}}, out_chunk[0], 1'b1};
    end
  end

  assign chunk_sched_scan_valid = probe_out_valid;

endmodule
