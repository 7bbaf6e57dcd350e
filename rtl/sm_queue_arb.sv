// SQ fetch arbitration: round robin, or weighted round robin with urgent and admin classes.
module sm_queue_arb
  import sm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,          // controller disabled: rounds start afresh
    input  logic [           2:0]      ams,            // CC.AMS
    input  logic [           7:0]      weight_high,    // zero based
    input  logic [           7:0]      weight_medium,
    input  logic [           7:0]      weight_low,
    input  logic [           2:0]      burst,          // Arbitration Burst, log2
    input  logic [NUM_QUEUES-1:0]      sq_ready,       // SQ has entries and room to fetch them
    input  logic [NUM_QUEUES-1:0][1:0] sq_prio,        // WRR class of each SQ
    input  logic [NUM_QUEUES-1:0]      busy,           // SQ already in the fetch pipeline
    input  logic                       grant_enable,   // fetch allowed
    input  logic                       advance,        // fetch pipeline takes the winner
    input  logic                       grant_pending,  // a later stage holds a grant
    input  logic                       refund_valid,   // a grant left the pipeline
    input  logic [           2:0]      refund_class,
    input  logic [           2:0]      refund_count,   // entries it reserved and did not fetch
    output logic                       winner_valid,
    output logic [     QID_W-1:0]      winner_index,
    output logic [           2:0]      winner_class,
    output logic [           2:0]      winner_limit    // entries the grant may fetch
);

  // Classes. CLASS_ALL stands for every SQ in round-robin mode.
  localparam logic [2:0] CLASS_ADMIN = 3'd0;
  localparam logic [2:0] CLASS_URGENT = 3'd1;
  localparam logic [2:0] CLASS_HIGH = 3'd2;
  localparam logic [2:0] CLASS_MEDIUM = 3'd3;
  localparam logic [2:0] CLASS_LOW = 3'd4;
  localparam logic [2:0] CLASS_ALL = 3'd5;
  localparam int CLASSES = 8;  // six classes, padded to what a class index addresses
  localparam int WEIGHTED = 3;  // high, medium and low, from CLASS_HIGH up
  localparam int CREDIT_W = 9;
  localparam int MAX_BURST = 4;

  localparam logic [1:0] PRIO_URGENT = 2'b00;
  localparam logic [1:0] PRIO_HIGH = 2'b01;
  localparam logic [1:0] PRIO_MEDIUM = 2'b10;

  // ROUND SETTINGS
  logic [  WEIGHTED-1:0][           7:0] weight;
  logic [           2:0]                 burst_limit;
  logic [           7:0]                 burst_less;  // burst limit minus one
  logic [           2:0]                 burst_limit_q;
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] round_credit_q;  // weight + 1
  logic [  WEIGHTED-1:0][           2:0] round_grant_q;  // first grant of a round
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] round_left_q;  // credit after the first grant

  // ELIGIBILITY STAGE
  logic [NUM_QUEUES-1:0]                 ready_q;
  logic [   CLASSES-1:0][NUM_QUEUES-1:0] class_mask_q;

  // CLASS STAGE
  logic [NUM_QUEUES-1:0]                 ready_d_q;
  logic [   CLASSES-1:0][NUM_QUEUES-1:0] class_mask_d_q;
  logic [   CLASSES-1:0]                 class_any_q;

  // PICK STAGE
  logic                                  wrr_mode_q;
  logic [           2:0]                 class_pick;
  logic                                  credit_reload;
  logic                                  class_wait;  // chosen class may not pick yet
  logic [  WEIGHTED-1:0][           2:0] flight_q;  // grants of the class not yet refunded
  logic [  WEIGHTED-1:0]                 flight_any;
  logic [  WEIGHTED-1:0]                 flight_up;
  logic [  WEIGHTED-1:0]                 flight_down;
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] credit_q;
  logic [  WEIGHTED-1:0]                 credit_any;
  logic [  WEIGHTED-1:0][           2:0] credit_grant;  // grant size on the credit left
  logic [  WEIGHTED-1:0][           2:0] refund;
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] credit_kept;
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] credit_spent;
  logic [  WEIGHTED-1:0]                 credit_load;
  logic [  WEIGHTED-1:0][  CREDIT_W-1:0] credit_next;
  logic [   CLASSES-1:0][     QID_W-1:0] last_q;
  logic [NUM_QUEUES-1:0]                 request;
  logic                                  pick_valid;
  logic [     QID_W-1:0]                 pick_index;
  logic [           2:0]                 pick_limit;
  logic                                  take;
  logic                                  winner_valid_q;
  logic [     QID_W-1:0]                 winner_index_q;
  logic [           2:0]                 winner_class_q;
  logic [           2:0]                 winner_limit_q;

  // ROUND SETTINGS
  // Registered, because CC.AMS, the weights and the burst come from other
  // units and the credit path has no time for their logic. A new setting
  // takes effect a cycle late, and a new weight at the next round.
  assign weight = {weight_low, weight_medium, weight_high};

  assign burst_limit = (burst >= 3'd2) ? 3'(MAX_BURST) : (3'd1 << burst);
  assign burst_less = 8'(burst_limit - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_mode_q     <= 1'b0;
      burst_limit_q  <= 3'd1;
      round_credit_q <= {WEIGHTED{CREDIT_W'(1)}};
      round_grant_q  <= {WEIGHTED{3'd1}};
      round_left_q   <= '0;
    end else begin
      wrr_mode_q    <= (ams == 3'b001);
      burst_limit_q <= burst_limit;
      for (int w = 0; w < WEIGHTED; w++) begin
        round_credit_q[w] <= CREDIT_W'(weight[w]) + 1'b1;
        if (weight[w] >= burst_less) begin
          round_grant_q[w] <= burst_limit;
          round_left_q[w]  <= CREDIT_W'(weight[w] - burst_less);
        end else begin
          round_grant_q[w] <= 3'(weight[w]) + 1'b1;
          round_left_q[w]  <= '0;
        end
      end
    end
  end

  // ELIGIBILITY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= '0;
      class_mask_q <= '0;
    end else begin
      ready_q <= grant_enable ? sq_ready : '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        class_mask_q[CLASS_ADMIN][q]  <= (q == 0);
        class_mask_q[CLASS_URGENT][q] <= (q != 0) && (sq_prio[q] == PRIO_URGENT);
        class_mask_q[CLASS_HIGH][q]   <= (q != 0) && (sq_prio[q] == PRIO_HIGH);
        class_mask_q[CLASS_MEDIUM][q] <= (q != 0) && (sq_prio[q] == PRIO_MEDIUM);
        class_mask_q[CLASS_LOW][q]    <= (q != 0) && (sq_prio[q] == 2'b11);
        class_mask_q[CLASS_ALL][q]    <= 1'b1;
      end
    end
  end

  // CLASS OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_d_q      <= '0;
      class_mask_d_q <= '0;
      class_any_q    <= '0;
    end else begin
      ready_d_q      <= ready_q;
      class_mask_d_q <= class_mask_q;
      for (int c = 0; c < CLASSES; c++) begin
        class_any_q[c] <= |(ready_q & class_mask_q[c]);
      end
    end
  end

  // GRANTS IN FLIGHT
  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      flight_up[w]   = take && (class_pick == CLASS_HIGH + 3'(w));
      flight_down[w] = refund_valid && (refund_class == CLASS_HIGH + 3'(w));
      flight_any[w]  = (flight_q[w] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (clear) begin
      flight_q <= '0;
    end else begin
      for (int w = 0; w < WEIGHTED; w++) begin
        if (flight_up[w] && !flight_down[w]) begin
          flight_q[w] <= flight_q[w] + 1'b1;
        end else if (!flight_up[w] && flight_down[w]) begin
          flight_q[w] <= flight_q[w] - 1'b1;
        end
      end
    end
  end

  // CLASS CHOICE
  // Admin, then urgent, go first. High, medium and low share the rest by
  // weight, and every credit is reloaded once no waiting class has any left.
  // A grant still in the pipeline may refund part of its credit, so the
  // reload waits until every grant has left it.
  //
  // A ready class whose credit is spent holds the pick while a grant of its
  // own is in flight, because that grant may still hand credit back (its SQ
  // ran short of the lagging ready flag, or tags or CQ room ran out). Moving
  // on would serve the next class and then return to this one in the same
  // round.
  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      credit_any[w] = (credit_q[w] != '0);
    end
  end

  always_comb begin
    class_pick    = CLASS_ALL;
    credit_reload = 1'b0;
    class_wait    = 1'b0;
    if (wrr_mode_q) begin
      if (class_any_q[CLASS_ADMIN]) begin
        class_pick = CLASS_ADMIN;
      end else if (class_any_q[CLASS_URGENT]) begin
        class_pick = CLASS_URGENT;
      end else if (class_any_q[CLASS_HIGH] && (credit_any[0] || flight_any[0])) begin
        class_pick = CLASS_HIGH;
        class_wait = !credit_any[0];
      end else if (class_any_q[CLASS_MEDIUM] && (credit_any[1] || flight_any[1])) begin
        class_pick = CLASS_MEDIUM;
        class_wait = !credit_any[1];
      end else if (class_any_q[CLASS_LOW] && (credit_any[2] || flight_any[2])) begin
        class_pick = CLASS_LOW;
        class_wait = !credit_any[2];
      end else begin
        credit_reload = !grant_pending && !winner_valid_q;
        class_wait    = !credit_reload;
        if (class_any_q[CLASS_HIGH]) begin
          class_pick = CLASS_HIGH;
        end else if (class_any_q[CLASS_MEDIUM]) begin
          class_pick = CLASS_MEDIUM;
        end else begin
          class_pick = CLASS_LOW;
        end
      end
    end
  end

  assign request = class_wait ? '0 : ready_d_q & class_mask_d_q[class_pick] & ~busy;

  sm_queue_rr #(
      .N(NUM_QUEUES)
  ) u_pick (
      .request(request),
      .last   (last_q[class_pick]),
      .valid  (pick_valid),
      .index  (pick_index)
  );

  // GRANT SIZE
  // A weighted grant fetches at most the credit its class has left, which
  // already counts every grant picked before it.
  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      credit_grant[w] = (credit_q[w] >= CREDIT_W'(burst_limit_q)) ? burst_limit_q : credit_q[w][2:0];
    end
  end

  always_comb begin
    pick_limit = burst_limit_q;
    for (int w = 0; w < WEIGHTED; w++) begin
      if (class_pick == CLASS_HIGH + 3'(w)) begin
        pick_limit = credit_reload ? round_grant_q[w] : credit_grant[w];
      end
    end
  end

  assign take = advance && pick_valid && grant_enable && !clear;

  // WINNER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_valid_q <= 1'b0;
      winner_index_q <= '0;
      winner_class_q <= CLASS_ALL;
      winner_limit_q <= '0;
      last_q         <= '0;
    end else if (clear) begin
      winner_valid_q <= 1'b0;
      last_q         <= '0;
    end else if (advance) begin
      winner_valid_q <= take;
      winner_index_q <= pick_index;
      winner_class_q <= class_pick;
      winner_limit_q <= pick_limit;
      if (take) begin
        last_q[class_pick] <= pick_index;
      end
    end
  end

  assign winner_valid = winner_valid_q;
  assign winner_index = winner_index_q;
  assign winner_class = winner_class_q;
  assign winner_limit = winner_limit_q;

  // CLASS CREDITS
  // The pick charges its class the whole grant. The fetch stage refunds what
  // the grant could not take (tags, CQ room, SQ entries) before the round
  // can end, so a class never fetches more than its weight + 1 in a round.
  // A disabled controller holds every credit and grant count at zero, so the
  // first weighted grant after the enable starts a round at the weights then
  // in force. The fetch pipeline drains before the disable ends, and a refund
  // that still arrived while disabled would be dropped.
  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      refund[w] = (refund_valid && (refund_class == CLASS_HIGH + 3'(w))) ? refund_count : '0;
      credit_kept[w] = credit_q[w] + CREDIT_W'(refund[w]);
      credit_spent[w] = credit_q[w] + CREDIT_W'(refund[w]) - CREDIT_W'(credit_grant[w]);
      credit_load[w] = (take && (credit_reload || (class_pick == CLASS_HIGH + 3'(w)))) || (refund[w] != '0);
      if (take && credit_reload) begin
        credit_next[w] = (class_pick == CLASS_HIGH + 3'(w)) ? round_left_q[w] : round_credit_q[w];
      end else if (take && (class_pick == CLASS_HIGH + 3'(w))) begin
        credit_next[w] = credit_spent[w];
      end else begin
        credit_next[w] = credit_kept[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (clear) begin
      credit_q <= '0;
    end else begin
      for (int w = 0; w < WEIGHTED; w++) begin
        if (credit_load[w]) begin
          credit_q[w] <= credit_next[w];
        end
      end
    end
  end

endmodule
