// Decoded codewords from one decoder into its host write lane, or to the copy writer.
module sm_dma_bch
  import sm_pkg::*;
  import sm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               bch_dma_valid,
    input  logic        [63:0] bch_dma_data,
    input  logic               bch_dma_last,
    input  sm_cw_meta_t        bch_dma_meta,
    output logic               dma_bch_ready,

    input logic [NUM_TAGS-1:0] prp_ready,
    input logic [NUM_TAGS-1:0] prp_failed,

    output logic                           unit_valid,
    input  logic                           unit_ready,
    output sm_dma_unit_t                   unit,
    output logic                           data_valid,
    input  logic                           data_ready,
    output logic         [HOST_DATA_W-1:0] data,

    // copy destinations
    output logic        copy_valid,
    input  logic        copy_ready,
    output sm_cw_meta_t copy_meta,
    output logic        copy_last,

    output logic idle
);

  localparam int CW_BEATS = CW_DATA_BYTES / (HOST_DATA_W / 8);

  typedef enum logic [2:0] {
    CW_HEAD,
    CW_UNIT,
    CW_PASS,
    CW_DRAIN,
    CW_COPY
  } cw_state_e;

  cw_state_e        state_q;
  logic             half_valid_q;
  logic      [63:0] half_q;
  logic             to_host;
  logic             to_copy;
  logic             taken;
  logic             pair_ready;

  // Scan probes and erased codewords carry no data for anyone.
  assign to_host = (bch_dma_meta.dest == DEST_HOST) && !bch_dma_meta.erased;
  assign to_copy = (bch_dma_meta.dest == DEST_COPY) && !bch_dma_meta.erased;
  assign taken   = bch_dma_valid && dma_bch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CW_HEAD;
      half_valid_q <= 1'b0;
    end else begin
      case (state_q)
        CW_HEAD: begin
          if (bch_dma_valid && to_copy) begin
            state_q <= CW_COPY;
          end else if (bch_dma_valid && !to_host) begin
            state_q <= CW_DRAIN;
          end else if (bch_dma_valid && prp_ready[bch_dma_meta.tag]) begin
            state_q <= CW_UNIT;
          end
        end
        CW_UNIT: begin
          if (unit_ready) begin
            state_q <= unit.skip ? CW_DRAIN : CW_PASS;
          end
        end
        default: begin
          if (taken && bch_dma_last) begin
            state_q <= CW_HEAD;
          end
        end
      endcase
      if (((state_q == CW_PASS) || (state_q == CW_COPY)) && taken) begin
        half_valid_q <= !half_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CW_HEAD) begin
      unit.skip       <= prp_failed[bch_dma_meta.tag];
      unit.tag        <= bch_dma_meta.tag;
      unit.offset     <= {1'b0, bch_dma_meta.entry, bch_dma_meta.cw, 10'h000};
      unit.beats      <= UNIT_BEATS_W'(CW_BEATS);
      unit.info.tag   <= bch_dma_meta.tag;
      unit.info.entry <= bch_dma_meta.entry;
      unit.info.slot  <= '0;
      copy_meta       <= bch_dma_meta;
    end
    if (((state_q == CW_PASS) || (state_q == CW_COPY)) && taken && !half_valid_q) begin
      half_q <= bch_dma_data;
    end
  end

  assign unit_valid = (state_q == CW_UNIT);
  assign pair_ready = (state_q == CW_PASS) ? data_ready : copy_ready;
  assign data_valid = (state_q == CW_PASS) && half_valid_q && bch_dma_valid;
  assign copy_valid = (state_q == CW_COPY) && half_valid_q && bch_dma_valid;
  assign copy_last = bch_dma_last;
  assign data = {bch_dma_data, half_q};
  assign dma_bch_ready = (state_q == CW_DRAIN)
                      || (((state_q == CW_PASS) || (state_q == CW_COPY)) && (!half_valid_q || pair_ready));
  assign idle = (state_q == CW_HEAD) && !bch_dma_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{bch_dma_meta.op, bch_dma_meta.last, bch_dma_meta.slot, bch_dma_meta.retry};

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
