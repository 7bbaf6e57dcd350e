// Decoder stage three: Chien search over 64 bit positions a cycle.
module sm_bch_chien
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
#(
    parameter  int DATA_SLOTS = 4,
    parameter  int MASK_SLOTS = 2,
    localparam int BUF_SLOT_W  = $clog2(DATA_SLOTS),
    localparam int MASK_SLOT_W = (MASK_SLOTS > 1) ? $clog2(MASK_SLOTS) : 1,
    localparam int MASK_ADDR_W = MASK_SLOT_W + $clog2(DATA_BEATS),
    localparam int DEGREE_W    = $clog2(2 * BCH_T)
) (
    input logic clk,
    input logic rst_n,

    // error locator from Berlekamp-Massey
    input  logic                                   bm_chien_valid,
    output logic                                   chien_bm_ready,
    input  logic        [       BCH_T:0][GF_M-1:0] bm_chien_locator,
    input  logic        [  DEGREE_W-1:0]           bm_chien_degree,
    input  sm_cw_meta_t                            bm_chien_meta,
    input  logic        [BUF_SLOT_W-1:0]           bm_chien_slot,

    // flip masks of the data beats
    output logic                   chien_mask_wr_en,
    output logic [MASK_ADDR_W-1:0] chien_mask_wr_addr,
    output logic [           63:0] chien_mask_wr_data,
    input  logic                   out_chien_mask_release,

    // verdict, one pulse a codeword
    output logic                          chien_out_valid,
    output sm_cw_meta_t                   chien_out_meta,
    output logic        [ BUF_SLOT_W-1:0] chien_out_slot,
    output logic        [MASK_SLOT_W-1:0] chien_out_mask_slot,
    output logic                          chien_out_uncorrectable,
    output logic        [            5:0] chien_out_corrected
);

  localparam int BEAT_W = $clog2(CW_BEATS);
  localparam int DATA_BEAT_W = $clog2(DATA_BEATS);
  localparam int MASK_COUNT_W = $clog2(MASK_SLOTS + 1);
  localparam int COUNT_W = $clog2(BCH_T + 1) + 1;  // a degree-40 locator has at most 40 roots
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(CW_BEATS - 1);
  localparam int SUM_GROUPS = 8;  // term copies, one per group of positions
  localparam int GROUP_POSITIONS = BEAT_BITS / SUM_GROUPS;

  typedef struct packed {
    sm_cw_meta_t            meta;
    logic [BUF_SLOT_W-1:0]  slot;
    logic [MASK_SLOT_W-1:0] mask_slot;
    logic [DEGREE_W-1:0]    degree;
  } chien_context_t;

  // stage 0: locator terms stepped one beat a cycle
  logic active_q;
  logic [BEAT_W-1:0] beat_q;
  (* keep *) logic [BCH_T-1:0][GF_M-1:0] term_q;  // term_q[j-1] = lambda_j * alpha^(-j e) for the beat's base e
  (* keep *) logic [SUM_GROUPS-1:0][BCH_T-1:0][GF_M-1:0] term_group_q;
  logic [GF_M-1:0] lambda0_q;
  chien_context_t context_q;
  logic [MASK_SLOT_W-1:0] next_mask_slot_q;
  logic [MASK_COUNT_W-1:0] masks_used_q;
  logic start;
  logic [BCH_T-1:0][GF_M-1:0] term_init;
  logic [BCH_T-1:0][GF_M-1:0] term_step;
  logic [BEAT_BITS-1:0][GF_M-1:0] position_sum;

  // stage 1: position sums of one beat
  logic sum_valid_s1_q;
  logic [BEAT_BITS-1:0][GF_M-1:0] sum_s1_q;
  logic [GF_M-1:0] sum_lambda0_s1_q;
  logic [BEAT_W-1:0] sum_beat_s1_q;
  chien_context_t sum_context_s1_q;
  logic [63:0] root;

  // stage 2: roots of one beat
  logic hit_valid_s2_q;
  logic [63:0] hit_s2_q;
  logic [BEAT_W-1:0] hit_beat_s2_q;
  logic hit_last_s2_q;
  chien_context_t hit_context_s2_q;
  logic [COUNT_W-1:0] root_count_q;
  logic [COUNT_W-1:0] hit_count;
  logic [COUNT_W-1:0] root_total;

  // stage 3: verdict
  logic verdict_valid_q;
  chien_context_t verdict_context_q;
  logic verdict_uncorrectable_q;

  assign chien_bm_ready = (masks_used_q != MASK_COUNT_W'(MASK_SLOTS))
                          && (!active_q || (beat_q == LAST_BEAT));
  assign start = bm_chien_valid && chien_bm_ready;

  // MASK SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      masks_used_q     <= '0;
      next_mask_slot_q <= '0;
    end else begin
      if (start != out_chien_mask_release) begin
        masks_used_q <= start ? masks_used_q + 1'b1 : masks_used_q - 1'b1;
      end
      if (start) begin
        next_mask_slot_q <= (next_mask_slot_q == MASK_SLOT_W'(MASK_SLOTS - 1))
                            ? '0 : next_mask_slot_q + 1'b1;
      end
    end
  end

  // STAGE 0: TERM REGISTERS
  always_comb begin
    for (int j = 0; j < BCH_T; j++) begin
      for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
        term_init[j][bit_index] = ^(bm_chien_locator[j+1] & CHIEN_INIT_MASK[j][bit_index]);
        term_step[j][bit_index] = ^(term_q[j] & CHIEN_STEP_MASK[j][bit_index]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      beat_q   <= '0;
    end else if (active_q) begin
      if (beat_q == LAST_BEAT) begin
        active_q <= 1'b0;
        beat_q   <= '0;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      term_q              <= term_init;
      term_group_q        <= {SUM_GROUPS{term_init}};
      lambda0_q           <= bm_chien_locator[0];
      context_q.meta      <= bm_chien_meta;
      context_q.slot      <= bm_chien_slot;
      context_q.mask_slot <= next_mask_slot_q;
      context_q.degree    <= bm_chien_degree;
    end else if (active_q) begin
      term_q       <= term_step;
      term_group_q <= {SUM_GROUPS{term_step}};
    end
  end

  // A position is a root when the terms of lambda_1 to lambda_40 sum to
  // lambda_0. Each group of positions reads its own copy of the terms,
  // because one term bit feeds up to 478 sum bits and its buffer tree alone
  // took most of the cycle. The copies are kept apart in synthesis by the
  // keep attribute, which stops it from joining equal registers.
  always_comb begin
    for (int group = 0; group < SUM_GROUPS; group++) begin
      for (int position = 0; position < GROUP_POSITIONS; position++) begin
        for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
          position_sum[group*GROUP_POSITIONS+position][bit_index] =
              ^(term_group_q[group] & CHIEN_EVAL_MASK[group*GROUP_POSITIONS+position][bit_index]);
        end
      end
    end
  end

  // STAGE 1: POSITION SUMS
  // The sums are registered before the compare with lambda_0, because the
  // sum trees and the compare together left no margin after placement.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s1_q <= 1'b0;
    end else begin
      sum_valid_s1_q <= active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      sum_s1_q         <= position_sum;
      sum_lambda0_s1_q <= lambda0_q;
      sum_beat_s1_q    <= beat_q;
      sum_context_s1_q <= context_q;
    end
  end

  // Offsets below PAD_BITS of the last beat lie past the codeword.
  always_comb begin
    for (int offset = 0; offset < BEAT_BITS; offset++) begin
      root[offset] = (sum_s1_q[offset] == sum_lambda0_s1_q);
    end
    if (sum_beat_s1_q == LAST_BEAT) begin
      root[PAD_BITS-1:0] = '0;
    end
  end

  // STAGE 2: MASK WRITE AND ROOT COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_s2_q <= 1'b0;
    end else begin
      hit_valid_s2_q <= sum_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_s1_q) begin
      hit_s2_q         <= root;
      hit_beat_s2_q    <= sum_beat_s1_q;
      hit_last_s2_q    <= (sum_beat_s1_q == LAST_BEAT);
      hit_context_s2_q <= sum_context_s1_q;
    end
  end

  always_comb begin
    hit_count = '0;
    for (int offset = 0; offset < BEAT_BITS; offset++) begin
      hit_count += COUNT_W'(hit_s2_q[offset]);
    end
  end

  assign root_total = ((hit_beat_s2_q == '0) ? '0 : root_count_q) + hit_count;

  always_ff @(posedge clk) begin
    if (hit_valid_s2_q) begin
      root_count_q <= root_total;
    end
  end

  // Roots in the offset order map back to bus bits by reversing the bytes.
  assign chien_mask_wr_en   = hit_valid_s2_q && (hit_beat_s2_q < BEAT_W'(DATA_BEATS));
  assign chien_mask_wr_addr = {hit_context_s2_q.mask_slot, hit_beat_s2_q[DATA_BEAT_W-1:0]};

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      chien_mask_wr_data[8*lane+:8] = hit_s2_q[8*(7-lane)+:8];
    end
  end

  // STAGE 3: VERDICT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= hit_valid_s2_q && hit_last_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_s2_q && hit_last_s2_q) begin
      verdict_context_q <= hit_context_s2_q;
      verdict_uncorrectable_q <= (hit_context_s2_q.degree > DEGREE_W'(BCH_T))
                                 || (COUNT_W'(hit_context_s2_q.degree) != root_total);
    end
  end

  assign chien_out_valid         = verdict_valid_q;
  assign chien_out_meta          = verdict_context_q.meta;
  assign chien_out_slot          = verdict_context_q.slot;
  assign chien_out_mask_slot     = verdict_context_q.mask_slot;
  assign chien_out_uncorrectable = verdict_uncorrectable_q;
  assign chien_out_corrected     = verdict_uncorrectable_q ? '0 : verdict_context_q.degree[5:0];

endmodule
