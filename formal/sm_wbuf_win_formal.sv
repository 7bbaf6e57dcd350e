// Proof harness of the lookup answers and reference updates of the buffer windows.
module sm_wbuf_win_formal
  import sm_pkg::*;
#(
    localparam int OPSLOT_ADDR_W = $clog2(NUM_OPS * SECTORS_PER_WL),
    localparam int DELTA_W       = 3
) (
    input logic clk,

    // FREE ENVIRONMENT
    input logic                               init_valid,
    input logic           [       SLOT_W-1:0] init_index,
    input logic                               hold,
    input logic                               lookup_valid,
    input sm_lookup_req_t                     lookup,
    input logic                               record_valid,
    input logic           [OPSLOT_ADDR_W-1:0] record_addr,
    input logic           [         OP_W-1:0] record_op,
    input logic           [         WL_W-1:0] record_wl,
    input logic           [       SLOT_W-1:0] record_slot,
    input logic                               attach_valid,
    input sm_window_t                         attach,
    input logic                               wbuf_event_valid,
    input sm_wbuf_event_t                     wbuf_event,
    input logic                               release_ready,
    input logic                               enc_slot_valid,
    input logic           [OPSLOT_ADDR_W-1:0] enc_slot_addr
);

  localparam logic signed [DELTA_W-1:0] DELTA_TAKE = 3'sd1;
  localparam logic signed [DELTA_W-1:0] DELTA_DROP = -3'sd1;
  localparam int OPEN_W = 4;

  // RESET
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // UNIT
  logic lookup_ready;
  logic lookup_rsp_valid;
  sm_lookup_rsp_t lookup_rsp;
  logic attach_ready;
  logic wbuf_event_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic release_valid;  // releases, encoder slots and op notices are not part of the proof
  sm_window_t release_window;
  logic ref_valid;
  logic [SLOT_W-1:0] ref_slot;
  logic signed [DELTA_W-1:0] ref_delta;
  logic enc_slot_ready;
  logic enc_slot_rsp_valid;
  logic [SLOT_W-1:0] enc_slot_rsp;
  logic op_done_valid;
  logic [OP_W-1:0] op_done;
  logic busy;
  logic pass_out_of_order;
  logic pass_foreign;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_wbuf_win u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_valid),
      .init_index        (init_index),
      .hold              (hold),
      .lookup_valid      (lookup_valid),
      .lookup            (lookup),
      .lookup_ready      (lookup_ready),
      .lookup_rsp_valid  (lookup_rsp_valid),
      .lookup_rsp        (lookup_rsp),
      .record_valid      (record_valid),
      .record_addr       (record_addr),
      .record_op         (record_op),
      .record_wl         (record_wl),
      .record_slot       (record_slot),
      .attach_valid      (attach_valid),
      .attach            (attach),
      .attach_ready      (attach_ready),
      .wbuf_event_valid  (wbuf_event_valid),
      .wbuf_event        (wbuf_event),
      .wbuf_event_ready  (wbuf_event_ready),
      .release_valid     (release_valid),
      .release_window    (release_window),
      .release_ready     (release_ready),
      .ref_valid         (ref_valid),
      .ref_slot          (ref_slot),
      .ref_delta         (ref_delta),
      .enc_slot_valid    (enc_slot_valid),
      .enc_slot_addr     (enc_slot_addr),
      .enc_slot_ready    (enc_slot_ready),
      .enc_slot_rsp_valid(enc_slot_rsp_valid),
      .enc_slot_rsp      (enc_slot_rsp),
      .op_done_valid     (op_done_valid),
      .op_done           (op_done),
      .busy              (busy),
      .pass_out_of_order (pass_out_of_order),
      .pass_foreign      (pass_foreign)
  );

  // LOOKUPS IN FLIGHT
  logic              lookup_take;
  logic [OPEN_W-1:0] open_q;

  assign lookup_take = lookup_valid && lookup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(lookup_take) - OPEN_W'(lookup_rsp_valid);
    end
  end

  // Every open lookup sits in the port slice, the input queue or one
  // pipeline stage.
  logic [OPEN_W-1:0] staged;

  assign staged = OPEN_W'(u_dut.u_lookup_skid.out_valid_q)
                + OPEN_W'(u_dut.u_lookup_skid.skid_valid_q)
                + OPEN_W'(u_dut.lookup_count)
                + OPEN_W'(u_dut.modify_valid_q && (u_dut.modify_q.kind == 3'd0))
                + OPEN_W'(u_dut.select_valid_q && (u_dut.select_kind_q == 3'd0))
                + OPEN_W'(lookup_rsp_valid);

  always_comb begin
    if (rst_n) begin
      assert (open_q == staged);
      assert (u_dut.lookup_count <= 2'd2);
      assert (!u_dut.u_lookup_skid.skid_valid_q || u_dut.u_lookup_skid.out_valid_q);
      assert (!u_dut.u_lookup_skid.skid_valid_q || !u_dut.u_lookup_skid.in_ready_q);
    end
  end

  // INPUT CONTRACT
  // Valid and payload hold until taken on every input with a ready.
  logic           lookup_wait_q;
  sm_lookup_req_t lookup_held_q;
  logic           attach_wait_q;
  sm_window_t     attach_held_q;
  logic           event_wait_q;
  sm_wbuf_event_t event_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_wait_q <= 1'b0;
      attach_wait_q <= 1'b0;
      event_wait_q  <= 1'b0;
    end else begin
      lookup_wait_q <= lookup_valid && !lookup_ready;
      attach_wait_q <= attach_valid && !attach_ready;
      event_wait_q  <= wbuf_event_valid && !wbuf_event_ready;
    end
    lookup_held_q <= lookup;
    attach_held_q <= attach;
    event_held_q  <= wbuf_event;
  end

  always_comb begin
    if (rst_n) begin
      if (lookup_wait_q) begin
        assume (lookup_valid && (lookup == lookup_held_q));
      end
      if (attach_wait_q) begin
        assume (attach_valid && (attach == attach_held_q));
      end
      if (event_wait_q) begin
        assume (wbuf_event_valid && (wbuf_event == event_held_q));
      end
    end
  end

  // ANSWERS AND UPDATES
  // A lookup answer carries a reference update exactly when it hits, for the
  // slot it names and by one. Every other update is a drop.
  always_comb begin
    if (rst_n) begin
      if (lookup_rsp_valid) begin
        assert (ref_valid == lookup_rsp.hit);
        assert (open_q != '0);
      end
      if (lookup_rsp_valid && lookup_rsp.hit) begin
        assert ((ref_slot == lookup_rsp.slot) && (ref_delta == DELTA_TAKE));
      end
      if (ref_valid && !lookup_rsp_valid) begin
        assert (ref_delta == DELTA_DROP);
      end
      if (ref_valid && (ref_delta == DELTA_TAKE)) begin
        assert (lookup_rsp_valid && lookup_rsp.hit);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (lookup_rsp_valid && lookup_rsp.hit);
      cover (lookup_rsp_valid && !lookup_rsp.hit);
    end
  end

endmodule
