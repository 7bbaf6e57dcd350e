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
    output logic              any_offline,  // a die has gone offline since rst_n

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
  // The unit's flag is set in the cycle after the message, which is never
  // held back. sm_recover sends the message no later than the chunk event of
  // the op that timed out, so every chunk that goes offline from then on sees
  // the flag. The walk over the open set starts two cycles after the flag,
  // so a write check that passed S1 before the flag was set has attached
  // its window by then and is walked too.
  localparam int WALK_W = $clog2(WINDOWS_PER_PU);

  logic                                   offline_take;
  logic [          PU_W-1:0]              offline_pu;
  logic [        NUM_PU-1:0]              die_offline_q;
  logic                                   any_offline_q;
  logic [        NUM_PU-1:0]              walk_pending_q;
  logic                                   pending_valid;
  logic [          PU_W-1:0]              pending_pu;
  logic                                   pending_pop;
  logic [               1:0]              walk_settle_q;
  logic                                   walk_active_q;
  logic [         DIE_W-1:0]              walk_die_q;
  logic [          PU_W-1:0]              walk_pu_q;
  logic [WINDOWS_PER_PU-1:0]              walk_mask_q;
  logic [WINDOWS_PER_PU-1:0][CHUNK_W-1:0] walk_chunk_q;
  logic [        WALK_W-1:0]              walk_index;

  assign offline_ready = live;
  assign offline_take  = offline_valid && live;
  assign offline_pu    = die_pu(offline_die);

  // lowest unit waiting for its walk
  always_comb begin
    pending_pu = '0;
    for (int i = NUM_PU - 1; i >= 0; i--) begin
      if (walk_pending_q[i]) begin
        pending_pu = PU_W'(i);
      end
    end
  end

  assign pending_valid = (walk_pending_q != '0);
  assign pending_pop   = pending_valid && !walk_active_q && (walk_settle_q == '0);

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
      die_offline_q  <= '0;
      any_offline_q  <= 1'b0;
      walk_pending_q <= '0;
    end else begin
      if (pending_pop) begin
        walk_pending_q[pending_pu] <= 1'b0;
      end
      if (offline_take) begin
        die_offline_q[offline_pu]  <= 1'b1;
        any_offline_q              <= 1'b1;
        walk_pending_q[offline_pu] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_settle_q <= '0;
      walk_active_q <= 1'b0;
      walk_mask_q   <= '0;
    end else begin
      if (pending_pop) begin
        walk_settle_q <= 2'd2;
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

  // A unit is the die itself, or the channel when it has one die.
  always_ff @(posedge clk) begin
    if (pending_pop) begin
      walk_pu_q <= pending_pu;
      if (DIES_PER_CHANNEL == 1) begin
        walk_die_q <= {pending_pu[CH_W-1:0], {LUN_W{1'b0}}};
      end else begin
        walk_die_q <= DIE_W'(pending_pu);
      end
    end
    if (walk_settle_q == 2'd1) begin
      walk_chunk_q <= pool_walk_chunk;
    end
  end

  assign die_offline  = die_offline_q;
  assign any_offline  = any_offline_q;
  assign walk_chunk   = {walk_die_q, walk_chunk_q[walk_index]};
  assign pool_walk_pu = walk_pu_q;

endmodule
