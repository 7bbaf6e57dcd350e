// Interrupt coalescing and MSI-X message requests per vector.
module sm_queue_irq
  import sm_pkg::*;
#(
    localparam int COUNT_W = 8,
    localparam int OWED_W  = 8,
    localparam int TICK_W  = $clog2(COAL_TICK_CYCLES)
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input sm_coal_cfg_t coal,
    input logic [NUM_VECTORS-1:0] coal_off,  // CD per vector
    input logic flush,  // signal every count now and coalesce nothing
    input logic [NUM_VECTORS-1:0] vector_mask,  // MSI-X vector control mask bits
    input logic function_mask,  // MSI-X function mask

    // ACKNOWLEDGED COMPLETIONS
    input logic             done_valid,  // CQE write acknowledged on a queue with interrupts
    input logic [VEC_W-1:0] done_vector,

    // REQUESTS TO THE MSI-X LOGIC
    output logic                   queue_regs_irq_valid,
    output logic [      VEC_W-1:0] queue_regs_irq_vector,
    input  logic                   regs_queue_irq_ready,
    output logic [NUM_VECTORS-1:0] pending,                // MSI-X pending bits
    output logic                   idle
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
  // Every acknowledged completion is counted, so the messages a vector owes
  // follow from its completions alone and never from host port timing.
  logic [NUM_VECTORS-1:0]              masked;
  logic [NUM_VECTORS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_VECTORS-1:0][COUNT_W-1:0] ticks_q;  // ticks left before the timer fires
  logic [NUM_VECTORS-1:0]              coalesced;
  logic [NUM_VECTORS-1:0]              counted;
  logic [NUM_VECTORS-1:0]              fire;
  logic [NUM_VECTORS-1:0]              timer_fire;
  logic                                time_off;

  assign time_off = (coal.time_100us == '0);

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      masked[v] = vector_mask[v] || function_mask;
      coalesced[v] = (v != 0) && !coal_off[v] && !time_off && !flush;
      counted[v] = done_hit_q[v];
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

  // OWED MESSAGES AND PENDING BITS
  // An unmasked vector keeps a count of the messages it owes. A masked one
  // owes none: what it would owe sets its pending bit, and an unmask turns a
  // set bit into exactly one owed message. The MSI-X logic reads the same
  // mask flops, so a request it takes on a masked vector is dropped there
  // and sets the bit here in the same cycle.
  logic [NUM_VECTORS-1:0][OWED_W-1:0] owed_q;
  logic [NUM_VECTORS-1:0]             pending_q;
  logic [NUM_VECTORS-1:0]             requesting;
  logic [NUM_VECTORS-1:0]             loaded;
  logic [NUM_VECTORS-1:0]             bounced;
  logic [NUM_VECTORS-1:0][  OWED_W:0] owed_sum;

  logic                               irq_valid_q;
  logic [      VEC_W-1:0]             irq_vector_q;
  logic [      VEC_W-1:0]             irq_last_q;
  logic                               irq_pick_valid;
  logic [      VEC_W-1:0]             irq_pick;
  logic                               irq_load;
  logic                               irq_take;

  assign irq_take = irq_valid_q && regs_queue_irq_ready;

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      requesting[v] = (owed_q[v] != '0) && !masked[v];
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      loaded[v] = irq_load && (irq_pick == VEC_W'(v));
      bounced[v] = irq_take && (irq_vector_q == VEC_W'(v)) && masked[v];
      owed_sum[v] = {1'b0, owed_q[v]} + (OWED_W + 1)'(fire[v]) + (OWED_W + 1)'(pending_q[v])
                  - (OWED_W + 1)'(loaded[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (masked[v]) begin
          owed_q[v]    <= '0;
          pending_q[v] <= pending_q[v] || fire[v] || (owed_q[v] != '0) || bounced[v];
        end else begin
          owed_q[v]    <= owed_sum[v][OWED_W] ? '1 : owed_sum[v][OWED_W-1:0];
          pending_q[v] <= 1'b0;
        end
      end
    end
  end

  assign pending = pending_q;

  // REQUEST PICK
  sm_queue_rr #(
      .N(NUM_VECTORS)
  ) u_pick (
      .request(requesting),
      .last   (irq_last_q),
      .valid  (irq_pick_valid),
      .index  (irq_pick)
  );

  assign irq_load = irq_pick_valid && (!irq_valid_q || regs_queue_irq_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_valid_q  <= 1'b0;
      irq_vector_q <= '0;
      irq_last_q   <= '0;
    end else begin
      if (irq_load) begin
        irq_vector_q <= irq_pick;
        irq_last_q   <= irq_pick;
      end
      if (irq_load) begin
        irq_valid_q <= 1'b1;
      end else if (regs_queue_irq_ready) begin
        irq_valid_q <= 1'b0;
      end
    end
  end

  assign queue_regs_irq_valid = irq_valid_q;
  assign queue_regs_irq_vector = irq_vector_q;

  // Counts waiting for their threshold or timer, and pending bits of masked
  // vectors, do not hold the unit busy.
  assign idle = (done_hit_q == '0) && (owed_q == '0) && ((pending_q & ~masked) == '0) && !irq_valid_q;

endmodule
