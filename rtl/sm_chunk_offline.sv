// Offline flags of the parallel units and the walk over a failed unit's rows.
module sm_chunk_offline
  import sm_pkg::*;
  import sm_chunk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic rows_valid, // the rebuild has written every row

    input  logic             offline_valid,
    input  logic [DIE_W-1:0] offline_die,
    output logic             offline_ready,

    // record and padding ops end here, past sm_recover
    input logic             media_timeout_valid,
    input logic [DIE_W-1:0] media_timeout_die,

    output logic [NUM_PU-1:0] die_offline,
    output logic              any_offline,  // a die has gone offline since rst_n

    // walk through the pipeline
    output logic                   walk_valid,
    output logic [CHUNK_IDX_W-1:0] walk_chunk,
    input  logic                   walk_issue
);

  // DIE OFFLINE
  // The unit's flag is set in the cycle after the message, which is never
  // held back. sm_recover sends the message no later than the chunk event of
  // the op that timed out, so every chunk that goes offline from then on sees
  // the flag. The walk then sends every row of the unit through the pipeline
  // once, behind every request that was checked against the flag clear, so
  // open chunks rebuilt without a window are taken offline too.
  // A record or padding op that times out never reaches sm_recover, so its
  // end sets the flag here, ahead of the padding end it queues.
  logic               offline_take;
  logic [   PU_W-1:0] offline_pu;
  logic [ NUM_PU-1:0] offline_set;
  logic [ NUM_PU-1:0] walk_taken;
  logic [ NUM_PU-1:0] die_offline_q;
  logic               any_offline_q;
  logic [ NUM_PU-1:0] walk_pending_q;
  logic               pending_valid;
  logic [   PU_W-1:0] pending_pu;
  logic               pending_pop;
  logic               walk_active_q;
  logic               walk_turn_q;
  logic [  DIE_W-1:0] walk_die_q;
  logic [CHUNK_W-1:0] walk_row_q;
  logic               walk_last;

  assign offline_ready = live;
  assign offline_take  = offline_valid && live;
  assign offline_pu    = die_pu(offline_die);

  always_comb begin
    offline_set = '0;
    if (offline_take) begin
      offline_set[offline_pu] = 1'b1;
    end
    if (media_timeout_valid && live) begin
      offline_set[die_pu(media_timeout_die)] = 1'b1;
    end
  end

  // lowest unit waiting for its walk
  always_comb begin
    pending_pu = '0;
    for (int i = NUM_PU - 1; i >= 0; i--) begin
      if (walk_pending_q[i]) begin
        pending_pu = PU_W'(i);
      end
    end
  end

  // Rows hold no valid state until the rebuild has written them, so a die
  // that times out during the rebuild is walked once it has ended.
  assign pending_valid = (walk_pending_q != '0);
  assign pending_pop   = pending_valid && !walk_active_q && rows_valid;

  always_comb begin
    walk_taken = '0;
    if (pending_pop) begin
      walk_taken[pending_pu] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_offline_q  <= '0;
      any_offline_q  <= 1'b0;
      walk_pending_q <= '0;
    end else begin
      // A die is walked once until rst_n, whatever reports of it follow.
      walk_pending_q <= (walk_pending_q & ~walk_taken) | (offline_set & ~die_offline_q);
      die_offline_q  <= die_offline_q | offline_set;
      if (offline_set != '0) begin
        any_offline_q <= 1'b1;
      end
    end
  end

  // ROW WALK
  // The walk offers a row every other cycle, so checks of the other units
  // keep at least half of the pipeline while the rows go through.
  assign walk_last  = (walk_row_q == CHUNK_W'(CHUNKS_PER_PU - 1));
  assign walk_valid = walk_active_q && walk_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_turn_q   <= 1'b0;
    end else begin
      if (pending_pop) begin
        walk_active_q <= 1'b1;
      end else if (walk_issue && walk_last) begin
        walk_active_q <= 1'b0;
      end
      if (walk_issue) begin
        walk_turn_q <= 1'b0;
      end else if (walk_active_q) begin
        walk_turn_q <= 1'b1;
      end
    end
  end

  // A unit is the die itself, or the channel when it has one die.
  always_ff @(posedge clk) begin
    if (pending_pop) begin
      walk_row_q <= '0;
      if (DIES_PER_CHANNEL == 1) begin
        walk_die_q <= {pending_pu[CH_W-1:0], {LUN_W{1'b0}}};
      end else begin
        walk_die_q <= DIE_W'(pending_pu);
      end
    end else if (walk_issue) begin
      walk_row_q <= walk_row_q + 1'b1;
    end
  end

  assign die_offline = die_offline_q;
  assign any_offline = any_offline_q;
  assign walk_chunk  = {walk_die_q, walk_row_q};

endmodule
