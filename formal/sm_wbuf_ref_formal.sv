// Proof harness of the slot reference counts, watching one slot.
module sm_wbuf_ref_formal
  import sm_pkg::*;
#(
    localparam int DELTA_W = 3
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                      init_valid,
    input logic        [ SLOT_W-1:0] init_slot,
    input logic                      update_valid,
    input logic        [ SLOT_W-1:0] update_slot,
    input logic signed [DELTA_W-1:0] update_delta,
    input logic        [ SLOT_W-1:0] watch_choice
);

  localparam int COUNT_W = SLOT_W + 1;
  localparam logic signed [DELTA_W-1:0] DELTA_RESERVE = 3'sd2;  // residency and fill
  localparam logic signed [DELTA_W-1:0] DELTA_TAKE = 3'sd1;
  localparam logic signed [DELTA_W-1:0] DELTA_DROP = -3'sd1;

  // RESET AND WATCHED SLOT
  // The harness resets the unit in the first step only. The watched slot is
  // chosen freely in that step and then held.
  logic              first_q = 1'b1;
  logic              rst_n;
  logic [SLOT_W-1:0] watch_slot;
  logic [SLOT_W-1:0] watch_slot_q;

  always_ff @(posedge clk) begin
    first_q      <= 1'b0;
    watch_slot_q <= watch_slot;
  end

  assign rst_n      = !first_q;
  assign watch_slot = first_q ? watch_choice : watch_slot_q;

  // UNIT
  logic              free_valid;
  logic [SLOT_W-1:0] free_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              busy;  // not part of the proof
  /* verilator lint_on UNUSEDSIGNAL */
  logic              underflow;
  logic              overflow;

  sm_wbuf_ref u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (init_valid),
      .init_slot   (init_slot),
      .update_valid(update_valid),
      .update_slot (update_slot),
      .update_delta(update_delta),
      .free_valid  (free_valid),
      .free_slot   (free_slot),
      .busy        (busy),
      .underflow   (underflow),
      .overflow    (overflow)
  );

  // SHADOW OF THE WATCHED SLOT
  // The shadow count holds every update already presented, so it leads the
  // unit's pipeline by one stage.
  logic                      watch_init;
  logic                      watch_update;
  logic                      watch_freed;
  logic                      swept_q;  // initial sweep has written the slot
  logic                      listed_q;  // slot sits in the free list
  logic                      started_q;  // first update seen, the sweep is over
  logic        [COUNT_W-1:0] count_q;
  logic        [COUNT_W-1:0] count_next;
  logic                      last_watch_q;
  logic signed [DELTA_W-1:0] last_delta_q;
  logic                      last_valid_q;
  logic                      expect_free_q;
  logic                      expect_free_qq;

  assign watch_init   = init_valid && (init_slot == watch_slot);
  assign watch_update = update_valid && (update_slot == watch_slot);
  assign watch_freed  = free_valid && (free_slot == watch_slot);

  always_comb begin
    count_next = count_q;
    case (update_delta)
      DELTA_RESERVE: count_next = count_q + COUNT_W'(2);
      DELTA_TAKE:    count_next = count_q + COUNT_W'(1);
      default:       count_next = count_q - COUNT_W'(1);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept_q        <= 1'b0;
      listed_q       <= 1'b0;
      started_q      <= 1'b0;
      count_q        <= '0;
      last_watch_q   <= 1'b0;
      last_valid_q   <= 1'b0;
      last_delta_q   <= '0;
      expect_free_q  <= 1'b0;
      expect_free_qq <= 1'b0;
    end else begin
      if (watch_init) begin
        swept_q  <= 1'b1;
        listed_q <= 1'b1;
        count_q  <= '0;
      end
      if (update_valid) begin
        started_q <= 1'b1;
      end
      if (watch_update) begin
        count_q <= count_next;
      end
      if (watch_update && (update_delta == DELTA_RESERVE)) begin
        listed_q <= 1'b0;
      end else if (watch_freed) begin
        listed_q <= 1'b1;
      end
      last_watch_q   <= watch_update;
      last_valid_q   <= update_valid;
      last_delta_q   <= update_delta;
      expect_free_q  <= watch_update && (update_delta == DELTA_DROP) && (count_q == COUNT_W'(1));
      expect_free_qq <= expect_free_q;
    end
  end

  // INPUT CONTRACT
  // The sweep runs alone before the first update. A slot is reserved only
  // from the free list, and references are taken or dropped only on a slot
  // that holds one. Counts stay below the counter's range.
  always_comb begin
    if (rst_n) begin
      assume (!(init_valid && (update_valid || started_q)));
      if (update_valid) begin
        assume ((update_delta == DELTA_RESERVE) || (update_delta == DELTA_TAKE) || (update_delta == DELTA_DROP));
      end
      if (watch_update) begin
        assume (swept_q);
        if (update_delta == DELTA_RESERVE) begin
          assume (listed_q && (count_q == '0));
        end else begin
          assume (count_q != '0);
        end
        assume (count_q < {COUNT_W{1'b1}} - COUNT_W'(1));
      end
    end
  end

  // FREED SLOTS
  always_comb begin
    if (rst_n) begin
      assert (watch_freed == expect_free_qq);
      if (watch_freed) begin
        assert (count_q == '0);
        assert (!listed_q);
      end

      // A listed slot holds no reference, and neither does one on its way
      // to the list.
      if (listed_q || expect_free_q || expect_free_qq) begin
        assert (swept_q && (count_q == '0));
      end
      if (expect_free_q || expect_free_qq) begin
        assert (!listed_q);
      end
    end
  end

  // COUNT
  // The stored count, or the value being written back, equals the shadow.
  always_comb begin
    if (rst_n && swept_q) begin
      if (last_watch_q) begin
        assert (u_dut.new_count == count_q);
        assert (u_dut.u_count_ram.g_model.mem[watch_slot] == count_q - COUNT_W'(last_delta_q));
      end else begin
        assert (u_dut.u_count_ram.g_model.mem[watch_slot] == count_q);
      end
      assert (!(last_watch_q && last_valid_q && (underflow || overflow)));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (watch_freed && started_q);
      cover (last_watch_q && watch_update && (update_delta == DELTA_DROP) && (count_q == COUNT_W'(1)));
    end
  end

endmodule
