// One BCH decoder: syndromes, Berlekamp-Massey, Chien search and output.
module sm_bch_dec
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword intake
    input  logic               arb_dec_start,
    output logic               dec_arb_idle,
    output logic               dec_arb_receiving,
    input  logic               arb_dec_valid,
    input  logic        [63:0] arb_dec_data,
    input  sm_cw_meta_t        arb_dec_meta,
    output logic               dec_arb_ready,

    // decoded data
    output logic               dec_dma_valid,
    output logic        [63:0] dec_dma_data,
    output logic               dec_dma_last,
    output sm_cw_meta_t        dec_dma_meta,
    input  logic               dma_dec_ready,

    // codeword status
    output logic          dec_status_valid,
    output sm_cw_status_t dec_status,
    input  logic          status_dec_ready
);

  // Four codewords can sit in the decoder at once, one in every stage.
  localparam int DATA_SLOTS = 4;
  localparam int MASK_SLOTS = 2;
  localparam int BUF_SLOT_W = $clog2(DATA_SLOTS);
  localparam int BUF_ADDR_W = BUF_SLOT_W + $clog2(DATA_BEATS);
  localparam int MASK_SLOT_W = $clog2(MASK_SLOTS);
  localparam int MASK_ADDR_W = MASK_SLOT_W + $clog2(DATA_BEATS);
  localparam int DEGREE_W = $clog2(2 * BCH_T);

  typedef struct packed {
    sm_cw_meta_t            meta;
    logic [BUF_SLOT_W-1:0]  slot;
    logic [MASK_SLOT_W-1:0] mask_slot;
    logic                   uncorrectable;
    logic [5:0]             corrected;
  } verdict_t;

  // SYNDROMES TO BERLEKAMP-MASSEY
  logic                                    syn_bm_valid;
  logic                                    bm_syn_ready;
  logic                                    bm_syn_ready_next;
  logic        [      BCH_T-1:0][GF_M-1:0] syn_bm_odd;
  sm_cw_meta_t                             syn_bm_meta;
  logic        [ BUF_SLOT_W-1:0]           syn_bm_slot;

  // BERLEKAMP-MASSEY TO CHIEN
  logic                                    bm_chien_valid;
  logic                                    chien_bm_ready;
  logic        [        BCH_T:0][GF_M-1:0] bm_chien_locator;
  logic        [   DEGREE_W-1:0]           bm_chien_degree;
  sm_cw_meta_t                             bm_chien_meta;
  logic        [ BUF_SLOT_W-1:0]           bm_chien_slot;

  // BUFFERS
  logic                                    syn_buf_wr_en;
  logic        [ BUF_ADDR_W-1:0]           syn_buf_wr_addr;
  logic        [           63:0]           syn_buf_wr_data;
  logic                                    out_buf_rd_en;
  logic        [ BUF_ADDR_W-1:0]           out_buf_rd_addr;
  logic        [           63:0]           buf_out_rd_data;
  logic                                    chien_mask_wr_en;
  logic        [MASK_ADDR_W-1:0]           chien_mask_wr_addr;
  logic        [           63:0]           chien_mask_wr_data;
  logic                                    out_mask_rd_en;
  logic        [MASK_ADDR_W-1:0]           out_mask_rd_addr;
  logic        [           63:0]           mask_out_rd_data;
  logic                                    out_syn_slot_release;
  logic                                    out_chien_mask_release;

  // VERDICTS
  logic                                    chien_res_valid;
  verdict_t                                chien_res_verdict;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    res_chien_ready;  // room is held by the mask slots
  logic        [            1:0]           verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    res_out_valid;
  verdict_t                                res_out_verdict;
  logic                                    out_res_pop;

  // STAGES
  sm_bch_syndrome #(
      .DATA_SLOTS(DATA_SLOTS)
  ) u_syndrome (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arb_syn_start       (arb_dec_start),
      .syn_arb_idle        (dec_arb_idle),
      .syn_arb_receiving   (dec_arb_receiving),
      .arb_syn_valid       (arb_dec_valid),
      .arb_syn_data        (arb_dec_data),
      .arb_syn_meta        (arb_dec_meta),
      .syn_arb_ready       (dec_arb_ready),
      .syn_buf_wr_en       (syn_buf_wr_en),
      .syn_buf_wr_addr     (syn_buf_wr_addr),
      .syn_buf_wr_data     (syn_buf_wr_data),
      .out_syn_slot_release(out_syn_slot_release),
      .syn_bm_valid        (syn_bm_valid),
      .bm_syn_ready        (bm_syn_ready),
      .bm_syn_ready_next   (bm_syn_ready_next),
      .syn_bm_odd          (syn_bm_odd),
      .syn_bm_meta         (syn_bm_meta),
      .syn_bm_slot         (syn_bm_slot)
  );

  sm_bch_bm #(
      .DATA_SLOTS(DATA_SLOTS)
  ) u_bm (
      .clk              (clk),
      .rst_n            (rst_n),
      .syn_bm_valid     (syn_bm_valid),
      .bm_syn_ready     (bm_syn_ready),
      .bm_syn_ready_next(bm_syn_ready_next),
      .syn_bm_odd       (syn_bm_odd),
      .syn_bm_meta      (syn_bm_meta),
      .syn_bm_slot      (syn_bm_slot),
      .bm_chien_valid   (bm_chien_valid),
      .chien_bm_ready   (chien_bm_ready),
      .bm_chien_locator (bm_chien_locator),
      .bm_chien_degree  (bm_chien_degree),
      .bm_chien_meta    (bm_chien_meta),
      .bm_chien_slot    (bm_chien_slot)
  );

  sm_bch_chien #(
      .DATA_SLOTS(DATA_SLOTS),
      .MASK_SLOTS(MASK_SLOTS)
  ) u_chien (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bm_chien_valid         (bm_chien_valid),
      .chien_bm_ready         (chien_bm_ready),
      .bm_chien_locator       (bm_chien_locator),
      .bm_chien_degree        (bm_chien_degree),
      .bm_chien_meta          (bm_chien_meta),
      .bm_chien_slot          (bm_chien_slot),
      .chien_mask_wr_en       (chien_mask_wr_en),
      .chien_mask_wr_addr     (chien_mask_wr_addr),
      .chien_mask_wr_data     (chien_mask_wr_data),
      .out_chien_mask_release (out_chien_mask_release),
      .chien_out_valid        (chien_res_valid),
      .chien_out_meta         (chien_res_verdict.meta),
      .chien_out_slot         (chien_res_verdict.slot),
      .chien_out_mask_slot    (chien_res_verdict.mask_slot),
      .chien_out_uncorrectable(chien_res_verdict.uncorrectable),
      .chien_out_corrected    (chien_res_verdict.corrected)
  );

  // A verdict is pushed only for a codeword that holds a mask slot, so the
  // FIFO, as deep as the mask slots, always has room for it.
  sm_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(MASK_SLOTS)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chien_res_valid),
      .in_ready (res_chien_ready),
      .in_data  (chien_res_verdict),
      .out_valid(res_out_valid),
      .out_ready(out_res_pop),
      .out_data (res_out_verdict),
      .count    (verdict_count)
  );

  sm_bch_out #(
      .DATA_SLOTS(DATA_SLOTS),
      .MASK_SLOTS(MASK_SLOTS)
  ) u_out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .res_out_valid         (res_out_valid),
      .out_res_pop           (out_res_pop),
      .res_out_meta          (res_out_verdict.meta),
      .res_out_slot          (res_out_verdict.slot),
      .res_out_mask_slot     (res_out_verdict.mask_slot),
      .res_out_uncorrectable (res_out_verdict.uncorrectable),
      .res_out_corrected     (res_out_verdict.corrected),
      .out_buf_rd_en         (out_buf_rd_en),
      .out_buf_rd_addr       (out_buf_rd_addr),
      .buf_out_rd_data       (buf_out_rd_data),
      .out_mask_rd_en        (out_mask_rd_en),
      .out_mask_rd_addr      (out_mask_rd_addr),
      .mask_out_rd_data      (mask_out_rd_data),
      .out_syn_slot_release  (out_syn_slot_release),
      .out_chien_mask_release(out_chien_mask_release),
      .out_dma_valid         (dec_dma_valid),
      .out_dma_data          (dec_dma_data),
      .out_dma_last          (dec_dma_last),
      .out_dma_meta          (dec_dma_meta),
      .dma_out_ready         (dma_dec_ready),
      .out_status_valid      (dec_status_valid),
      .out_status            (dec_status),
      .status_out_ready      (status_dec_ready)
  );

  // CODEWORD DATA AND FLIP MASK BUFFERS
  sm_ram_1r1w #(
      .DEPTH(DATA_SLOTS * DATA_BEATS),
      .WIDTH(64)
  ) u_data_buf (
      .clk    (clk),
      .rd_en  (out_buf_rd_en),
      .rd_addr(out_buf_rd_addr),
      .rd_data(buf_out_rd_data),
      .wr_en  (syn_buf_wr_en),
      .wr_addr(syn_buf_wr_addr),
      .wr_data(syn_buf_wr_data)
  );

  sm_ram_1r1w #(
      .DEPTH(MASK_SLOTS * DATA_BEATS),
      .WIDTH(64)
  ) u_mask_buf (
      .clk    (clk),
      .rd_en  (out_mask_rd_en),
      .rd_addr(out_mask_rd_addr),
      .rd_data(mask_out_rd_data),
      .wr_en  (chien_mask_wr_en),
      .wr_addr(chien_mask_wr_addr),
      .wr_data(chien_mask_wr_data)
  );

endmodule
