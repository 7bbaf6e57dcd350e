// Decoder stage one: odd syndromes of a codeword taken 64 bits a beat.
module sm_bch_syndrome
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
#(
    parameter  int DATA_SLOTS = 4,
    localparam int BUF_SLOT_W = $clog2(DATA_SLOTS),
    localparam int BUF_ADDR_W = BUF_SLOT_W + $clog2(DATA_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // codeword intake from the channel arbiter
    input  logic               arb_syn_start,      // a channel is granted, only while syn_arb_idle
    output logic               syn_arb_idle,
    output logic               syn_arb_receiving,
    input  logic               arb_syn_valid,
    input  logic        [63:0] arb_syn_data,
    input  sm_cw_meta_t        arb_syn_meta,
    output logic               syn_arb_ready,

    // data buffer write and slot return
    output logic                  syn_buf_wr_en,
    output logic [BUF_ADDR_W-1:0] syn_buf_wr_addr,
    output logic [          63:0] syn_buf_wr_data,
    input  logic                  out_syn_slot_release,

    // odd syndromes, each multiplied by alpha^(16 i)
    output logic                                   syn_bm_valid,
    input  logic                                   bm_syn_ready,
    input  logic                                   bm_syn_ready_next,
    output logic        [     BCH_T-1:0][GF_M-1:0] syn_bm_odd,
    output sm_cw_meta_t                            syn_bm_meta,
    output logic        [BUF_SLOT_W-1:0]           syn_bm_slot
);

  localparam int BEAT_W = $clog2(CW_BEATS);
  localparam int DATA_BEAT_W = $clog2(DATA_BEATS);
  localparam int SLOT_COUNT_W = $clog2(DATA_SLOTS + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(CW_BEATS - 1);

  typedef struct packed {
    sm_cw_meta_t           meta;
    logic [BUF_SLOT_W-1:0] slot;
  } syn_context_t;

  logic                                      receiving_q;
  logic         [      BEAT_W-1:0]           beat_count_q;
  logic         [  BUF_SLOT_W-1:0]           write_slot_q;
  logic         [SLOT_COUNT_W-1:0]           slots_used_q;
  logic                                      advance;
  logic                                      accept;
  logic                                      ready_q;
  logic                                      receiving_next;
  logic                                      vec_valid_s2_next;
  logic                                      vec_last_s2_next;
  logic                                      raw_valid_next;
  logic                                      ready_next;

  logic                                      beat_valid_s1_q;
  logic         [            63:0]           beat_data_s1_q;
  logic         [      BEAT_W-1:0]           beat_index_s1_q;
  logic                                      beat_first_s1_q;
  logic                                      beat_last_s1_q;
  syn_context_t                              beat_context_s1_q;
  logic         [            63:0]           beat_coeff_s1;

  logic                                      vec_valid_s2_q;
  logic         [       BCH_T-1:0][GF_M-1:0] vec_s2_q;
  logic                                      vec_first_s2_q;
  logic                                      vec_last_s2_q;
  syn_context_t                              vec_context_s2_q;
  logic         [       BCH_T-1:0][GF_M-1:0] beat_vec_s1;

  logic         [       BCH_T-1:0][GF_M-1:0] acc_q;
  logic         [       BCH_T-1:0][GF_M-1:0] acc_next;
  logic                                      raw_valid_q;
  logic         [       BCH_T-1:0][GF_M-1:0] raw_q;
  syn_context_t                              raw_context_q;

  // The last beat of a codeword waits in stage two while the previous
  // result is still unclaimed, and every stage behind it waits too.
  assign advance = !(vec_valid_s2_q && vec_last_s2_q && raw_valid_q && !bm_syn_ready);
  assign accept = arb_syn_valid && ready_q;

  assign syn_arb_ready = ready_q;
  assign syn_arb_receiving = receiving_q;
  assign syn_arb_idle = !receiving_q && (slots_used_q != SLOT_COUNT_W'(DATA_SLOTS));

  // INTAKE READY
  // The ready leaves the decoder from a flop, loaded with the next cycle's
  // receiving_q && advance, because advance is the enable of every stage
  // and far too late for a port.
  assign receiving_next    = arb_syn_start
                             || (receiving_q && !(accept && (beat_count_q == LAST_BEAT)));
  assign vec_valid_s2_next = advance ? beat_valid_s1_q : vec_valid_s2_q;
  assign vec_last_s2_next = (advance && beat_valid_s1_q) ? beat_last_s1_q : vec_last_s2_q;
  assign raw_valid_next    = (advance && vec_valid_s2_q && vec_last_s2_q)
                             || (raw_valid_q && !bm_syn_ready);
  assign ready_next        = receiving_next
                             && !(vec_valid_s2_next && vec_last_s2_next && raw_valid_next
                                  && !bm_syn_ready_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // INTAKE CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receiving_q  <= 1'b0;
      beat_count_q <= '0;
      write_slot_q <= '0;
    end else if (arb_syn_start) begin
      receiving_q  <= 1'b1;
      beat_count_q <= '0;
    end else if (accept) begin
      if (beat_count_q == LAST_BEAT) begin
        receiving_q  <= 1'b0;
        beat_count_q <= '0;
        write_slot_q <= write_slot_q + 1'b1;
      end else begin
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  // DATA SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else if (arb_syn_start != out_syn_slot_release) begin
      slots_used_q <= arb_syn_start ? slots_used_q + 1'b1 : slots_used_q - 1'b1;
    end
  end

  // STAGE 1: BEAT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1_q <= 1'b0;
    end else if (advance) begin
      beat_valid_s1_q <= accept;
    end
  end

  // The beat fields load on every advance and count only with the valid
  // flag, so the intake valid drives a few control flops and not the wide
  // enable of the beat register, which is the late input path.
  always_ff @(posedge clk) begin
    if (advance) begin
      beat_data_s1_q         <= arb_syn_data;
      beat_index_s1_q        <= beat_count_q;
      beat_first_s1_q        <= (beat_count_q == '0);
      beat_last_s1_q         <= (beat_count_q == LAST_BEAT);
      beat_context_s1_q.meta <= arb_syn_meta;
      beat_context_s1_q.slot <= write_slot_q;
    end
  end

  assign syn_buf_wr_en   = beat_valid_s1_q && advance && (beat_index_s1_q < BEAT_W'(DATA_BEATS));
  assign syn_buf_wr_addr = {beat_context_s1_q.slot, beat_index_s1_q[DATA_BEAT_W-1:0]};
  assign syn_buf_wr_data = beat_data_s1_q;

  // Byte 0 of a beat holds its highest coefficients, so the coefficient
  // vector is the beat with its bytes reversed. The last beat carries six
  // bytes and its two absent ones count as zero.
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      beat_coeff_s1[8*lane+:8] = beat_data_s1_q[8*(7-lane)+:8];
    end
    if (beat_last_s1_q) begin
      beat_coeff_s1[PAD_BITS-1:0] = '0;
    end
  end

  always_comb begin
    for (int i = 0; i < BCH_T; i++) begin
      for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
        beat_vec_s1[i][bit_index] = ^(beat_coeff_s1 & SYN_IN_MASK[i][bit_index]);
      end
    end
  end

  // STAGE 2: BEAT CONTRIBUTION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_s2_q <= 1'b0;
    end else if (advance) begin
      vec_valid_s2_q <= beat_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && beat_valid_s1_q) begin
      vec_s2_q         <= beat_vec_s1;
      vec_first_s2_q   <= beat_first_s1_q;
      vec_last_s2_q    <= beat_last_s1_q;
      vec_context_s2_q <= beat_context_s1_q;
    end
  end

  // STAGE 3: HORNER ACCUMULATION
  always_comb begin
    for (int i = 0; i < BCH_T; i++) begin
      for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
        acc_next[i][bit_index] = vec_s2_q[i][bit_index]
                                 ^ (!vec_first_s2_q && ^(acc_q[i] & SYN_STEP_MASK[i][bit_index]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && vec_valid_s2_q && !vec_last_s2_q) begin
      acc_q <= acc_next;
    end
  end

  // RESULT TO BERLEKAMP-MASSEY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
    end else if (advance && vec_valid_s2_q && vec_last_s2_q) begin
      raw_valid_q <= 1'b1;
    end else if (bm_syn_ready) begin
      raw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && vec_valid_s2_q && vec_last_s2_q) begin
      raw_q         <= acc_next;
      raw_context_q <= vec_context_s2_q;
    end
  end

  assign syn_bm_valid = raw_valid_q;
  assign syn_bm_odd   = raw_q;
  assign syn_bm_meta  = raw_context_q.meta;
  assign syn_bm_slot  = raw_context_q.slot;

endmodule
