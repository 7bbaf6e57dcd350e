// Chunk information log rows, read from the chunk table and laid out as 16-byte beats.
module sm_admin_chunk
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READ OF THE LOG
    input  logic                   start,       // a new read follows
    input  logic [           63:0] offset,      // bytes, a multiple of 32
    input  logic [           12:0] nbytes,      // a multiple of 32
    input  logic                   active,      // the read is streaming
    input  logic                   beat_take,
    input  logic                   beat_high,   // second beat of a descriptor
    output logic                   beat_valid,
    output logic [HOST_DATA_W-1:0] beat_data,

    // CHUNK TABLE
    output logic                             admin_chunk_rd_valid,
    output logic           [CHUNK_IDX_W-1:0] admin_chunk_rd_idx,
    input  logic                             chunk_admin_rd_ready,
    input  logic                             chunk_admin_rd_valid,
    input  sm_chunk_info_t                   chunk_admin_rd
);

  localparam int DENSE_W = $clog2(TOTAL_CHUNKS);
  localparam int DIE_BITS = $clog2(DIES_PER_CHANNEL);
  localparam int ROW_DEPTH = 4;
  localparam int ROW_CNT_W = $clog2(ROW_DEPTH + 1);

  // Rows past the end of the table read as zero. Row reads are issued only
  // while the row queue has room for their answers, which cannot wait.
  logic           [      DENSE_W:0] log_first;
  logic           [      DENSE_W:0] log_rows;
  logic           [      DENSE_W:0] rd_index_q;
  logic           [      DENSE_W:0] rd_left_q;
  logic           [      DENSE_W:0] gen_index_q;
  logic           [      DENSE_W:0] gen_real_q;  // rows still to come from the table
  logic           [  ROW_CNT_W-1:0] rd_pending_q;
  logic           [  ROW_CNT_W-1:0] row_count;
  logic                             row_valid;
  logic                             row_room;  // credits keep room for every answer
  logic                             row_pop;
  sm_chunk_info_t                   row;
  logic                             rd_issue;
  logic           [CHUNK_IDX_W-1:0] gen_chunk;
  logic           [HOST_DATA_W-1:0] log_beat;
  logic           [           63:0] row_lba;
  logic           [            7:0] row_state;

  function automatic logic [CHUNK_IDX_W-1:0] chunk_address(input logic [DENSE_W:0] dense);
    logic [CHUNK_W-1:0] chunk;
    logic [LUN_W-1:0]   lun;
    logic [CH_W-1:0]    group;
    chunk = dense[CHUNK_W-1:0];
    lun   = LUN_W'((dense >> CHUNK_W) & (DENSE_W + 1)'(DIES_PER_CHANNEL - 1));
    group = CH_W'(dense >> (CHUNK_W + DIE_BITS));
    return {group, lun, chunk};
  endfunction

  assign log_first = (DENSE_W + 1)'(offset >> 5);
  assign log_rows = (DENSE_W + 1)'(nbytes >> 5);

  assign rd_issue = admin_chunk_rd_valid && chunk_admin_rd_ready;
  assign admin_chunk_rd_valid = active && (rd_left_q != '0)
                             && ((rd_pending_q + row_count) < ROW_CNT_W'(ROW_DEPTH));
  assign admin_chunk_rd_idx = chunk_address(rd_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= '0;
    end else if (rd_issue != chunk_admin_rd_valid) begin
      rd_pending_q <= rd_issue ? rd_pending_q + 1'b1 : rd_pending_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rd_index_q  <= log_first;
      gen_index_q <= log_first;
      // rows that exist in the table
      if ((DENSE_W + 1)'(TOTAL_CHUNKS) - log_first < log_rows) begin
        rd_left_q  <= (DENSE_W + 1)'(TOTAL_CHUNKS) - log_first;
        gen_real_q <= (DENSE_W + 1)'(TOTAL_CHUNKS) - log_first;
      end else begin
        rd_left_q  <= log_rows;
        gen_real_q <= log_rows;
      end
    end else begin
      if (rd_issue) begin
        rd_index_q <= rd_index_q + 1'b1;
        rd_left_q  <= rd_left_q - 1'b1;
      end
      if (beat_take && beat_high) begin
        gen_index_q <= gen_index_q + 1'b1;
        if (gen_real_q != '0) begin
          gen_real_q <= gen_real_q - 1'b1;
        end
      end
    end
  end

  sm_fifo #(
      .WIDTH($bits(sm_chunk_info_t)),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk_admin_rd_valid),
      .in_ready (row_room),
      .in_data  (chunk_admin_rd),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row),
      .count    (row_count)
  );

  assign gen_chunk = chunk_address(gen_index_q);
  assign row_lba   = 64'({gen_chunk, SECTOR_W'(0)});
  assign row_pop   = beat_take && beat_high && (gen_real_q != '0);

  always_comb begin
    case (row.state)
      CHUNK_FREE:   row_state = 8'h01;
      CHUNK_CLOSED: row_state = 8'h02;
      CHUNK_OPEN:   row_state = 8'h04;
      default:      row_state = 8'h08;
    endcase
    if (gen_real_q == '0) begin
      log_beat = '0;
    end else if (!beat_high) begin
      log_beat = {row_lba, 40'h0, row.wear[7:0], 8'h01, row_state};
    end else begin
      log_beat = {row_lba | 64'(row.wp), 64'(SECTORS_PER_CHUNK)};
    end
  end

  assign beat_valid = (gen_real_q == '0) || row_valid;
  assign beat_data  = log_beat;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{row_room, row.reset_pending, row.wear[15:8], row.wp[SECTOR_W], offset[63:DENSE_W+6],
                    nbytes[4:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
