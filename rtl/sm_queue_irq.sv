// Interrupt coalescing and MSI-X message requests per vector.
module sm_queue_irq
  import sm_pkg::*;
#(
    localparam int COUNT_W = 8,
    localparam int TICK_W  = $clog2(COAL_TICK_CYCLES)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input sm_coal_cfg_t                   coal,
    input logic         [NUM_VECTORS-1:0] coal_off,  // CD per vector
    input logic                           flush,     // signal every count now and coalesce nothing

    // ACKNOWLEDGED COMPLETIONS
    input logic             done_valid,  // CQE write acknowledged on a queue with interrupts
    input logic [VEC_W-1:0] done_vector,

    // REQUESTS TO THE MSI-X LOGIC
    output logic             queue_regs_irq_valid,
    output logic [VEC_W-1:0] queue_regs_irq_vector,
    input  logic             regs_queue_irq_ready,
    input  logic             msi_sent,               // a message left for the host port
    output logic             idle
);

  // TICK
  logic [TICK_W-1:0] tick_count_q;
  logic              tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_q       <= 1'b0;
    end else begin
      tick_q <= (tick_count_q == TICK_W'(COAL_TICK_CYCLES - 1));
      if (tick_count_q == TICK_W'(COAL_TICK_CYCLES - 1)) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end
  end

  // COMPLETION INTAKE
  logic [NUM_VECTORS-1:0] done_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hit_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        done_hit_q[v] <= done_valid && (done_vector == VEC_W'(v));
      end
    end
  end

  // COUNTS AND TIMERS
  // Each vector decides alone, so no lookup by vector number sits on the
  // path. A completion of a coalesced vector that meets a request not yet
  // sent is covered by it. Other vectors keep the older, shorter cover of a
  // request that stays here past the cycle, so that a burst of completions
  // on them gets about one message each.
  logic [NUM_VECTORS-1:0]              pending_q;  // request waiting for the MSI-X logic
  logic [NUM_VECTORS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_VECTORS-1:0][COUNT_W-1:0] ticks_q;  // ticks left before the timer fires
  logic [NUM_VECTORS-1:0]              unsent;
  logic [NUM_VECTORS-1:0]              waiting;  // request stays here past this cycle
  logic [NUM_VECTORS-1:0]              coalesced;
  logic [NUM_VECTORS-1:0]              counted;
  logic [NUM_VECTORS-1:0]              fire;
  logic [NUM_VECTORS-1:0]              timer_fire;
  logic                                time_off;

  assign time_off = (coal.time_100us == '0);

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      coalesced[v] = (v != 0) && !coal_off[v] && !time_off && !flush;
      counted[v] = done_hit_q[v] && !(coalesced[v] ? unsent[v] : waiting[v]);
      timer_fire[v] = tick_q && (count_q[v] != '0) && (ticks_q[v] == COUNT_W'(1));
      fire[v] = (counted[v] && (!coalesced[v] || (count_q[v] >= coal.threshold)))
             || timer_fire[v]
             || (flush && (count_q[v] != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ticks_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (fire[v]) begin
          count_q[v] <= '0;
        end else if (counted[v]) begin
          count_q[v] <= count_q[v] + 1'b1;
        end

        if (counted[v] && (count_q[v] == '0)) begin
          ticks_q[v] <= coal.time_100us;
        end else if (tick_q && (ticks_q[v] != '0)) begin
          ticks_q[v] <= ticks_q[v] - 1'b1;
        end
      end
    end
  end

  // REQUEST PICK
  logic             irq_valid_q;
  logic [VEC_W-1:0] irq_vector_q;
  logic [VEC_W-1:0] irq_last_q;
  logic             irq_pick_valid;
  logic [VEC_W-1:0] irq_pick;
  logic             irq_load;

  sm_queue_rr #(
      .N(NUM_VECTORS)
  ) u_pick (
      .request(pending_q),
      .last   (irq_last_q),
      .valid  (irq_pick_valid),
      .index  (irq_pick)
  );

  assign irq_load = irq_pick_valid && (!irq_valid_q || regs_queue_irq_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      irq_valid_q  <= 1'b0;
      irq_vector_q <= '0;
      irq_last_q   <= '0;
    end else begin
      if (irq_load) begin
        pending_q[irq_pick] <= 1'b0;
        irq_vector_q        <= irq_pick;
        irq_last_q          <= irq_pick;
      end
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (fire[v]) begin
          pending_q[v] <= 1'b1;
        end
      end
      if (irq_load) begin
        irq_valid_q <= 1'b1;
      end else if (regs_queue_irq_ready) begin
        irq_valid_q <= 1'b0;
      end
    end
  end

  assign queue_regs_irq_valid  = irq_valid_q;
  assign queue_regs_irq_vector = irq_vector_q;

  // REQUESTS NOT YET SENT
  // The MSI-X logic answers a masked request by setting the pending bit and
  // stays ready, and an unmasked one keeps it busy until the message leaves.
  // So a request whose take is followed by a busy cycle is sending until the
  // next message leaves. A busy cycle that is an unmask message instead only
  // covers completions that the pending bit covers already.
  logic             check_q;
  logic [VEC_W-1:0] check_vector_q;
  logic             sending_q;
  logic [VEC_W-1:0] sending_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q          <= 1'b0;
      check_vector_q   <= '0;
      sending_q        <= 1'b0;
      sending_vector_q <= '0;
    end else begin
      check_q <= irq_valid_q && regs_queue_irq_ready;
      if (irq_valid_q && regs_queue_irq_ready) begin
        check_vector_q <= irq_vector_q;
      end
      if (check_q && !regs_queue_irq_ready) begin
        sending_q        <= 1'b1;
        sending_vector_q <= check_vector_q;
      end else if (msi_sent) begin
        sending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      waiting[v] = pending_q[v] && !(irq_load && (irq_pick == VEC_W'(v)));
      unsent[v] = pending_q[v]
               || (irq_valid_q && (irq_vector_q == VEC_W'(v)))
               || (check_q && (check_vector_q == VEC_W'(v)))
               || (sending_q && (sending_vector_q == VEC_W'(v)));
    end
  end

  // Counts waiting for their threshold or timer do not hold the unit busy.
  assign idle = (done_hit_q == '0) && (pending_q == '0) && !irq_valid_q && !check_q && !sending_q;

endmodule
