// Offline flags of the parallel units and the walk over a failed unit's open set.
module sm_chunk_offline
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,

    input  logic             offline_valid,
    input  logic [DIE_W-1:0] offline_die,
    output logic             offline_ready,

    output logic [NUM_PU-1:0] die_offline,

    // walk through the pipeline
    output logic                   walk_valid,
    output logic [CHUNK_IDX_W-1:0] walk_chunk,
    input  logic                   walk_issue,

    // open set of the walked unit in the window pool
    output logic [          PU_W-1:0]              pool_walk_pu,
    input  logic [WINDOWS_PER_PU-1:0]              pool_walk_valid,
    input  logic [WINDOWS_PER_PU-1:0][CHUNK_W-1:0] pool_walk_chunk
);

  // DIE OFFLINE
  // The unit's flag is set at once. The walk over its open set starts two
  // cycles later, so a write check that passed S1 before the flag was set
  // has attached its window by then and is walked too.
  localparam int WALK_W = $clog2(WINDOWS_PER_PU);

  logic                                   off_valid;
  logic [         DIE_W-1:0]              off_head;
  logic                                   off_pop;
  logic [        NUM_PU-1:0]              die_offline_q;
  logic [               1:0]              walk_settle_q;
  logic                                   walk_active_q;
  logic [         DIE_W-1:0]              walk_die_q;
  logic [          PU_W-1:0]              walk_pu_q;
  logic [WINDOWS_PER_PU-1:0]              walk_mask_q;
  logic [WINDOWS_PER_PU-1:0][CHUNK_W-1:0] walk_chunk_q;
  logic [        WALK_W-1:0]              walk_index;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   off_in_ready;
  logic [               1:0]              off_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offline_ready = live && off_in_ready;

  sm_fifo #(
      .WIDTH(DIE_W),
      .DEPTH(2)
  ) u_off_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offline_valid && live),
      .in_ready (off_in_ready),
      .in_data  (offline_die),
      .out_valid(off_valid),
      .out_ready(off_pop),
      .out_data (off_head),
      .count    (off_count)
  );

  assign off_pop = off_valid && !walk_active_q && (walk_settle_q == '0);

  always_comb begin
    walk_index = '0;
    for (int i = WINDOWS_PER_PU - 1; i >= 0; i--) begin
      if (walk_mask_q[i]) begin
        walk_index = WALK_W'(i);
      end
    end
  end

  assign walk_valid = walk_active_q && (walk_mask_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_offline_q <= '0;
      walk_settle_q <= '0;
      walk_active_q <= 1'b0;
      walk_mask_q   <= '0;
    end else begin
      if (off_pop) begin
        die_offline_q[die_pu(off_head)] <= 1'b1;
        walk_settle_q                   <= 2'd2;
      end else if (walk_settle_q != '0) begin
        walk_settle_q <= walk_settle_q - 1'b1;
        if (walk_settle_q == 2'd1) begin
          walk_active_q <= 1'b1;
          walk_mask_q   <= pool_walk_valid;
        end
      end else if (walk_issue) begin
        walk_mask_q[walk_index] <= 1'b0;
      end else if (walk_active_q && (walk_mask_q == '0)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (off_pop) begin
      walk_die_q <= off_head;
      walk_pu_q  <= die_pu(off_head);
    end
    if (walk_settle_q == 2'd1) begin
      walk_chunk_q <= pool_walk_chunk;
    end
  end

  assign die_offline  = die_offline_q;
  assign walk_chunk   = {walk_die_q, walk_chunk_q[walk_index]};
  assign pool_walk_pu = walk_pu_q;

endmodule
