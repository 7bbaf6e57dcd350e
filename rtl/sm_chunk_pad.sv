// Shutdown padding: walks the chunk table and programs padding word lines behind every open chunk.
module sm_chunk_pad
  import sm_pkg::*;
#(
    parameter int NUM_PU = 32,
    parameter int PU_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic pad_start,

    // WALK REQUESTS INTO THE CHUNK PIPELINE
    output logic                   walk_valid,
    output logic [CHUNK_IDX_W-1:0] walk_chunk,
    input  logic                   walk_ready,

    // OPEN CHUNKS CLOSED BY THE WALK
    input logic                   pad_valid,
    input logic [CHUNK_IDX_W-1:0] pad_chunk,
    input logic [     SECTOR_W:0] pad_wp,

    // PADDED OR FAILED CHUNKS INTO THE CHUNK PIPELINE
    output logic                   done_valid,
    output logic [CHUNK_IDX_W-1:0] done_chunk,
    output logic                   done_failed,
    input  logic                   done_ready,

    // PADDING OPS
    output logic       op_valid,
    output sm_op_t     op,
    input  logic       op_ready,
    input  logic       end_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sm_op_end_t op_end,     // status and chunk
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       end_ready,

    output logic idle
);

  localparam int PAD_DEPTH = 8;
  localparam int DONE_DEPTH = 4;
  localparam int IN_FLIGHT_MAX = MEDIA_OPS - 1;  // one id stays for the record writer
  localparam int IN_FLIGHT_W = $clog2(MEDIA_OPS + 1);
  localparam int TAIL_CYCLES = 4;  // pipeline stages a walk or fail request is still in
  localparam int LAST_CHUNK = CHUNKS_PER_PU - 3;  // record chunks are never padded

  function automatic logic [DIE_W-1:0] pu_die(input logic [PU_W-1:0] pu);
    if (DIES_PER_CHANNEL == 1) begin
      return DIE_W'({pu, 1'b0});
    end else begin
      return DIE_W'(pu);
    end
  endfunction

  // WALK
  logic               walk_active_q;
  logic [   PU_W-1:0] walk_pu_q;
  logic [CHUNK_W-1:0] walk_index_q;
  logic               walk_take;
  logic               pad_room;
  logic [        2:0] tail_q;

  assign walk_valid = walk_active_q && pad_room;
  assign walk_chunk = {pu_die(walk_pu_q), walk_index_q};
  assign walk_take  = walk_valid && walk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_pu_q     <= '0;
      walk_index_q  <= '0;
    end else if (pad_start) begin
      walk_active_q <= 1'b1;
      walk_pu_q     <= '0;
      walk_index_q  <= '0;
    end else if (walk_take) begin
      if (walk_index_q == CHUNK_W'(LAST_CHUNK)) begin
        walk_index_q <= '0;
        walk_pu_q    <= walk_pu_q + 1'b1;
        if (walk_pu_q == PU_W'(NUM_PU - 1)) begin
          walk_active_q <= 1'b0;
        end
      end else begin
        walk_index_q <= walk_index_q + 1'b1;
      end
    end
  end

  // PAD REQUESTS
  logic                           req_valid;
  logic [        CHUNK_IDX_W-1:0] req_chunk;
  logic [             SECTOR_W:0] req_wp;
  logic                           req_pop;
  logic [$clog2(PAD_DEPTH+1)-1:0] req_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           req_in_ready;  // room is given out ahead
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH(CHUNK_IDX_W + SECTOR_W + 1),
      .DEPTH(PAD_DEPTH)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pad_valid),
      .in_ready (req_in_ready),
      .in_data  ({pad_chunk, pad_wp}),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data ({req_chunk, req_wp}),
      .count    (req_count)
  );

  // Room for the walk requests still in the pipeline.
  assign pad_room = (req_count <= $bits(req_count)'(PAD_DEPTH - TAIL_CYCLES));

  // ISSUE
  // WP is 12 w, so the first page of word line w is WP / 4. Word lines w to
  // w + 2 are padded, as far as the end of the block.
  logic                   issue_active_q;
  logic [CHUNK_IDX_W-1:0] issue_chunk_q;
  logic [     PAGE_W-1:0] issue_page_q;
  logic [            1:0] issue_left_q;
  logic [IN_FLIGHT_W-1:0] in_flight_q;
  logic                   op_take;
  logic                   op_end_taken;
  logic [     PAGE_W-1:0] first_page;

  assign first_page = PAGE_W'(req_wp >> 2);
  assign req_pop    = !issue_active_q && req_valid;
  assign op_valid   = issue_active_q && (in_flight_q < IN_FLIGHT_W'(IN_FLIGHT_MAX));
  assign op_take    = op_valid && op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_left_q   <= '0;
    end else if (req_pop) begin
      issue_active_q <= 1'b1;
      if (first_page == PAGE_W'(PAGES_PER_BLK - PAGES_PER_WL)) begin
        issue_left_q <= 2'd1;
      end else if (first_page == PAGE_W'(PAGES_PER_BLK - 2 * PAGES_PER_WL)) begin
        issue_left_q <= 2'd2;
      end else begin
        issue_left_q <= 2'd3;
      end
    end else if (op_take) begin
      issue_left_q <= issue_left_q - 1'b1;
      if (issue_left_q == 2'd1) begin
        issue_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      issue_chunk_q <= req_chunk;
      issue_page_q  <= first_page;
    end else if (op_take) begin
      issue_page_q <= issue_page_q + PAGE_W'(PAGES_PER_WL);
    end
  end

  always_comb begin
    op       = '0;
    op.kind  = OPK_PROGRAM;
    op.die   = issue_chunk_q[CHUNK_IDX_W-1:CHUNK_W];
    op.chunk = issue_chunk_q[CHUNK_W-1:0];
    op.page  = issue_page_q;
    op.entry = ENTRY_W'(issue_left_q == 2'd1);  // the chunk's last padding word line
    op.dest  = DEST_MEDIA;
  end

  // ENDS
  // A padding program that did not pass takes its chunk offline, and the
  // window keeps its unsafe sectors. The later padding word lines of that
  // chunk are dropped by the scheduler and end here too, on a chunk that is
  // already offline. The pass of the last one lets the window go.
  logic                            done_in_ready;
  logic                            end_failed;
  logic                            end_notice;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;

  assign end_failed   = (op_end.status != OPST_PASS);
  assign end_notice   = end_failed || op_end.op.entry[0];
  assign end_ready    = done_in_ready;
  assign op_end_taken = end_valid && end_ready;

  sm_fifo #(
      .WIDTH(CHUNK_IDX_W + 1),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_end_taken && end_notice),
      .in_ready (done_in_ready),
      .in_data  ({op_end.op.die, op_end.op.chunk, end_failed}),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data ({done_chunk, done_failed}),
      .count    (done_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + IN_FLIGHT_W'(op_take) - IN_FLIGHT_W'(op_end_taken);
    end
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (walk_take || (done_valid && done_ready)) begin
      tail_q <= 3'(TAIL_CYCLES);
    end else if (tail_q != '0) begin
      tail_q <= tail_q - 1'b1;
    end
  end

  assign idle = !pad_start && !walk_active_q && (tail_q == '0) && (req_count == '0) && !issue_active_q
             && (in_flight_q == '0) && (done_count == '0);

endmodule
