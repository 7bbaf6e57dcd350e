// Decoder stage two: simplified inversionless Berlekamp-Massey for binary BCH.
module sm_bch_bm
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
#(
    parameter  int DATA_SLOTS = 4,
    localparam int BUF_SLOT_W = $clog2(DATA_SLOTS),
    localparam int DEGREE_W   = $clog2(2 * BCH_T)
) (
    input logic clk,
    input logic rst_n,

    // odd syndromes from stage one
    input  logic                                   syn_bm_valid,
    output logic                                   bm_syn_ready,
    output logic                                   bm_syn_ready_next,
    input  logic        [     BCH_T-1:0][GF_M-1:0] syn_bm_odd,
    input  sm_cw_meta_t                            syn_bm_meta,
    input  logic        [BUF_SLOT_W-1:0]           syn_bm_slot,

    // error locator to the Chien search
    output logic                                   bm_chien_valid,
    input  logic                                   chien_bm_ready,
    output logic        [       BCH_T:0][GF_M-1:0] bm_chien_locator,
    output logic        [  DEGREE_W-1:0]           bm_chien_degree,
    output sm_cw_meta_t                            bm_chien_meta,
    output logic        [BUF_SLOT_W-1:0]           bm_chien_slot
);

  localparam int ITER_W = $clog2(BCH_T);
  localparam int PENDING = NUM_SYNDROMES - 1;  // S_2 to S_79 wait to enter the window

  typedef enum logic [1:0] {
    BM_IDLE,
    BM_DISCREPANCY,
    BM_UPDATE,
    BM_DONE
  } bm_state_e;

  bm_state_e                                 state_q;
  logic        [       ITER_W-1:0]           iteration_q;
  logic        [     DEGREE_W-1:0]           degree_q;
  logic                                      load;
  logic                                      length_change;

  logic        [NUM_SYNDROMES-1:0][GF_M-1:0] syndrome;  // S_1 to S_79
  logic        [          BCH_T:0][GF_M-1:0] window_q;  // window_q[j] = S_(2r+1-j)
  logic        [      PENDING-1:0][GF_M-1:0] pending_q;
  logic        [          BCH_T:0][GF_M-1:0] locator_q;
  logic        [        BCH_T-1:0][GF_M-1:0] prior_q;  // correction polynomial B(x)
  logic        [         GF_M-1:0]           gamma_q;
  logic        [         GF_M-1:0]           delta_q;
  sm_cw_meta_t                               meta_q;
  logic        [   BUF_SLOT_W-1:0]           slot_q;

  logic        [          BCH_T:0][GF_M-1:0] term;
  logic        [         GF_M-1:0]           delta_sum;
  logic        [          BCH_T:0][GF_M-1:0] scaled;
  logic        [          BCH_T:0][GF_M-1:0] shifted;

  assign load = (state_q == BM_IDLE) && syn_bm_valid;
  assign bm_syn_ready = (state_q == BM_IDLE);
  assign bm_syn_ready_next = ((state_q == BM_IDLE) && !syn_bm_valid)
                             || ((state_q == BM_DONE) && chien_bm_ready);
  assign length_change = (delta_q != '0) && (degree_q <= DEGREE_W'(iteration_q));

  // ALL SYNDROMES FROM THE ODD ONES
  always_comb begin
    for (int k = 0; k < NUM_SYNDROMES; k++) begin
      for (int bit_index = 0; bit_index < GF_M; bit_index++) begin
        syndrome[k][bit_index] = ^(syn_bm_odd[SYN_OUT_SOURCE[k]] & SYN_OUT_MASK[k][bit_index]);
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= BM_IDLE;
      iteration_q <= '0;
      degree_q    <= '0;
    end else begin
      case (state_q)
        BM_IDLE: begin
          if (syn_bm_valid) begin
            state_q     <= BM_DISCREPANCY;
            iteration_q <= '0;
            degree_q    <= '0;
          end
        end
        BM_DISCREPANCY: begin
          state_q <= BM_UPDATE;
        end
        BM_UPDATE: begin
          if (length_change) begin
            degree_q <= DEGREE_W'({iteration_q, 1'b1}) - degree_q;
          end
          if (iteration_q == ITER_W'(BCH_T - 1)) begin
            state_q <= BM_DONE;
          end else begin
            state_q     <= BM_DISCREPANCY;
            iteration_q <= iteration_q + 1'b1;
          end
        end
        BM_DONE: begin
          if (chien_bm_ready) begin
            state_q <= BM_IDLE;
          end
        end
        default: state_q <= BM_IDLE;
      endcase
    end
  end

  // DISCREPANCY
  for (genvar j = 0; j <= BCH_T; j++) begin : gen_term
    sm_bch_gf_mul u_term_mul (
        .a      (locator_q[j]),
        .b      (window_q[j]),
        .product(term[j])
    );
  end

  always_comb begin
    delta_sum = '0;
    for (int j = 0; j <= BCH_T; j++) begin
      delta_sum ^= term[j];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BM_DISCREPANCY) begin
      delta_q <= delta_sum;
    end
  end

  // LOCATOR UPDATE
  for (genvar j = 0; j <= BCH_T; j++) begin : gen_update
    sm_bch_gf_mul u_scale_mul (
        .a      (gamma_q),
        .b      (locator_q[j]),
        .product(scaled[j])
    );
    if (j == 0) begin : gen_constant
      assign shifted[j] = '0;
    end else begin : gen_shift
      sm_bch_gf_mul u_shift_mul (
          .a      (delta_q),
          .b      (prior_q[j-1]),
          .product(shifted[j])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      locator_q <= {{BCH_T{GF_M'(0)}}, GF_M'(1)};
      prior_q   <= {{(BCH_T - 1) {GF_M'(0)}}, GF_M'(1)};
      gamma_q   <= GF_M'(1);
      window_q  <= {{BCH_T{GF_M'(0)}}, syndrome[0]};
      pending_q <= syndrome[NUM_SYNDROMES-1:1];
      meta_q    <= syn_bm_meta;
      slot_q    <= syn_bm_slot;
    end else if (state_q == BM_UPDATE) begin
      locator_q <= scaled ^ shifted;
      if (length_change) begin
        prior_q <= {locator_q[BCH_T-2:0], GF_M'(0)};
        gamma_q <= delta_q;
      end else begin
        prior_q <= {prior_q[BCH_T-3:0], GF_M'(0), GF_M'(0)};
      end
      // S_(2r+2) and S_(2r+3) enter the window, the rest moves up two places
      window_q  <= {window_q[BCH_T-2:0], pending_q[0], pending_q[1]};
      pending_q <= {GF_M'(0), GF_M'(0), pending_q[PENDING-1:2]};
    end
  end

  assign bm_chien_valid   = (state_q == BM_DONE);
  assign bm_chien_locator = locator_q;
  assign bm_chien_degree  = degree_q;
  assign bm_chien_meta    = meta_q;
  assign bm_chien_slot    = slot_q;

endmodule
