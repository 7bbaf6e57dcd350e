// Shadow of the slot reference counts and the free list, checked against the buffer.
module sm_wbuf_count_checker
  import sm_pkg::*;
#(
    localparam int DELTA_W = 3,
    localparam int COUNT_W = SLOT_W + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_active,
    input logic           [ SLOT_W-1:0] init_index,
    input logic                         update_valid,
    input logic           [ SLOT_W-1:0] update_slot,
    input logic signed    [DELTA_W-1:0] update_delta,
    input logic                         win_ref_valid,
    input logic                         free_valid,
    input logic           [ SLOT_W-1:0] free_slot,
    input logic                         free_push,
    input logic           [ SLOT_W-1:0] free_push_slot,
    input logic                         free_pop,
    input logic           [ SLOT_W-1:0] free_pop_slot,
    input logic                         lookup_rsp_valid,
    input sm_lookup_rsp_t               lookup_rsp
);

  localparam logic signed [DELTA_W-1:0] DELTA_RESERVE = 3'sd2;
  localparam logic signed [DELTA_W-1:0] DELTA_TAKE = 3'sd1;
  localparam logic signed [DELTA_W-1:0] DELTA_DROP = -3'sd1;

  logic [  COUNT_W-1:0] count_q        [NUM_SLOTS];
  logic                 listed_q       [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] swept_q;
  logic                 expect_free_q;
  logic                 expect_free_qq;
  logic [   SLOT_W-1:0] expect_slot_q;
  logic [   SLOT_W-1:0] expect_slot_qq;
  logic [  COUNT_W-1:0] update_count;
  logic                 update_to_zero;

  assign update_count = count_q[update_slot];
  assign update_to_zero = update_valid && (update_delta == DELTA_DROP) && (update_count == COUNT_W'(1));

  // The initial sweep sets every slot to zero and lists it, so the shadow
  // needs no reset of its own.
  always_ff @(posedge clk) begin
    if (init_active) begin
      count_q[init_index]  <= '0;
      listed_q[init_index] <= 1'b1;
    end else begin
      if (update_valid) begin
        count_q[update_slot] <= update_count + COUNT_W'(update_delta);
      end
      if (free_pop) begin
        listed_q[free_pop_slot] <= 1'b0;
      end
      if (free_push) begin
        listed_q[free_push_slot] <= 1'b1;
      end
    end
    expect_slot_q  <= update_slot;
    expect_slot_qq <= expect_slot_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_q        <= '0;
      expect_free_q  <= 1'b0;
      expect_free_qq <= 1'b0;
    end else begin
      if (init_active) begin
        swept_q[init_index] <= 1'b1;
      end
      expect_free_q  <= update_to_zero;
      expect_free_qq <= expect_free_q;
    end
  end

  // UPDATE CONTRACT
  // Messages print sampled values, because the shadow has moved on by the
  // time an action block runs.
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> !init_active && swept_q[update_slot])
  else $error("wbuf: count of slot %0d updated before the sweep set it", $sampled(update_slot));

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid && (update_delta == DELTA_RESERVE) |-> (update_count == '0) && !listed_q[update_slot])
  else
    $error(
        "wbuf: slot %0d reserved while it holds references or sits in the free list",
        $sampled(
            update_slot
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid && (update_delta != DELTA_RESERVE) |-> (update_count != '0))
  else
    $error("wbuf: reference taken or dropped on slot %0d, which holds none", $sampled(update_slot));

  // FREED SLOTS
  // A slot is freed exactly when a drop takes its count to zero, never
  // while it holds a reference and never twice without a reserve between.
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == expect_free_qq)
  else
    $error(
        "wbuf: slot %0d freed out of step with its count",
        $sampled(
            free_valid ? free_slot : expect_slot_qq
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (free_slot == expect_slot_qq))
  else
    $error(
        "wbuf: slot %0d freed where slot %0d reached zero",
        $sampled(
            free_slot
        ),
        $sampled(
            expect_slot_qq
        )
    );

  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (count_q[free_slot] == '0))
  else $error("wbuf: slot %0d freed with references held", $sampled(free_slot));

  assert property (@(posedge clk) disable iff (!rst_n) free_push && !init_active |-> !listed_q[free_push_slot])
  else $error("wbuf: slot %0d pushed to the free list twice", $sampled(free_push_slot));

  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> listed_q[free_pop_slot])
  else $error("wbuf: slot %0d handed out while not in the free list", $sampled(free_pop_slot));

  // LOOKUPS
  // A hit takes one reference on the slot it names, in the cycle of the
  // answer. A miss takes none, and no window increment comes without a hit.
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_rsp_valid && lookup_rsp.hit
                   |-> update_valid && (update_slot == lookup_rsp.slot) && (update_delta == DELTA_TAKE))
  else $error("wbuf: lookup hit on slot %0d without its reference", $sampled(lookup_rsp.slot));

  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid && !lookup_rsp.hit |-> !win_ref_valid)
  else $error("wbuf: lookup miss with a window reference update");

  assert property (@(posedge clk) disable iff (!rst_n)
                   update_valid && (update_delta == DELTA_TAKE) |-> lookup_rsp_valid && lookup_rsp.hit)
  else $error("wbuf: reference taken on slot %0d without a lookup hit", $sampled(update_slot));

endmodule

bind sm_wbuf sm_wbuf_count_checker u_wbuf_count_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_active     (init_active_q),
    .init_index      (init_index_q),
    .update_valid    (update_valid),
    .update_slot     (update_slot),
    .update_delta    (update_delta),
    .win_ref_valid   (win_ref_valid),
    .free_valid      (ref_free_valid),
    .free_slot       (ref_free_slot),
    .free_push       (free_push),
    .free_push_slot  (free_push_slot),
    .free_pop        (free_pop),
    .free_pop_slot   (free_head_slot),
    .lookup_rsp_valid(wbuf_vector_lookup_rsp_valid),
    .lookup_rsp      (wbuf_vector_lookup_rsp)
);
