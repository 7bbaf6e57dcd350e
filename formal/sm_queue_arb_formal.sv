// Proof harness of the weighted round robin credits: grant sizes, refunds and the round budget.
module sm_queue_arb_formal
  import sm_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input logic                       clear,
    input logic [           2:0]      ams,
    input logic [           7:0]      weight_high,
    input logic [           7:0]      weight_medium,
    input logic [           7:0]      weight_low,
    input logic [           2:0]      burst,
    input logic [NUM_QUEUES-1:0]      sq_ready,
    input logic [NUM_QUEUES-1:0][1:0] sq_prio,
    input logic [NUM_QUEUES-1:0]      busy,
    input logic                       grant_enable,
    input logic                       advance,
    input logic [           2:0]      fetched         // entries the sizing stage takes
);

  localparam logic [2:0] CLASS_HIGH = 3'd2;
  localparam logic [2:0] CLASS_LOW = 3'd4;
  localparam int WEIGHTED = 3;

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // UNIT
  logic             grant_pending;
  logic             refund_valid;
  logic [      2:0] refund_class;
  logic [      2:0] refund_count;
  logic             winner_valid;
  logic [QID_W-1:0] winner_index;
  logic [      2:0] winner_class;
  logic [      2:0] winner_limit;

  sm_queue_arb u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .ams          (ams),
      .weight_high  (weight_high),
      .weight_medium(weight_medium),
      .weight_low   (weight_low),
      .burst        (burst),
      .sq_ready     (sq_ready),
      .sq_prio      (sq_prio),
      .busy         (busy),
      .grant_enable (grant_enable),
      .advance      (advance),
      .grant_pending(grant_pending),
      .refund_valid (refund_valid),
      .refund_class (refund_class),
      .refund_count (refund_count),
      .winner_valid (winner_valid),
      .winner_index (winner_index),
      .winner_class (winner_class),
      .winner_limit (winner_limit)
  );

  // FETCH STAGES
  // The context and sizing stages of the fetch pipeline, moved by advance.
  // The sizing stage takes any number of entries up to its grant, which
  // covers every tag, CQ room and SQ limit, and refunds the rest.
  logic       ctx_valid_q;
  logic [2:0] ctx_class_q;
  logic [2:0] ctx_grant_q;
  logic       size_valid_q;
  logic [2:0] size_class_q;
  logic [2:0] size_grant_q;
  logic       retire;
  logic       refund_valid_q;
  logic [2:0] refund_class_q;
  logic [2:0] refund_count_q;
  logic [2:0] taken_q;

  // The controller is disabled only once the fetch stages are empty.
  always_comb begin
    assume (fetched <= size_grant_q);
    assume (!clear || (!winner_valid && !grant_pending));
  end

  assign retire = advance && size_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q    <= 1'b0;
      size_valid_q   <= 1'b0;
      refund_valid_q <= 1'b0;
    end else begin
      if (advance) begin
        ctx_valid_q  <= winner_valid;
        size_valid_q <= ctx_valid_q;
      end
      refund_valid_q <= retire;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ctx_class_q  <= winner_class;
      ctx_grant_q  <= winner_limit;
      size_class_q <= ctx_class_q;
      size_grant_q <= ctx_grant_q;
    end
    if (retire) begin
      refund_class_q <= size_class_q;
      refund_count_q <= size_grant_q - fetched;
      taken_q        <= fetched;
    end
  end

  assign grant_pending = ctx_valid_q || size_valid_q || refund_valid_q;
  assign refund_valid  = refund_valid_q;
  assign refund_class  = refund_class_q;
  assign refund_count  = refund_count_q;

  // ROUND SHADOW
  // Entries fetched in the round, entries reserved by grants in the fetch
  // stages and the credit left add up to weight + 1 of the weight the round
  // started with.
  logic [WEIGHTED-1:0][7:0] weight_q;
  logic [WEIGHTED-1:0][8:0] budget_q;
  logic [WEIGHTED-1:0][8:0] used_q;
  logic [WEIGHTED-1:0][8:0] reserved_q;
  logic [WEIGHTED-1:0][8:0] staged;  // grants held by the stages
  logic [WEIGHTED-1:0][2:0] flights;  // and their number
  logic [WEIGHTED-1:0]      picked;
  logic [WEIGHTED-1:0]      passed;  // a lower class is picked
  logic [WEIGHTED-1:0]      retired;
  logic [         2:0]      burst_entries_q;
  logic                     cleared_q;  // no weighted grant since a clear

  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      picked[w] = u_dut.take && (u_dut.class_pick == CLASS_HIGH + 3'(w));
      retired[w] = refund_valid_q && (refund_class_q == CLASS_HIGH + 3'(w));
      staged[w] = ((winner_valid && (winner_class == CLASS_HIGH + 3'(w))) ? 9'(winner_limit) : '0)
                + ((ctx_valid_q && (ctx_class_q == CLASS_HIGH + 3'(w))) ? 9'(ctx_grant_q) : '0)
                + ((size_valid_q && (size_class_q == CLASS_HIGH + 3'(w))) ? 9'(size_grant_q) : '0)
                + (retired[w] ? 9'(refund_count_q) + 9'(taken_q) : '0);
      flights[w] = 3'(winner_valid && (winner_class == CLASS_HIGH + 3'(w)))
                 + 3'(ctx_valid_q && (ctx_class_q == CLASS_HIGH + 3'(w)))
                 + 3'(size_valid_q && (size_class_q == CLASS_HIGH + 3'(w)))
                 + 3'(retired[w]);
      passed[w] = u_dut.take && (u_dut.class_pick > CLASS_HIGH + 3'(w)) && (u_dut.class_pick <= CLASS_LOW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q        <= '0;
      burst_entries_q <= 3'd1;
      budget_q        <= '0;
      used_q          <= '0;
      reserved_q      <= '0;
      cleared_q       <= 1'b0;
    end else begin
      weight_q        <= {weight_low, weight_medium, weight_high};
      burst_entries_q <= (burst >= 3'd2) ? 3'd4 : (3'd1 << burst);
      if (clear) begin
        cleared_q <= 1'b1;
      end else if (|picked) begin
        cleared_q <= 1'b0;
      end
      for (int w = 0; w < WEIGHTED; w++) begin
        if (clear) begin
          budget_q[w] <= '0;
          used_q[w]   <= '0;
        end else if (u_dut.take && u_dut.credit_reload) begin
          budget_q[w] <= 9'(weight_q[w]) + 1'b1;
          used_q[w]   <= '0;
        end else if (retired[w]) begin
          used_q[w] <= used_q[w] + 9'(taken_q);
        end
        reserved_q[w] <= reserved_q[w] + (picked[w] ? 9'(u_dut.pick_limit) : '0)
                       - (retired[w] ? 9'(refund_count_q) + 9'(taken_q) : '0);
      end
    end
  end

  // PROPERTIES
  // A grant never passes min(4, 2^AB) or the credit its class has left, a
  // round starts only with no grant of it in the stages, no class fetches
  // more than weight + 1 entries in a round, and a ready class is passed over
  // only with no credit left and none to come back. The stage sums and
  // counts and the settings registers are helpers that let the induction
  // close. After a clear, no credit is left and the first weighted grant
  // starts a round.
  always_comb begin
    if (rst_n) begin
      if (cleared_q) begin
        assert ((u_dut.credit_q == '0) && (u_dut.flight_q == '0));
        if (|picked) begin
          assert (u_dut.credit_reload);
        end
      end
      assert (u_dut.burst_limit_q == burst_entries_q);
      for (int w = 0; w < WEIGHTED; w++) begin
        assert (u_dut.round_credit_q[w] == 9'(weight_q[w]) + 1'b1);
        assert (9'(u_dut.round_grant_q[w]) + u_dut.round_left_q[w] == u_dut.round_credit_q[w]);
        assert ((u_dut.round_grant_q[w] != '0) && (u_dut.round_grant_q[w] <= burst_entries_q));
        assert (reserved_q[w] == staged[w]);
        assert (10'(u_dut.credit_q[w]) + 10'(reserved_q[w]) + 10'(used_q[w]) == 10'(budget_q[w]));
        assert (used_q[w] <= budget_q[w]);
        assert (budget_q[w] <= 9'd256);
        assert (u_dut.flight_q[w] == flights[w]);
        if (passed[w] && u_dut.class_any_q[CLASS_HIGH+3'(w)]) begin
          assert ((u_dut.credit_q[w] == '0) && (reserved_q[w] == '0));
        end
        if (picked[w]) begin
          assert ((u_dut.pick_limit != '0) && (u_dut.pick_limit <= burst_entries_q));
          if (u_dut.credit_reload) begin
            assert (reserved_q[w] == '0);
            assert (9'(u_dut.pick_limit) <= 9'(weight_q[w]) + 1'b1);
          end else begin
            assert (9'(u_dut.pick_limit) <= u_dut.credit_q[w]);
          end
        end
      end
      if (winner_valid) begin
        assert (winner_limit != '0);
        assert ({1'b0, winner_index} < (QID_W + 1)'(NUM_QUEUES));
      end
    end
  end

`ifdef SM_FORMAL_COVER
  // A round ends after a refund and a new one starts.
  logic refunded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refunded_q <= 1'b0;
    end else if (|retired && (refund_count_q != '0)) begin
      refunded_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (refunded_q && u_dut.take && u_dut.credit_reload && (budget_q[0] != '0));
      cover (cleared_q && picked[0] && (weight_q[0] != '0));
    end
  end
`endif

endmodule
