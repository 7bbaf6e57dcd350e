// Chunk table banks, one single-port RAM per parallel unit.
module sm_chunk_table
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,

    // S0 read
    input logic               read_valid,
    input logic [   PU_W-1:0] read_pu,
    input logic [CHUNK_W-1:0] read_chunk,

    // S1 bank select
    input  logic [       PU_W-1:0] select_pu,
    output logic [TABLE_ROW_W-1:0] select_row,

    // E row update, written back in the next cycle
    input logic                   load_valid,
    input logic [       PU_W-1:0] load_pu,
    input logic [    CHUNK_W-1:0] load_chunk,
    input logic [TABLE_ROW_W-1:0] load_row,

    // W write back
    input logic            write_valid,
    input logic [PU_W-1:0] write_pu
);

  logic [NUM_PU-1:0][TABLE_ROW_W-1:0] bank_rdata;

  // Every bank takes its own copy of the updated row and its address, so the
  // write stage's row register drives no macro pins. A single copy driving
  // the data pins of every bank missed the cycle on its load alone.
  for (genvar pu = 0; pu < NUM_PU; pu++) begin : g_bank
    logic                   bank_read;
    logic                   bank_write;
    logic [    CHUNK_W-1:0] bank_chunk_q;
    logic [TABLE_ROW_W-1:0] bank_row_q;

    always_ff @(posedge clk) begin
      if (load_valid && (load_pu == PU_W'(pu))) begin
        bank_chunk_q <= load_chunk;
        bank_row_q   <= load_row;
      end
    end

    assign bank_read  = read_valid && (read_pu == PU_W'(pu));
    assign bank_write = write_valid && (write_pu == PU_W'(pu));

    sm_ram_sp #(
        .DEPTH(CHUNKS_PER_PU),
        .WIDTH(TABLE_ROW_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_write ? bank_chunk_q : read_chunk),
        .wdata(bank_row_q),
        .rdata(bank_rdata[pu])
    );
  end

  assign select_row = bank_rdata[select_pu];

endmodule
