// Proof harness of interrupt coalescing: counts, timers, owed messages and the mask.
module sm_queue_irq_formal
  import sm_pkg::*;
(
    input logic clk,

    // FREE ENVIRONMENT
    input sm_coal_cfg_t                   coal,
    input logic         [NUM_VECTORS-1:0] coal_off,
    input logic                           flush,
    input logic         [NUM_VECTORS-1:0] vector_mask,
    input logic                           function_mask,
    input logic                           done_valid,
    input logic         [      VEC_W-1:0] done_vector,
    input logic                           regs_queue_irq_ready
);

  localparam int OWED_W = 8;

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  always_comb begin
    assume ({1'b0, done_vector} < (VEC_W + 1)'(NUM_VECTORS));
  end

  // UNIT
  logic                   queue_regs_irq_valid;
  logic [      VEC_W-1:0] queue_regs_irq_vector;
  logic [NUM_VECTORS-1:0] pending;
  logic                   idle;

  sm_queue_irq u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .coal                 (coal),
      .coal_off             (coal_off),
      .flush                (flush),
      .vector_mask          (vector_mask),
      .function_mask        (function_mask),
      .done_valid           (done_valid),
      .done_vector          (done_vector),
      .queue_regs_irq_valid (queue_regs_irq_valid),
      .queue_regs_irq_vector(queue_regs_irq_vector),
      .regs_queue_irq_ready (regs_queue_irq_ready),
      .pending              (pending),
      .idle                 (idle)
  );

  // PAST VALUES
  logic                                 past_valid_q = 1'b0;
  logic [NUM_VECTORS-1:0]               past_counted_q;
  logic [            7:0]               past_threshold_q;
  logic                                 past_flush_q;
  logic                                 past_offer_q;  // request offered and not taken
  logic [      VEC_W-1:0]               past_vector_q;
  logic [NUM_VECTORS-1:0]               past_masked_q;
  logic [NUM_VECTORS-1:0]               past_fire_q;
  logic [NUM_VECTORS-1:0]               past_loaded_q;
  logic [NUM_VECTORS-1:0]               past_bounced_q;
  logic [NUM_VECTORS-1:0]               past_pending_q;
  logic [NUM_VECTORS-1:0][OWED_W-1:0]   past_owed_q;

  always_ff @(posedge clk) begin
    past_valid_q     <= rst_n;
    past_counted_q   <= u_dut.counted;
    past_threshold_q <= coal.threshold;
    past_flush_q     <= flush;
    past_offer_q     <= queue_regs_irq_valid && !regs_queue_irq_ready;
    past_vector_q    <= queue_regs_irq_vector;
    past_masked_q    <= u_dut.masked;
    past_fire_q      <= u_dut.fire;
    past_loaded_q    <= u_dut.loaded;
    past_bounced_q   <= u_dut.bounced;
    past_pending_q   <= pending;
    past_owed_q      <= u_dut.owed_q;
  end

  // PROPERTIES
  // A count stays below THR + 1 of its last completion and always has a
  // running timer, so no counted completion waits longer than its
  // aggregation time. An unmasked vector owes exactly the messages its
  // completions and its pending bit gave it, less those handed on. A masked
  // vector owes none and keeps every one in its pending bit, and no request
  // is loaded for it.
  always_comb begin
    if (rst_n) begin
      assert (u_dut.count_q[0] == '0);
      assert (!idle || (u_dut.owed_q == '0));
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (u_dut.count_q[v] != '0) begin
          assert (u_dut.ticks_q[v] != '0);
        end
        if (u_dut.owed_q[v] != '0) begin
          assert (!pending[v]);
        end
      end
    end
    if (rst_n && past_valid_q) begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (past_counted_q[v]) begin
          assert (u_dut.count_q[v] <= past_threshold_q);
        end
        if (past_masked_q[v]) begin
          assert (u_dut.owed_q[v] == '0);
          assert (!past_loaded_q[v]);
          assert (pending[v] == (past_pending_q[v] || past_fire_q[v] || (past_owed_q[v] != '0)
                                         || past_bounced_q[v]));
        end else begin
          assert (!pending[v]);
          if (past_owed_q[v] < OWED_W'(250)) begin
            assert ({1'b0, u_dut.owed_q[v]} == {1'b0, past_owed_q[v]} + (OWED_W + 1)'(past_fire_q[v])
                    + (OWED_W + 1)'(past_pending_q[v]) - (OWED_W + 1)'(past_loaded_q[v]));
          end
        end
      end
      if (past_flush_q) begin
        assert (u_dut.count_q == '0);
      end
      if (past_offer_q) begin
        assert (queue_regs_irq_valid && (queue_regs_irq_vector == past_vector_q));
      end
    end
  end

endmodule
