// DRAM read channel: slot reads for sm_dma and codeword reads for the encoders.
module sm_wbuf_rd
  import sm_pkg::*;
#(
    localparam int OPSLOT_ADDR_W = OP_W + 4  // op and sector within its word line
) (
    input logic clk,
    input logic rst_n,

    // SM_DMA
    input logic dma_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sm_dram_rd_req_t dma_rd,  // data returns in request order, so ctx is not kept
    /* verilator lint_on UNUSEDSIGNAL */
    output logic dma_rd_ready,
    output logic dma_data_valid,
    output logic [DRAM_DATA_W-1:0] dma_data,
    output logic dma_data_last,
    input logic dma_data_ready,

    // SM_BCH ENCODERS
    input  logic        [NUM_ENCODERS-1:0]                  enc_rd_valid,
    input  sm_enc_req_t [NUM_ENCODERS-1:0]                  enc_rd,
    output logic        [NUM_ENCODERS-1:0]                  enc_rd_ready,
    output logic        [NUM_ENCODERS-1:0]                  enc_data_valid,
    output logic        [NUM_ENCODERS-1:0][DRAM_DATA_W-1:0] enc_data,
    output logic        [NUM_ENCODERS-1:0]                  enc_data_last,
    input  logic        [NUM_ENCODERS-1:0]                  enc_data_ready,

    // slot of an op's sector, from the reservation records
    output logic                     slot_req_valid,
    output logic [OPSLOT_ADDR_W-1:0] slot_req_addr,
    input  logic                     slot_req_ready,
    input  logic                     slot_rsp_valid,
    input  logic [       SLOT_W-1:0] slot_rsp,

    // DRAM READ CHANNELS
    output logic [  DRAM_ID_W-1:0] m_dram_arid,
    output logic [DRAM_ADDR_W-1:0] m_dram_araddr,
    output logic [            7:0] m_dram_arlen,
    output logic [            2:0] m_dram_arsize,
    output logic [            1:0] m_dram_arburst,
    output logic                   m_dram_arvalid,
    input  logic                   m_dram_arready,
    input  logic [  DRAM_ID_W-1:0] m_dram_rid,
    input  logic [DRAM_DATA_W-1:0] m_dram_rdata,
    input  logic                   m_dram_rvalid,
    output logic                   m_dram_rready,

    output logic busy,
    output logic stray_data  // for the checker
);

  localparam int NUM_STREAMS = 1 + NUM_ENCODERS;  // stream 0 serves sm_dma
  localparam int ENC_IDX_W = (NUM_ENCODERS > 1) ? $clog2(NUM_ENCODERS) : 1;
  localparam int STREAM_IDX_W = $clog2(NUM_STREAMS);
  localparam int STREAM_W = $clog2(NUM_STREAMS + 1);
  localparam int BURST_BEATS = 16;
  localparam int BURST_W = $clog2(BURST_BEATS);
  localparam int BEAT_BYTES_W = 4;
  localparam int SLOT_BEATS_W = 8;  // 256 beats a slot
  localparam int CW_BEATS_W = 6;  // 64 beats a codeword
  localparam int OFFSET_W = SLOT_BEATS_W - BURST_W;  // burst within a slot
  localparam int DMA_DEPTH = 128;  // eight bursts in flight
  localparam int ENC_DEPTH = 64;  // four bursts in flight
  localparam int CREDIT_W = $clog2(DMA_DEPTH + 1);
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_INCR = 2'b01;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [OFFSET_W-1:0] burst;  // next burst within the slot
    logic [OFFSET_W-1:0] last;   // final burst of the job
  } job_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [1:0]        cw;
  } enc_job_t;

  // Per-stream job register, free data entries not yet promised, and the
  // burst each stream offers.
  logic [ NUM_STREAMS-1:0]               job_valid_q;
  job_t [ NUM_STREAMS-1:0]               job_q;
  logic [ NUM_STREAMS-1:0][CREDIT_W-1:0] credit_q;
  logic [ NUM_STREAMS-1:0]               data_pop;
  logic [ NUM_STREAMS-1:0]               job_load;
  job_t [ NUM_STREAMS-1:0]               job_next;
  logic [ NUM_STREAMS-1:0]               burst_request;
  logic [ NUM_STREAMS-1:0]               burst_grant;
  logic [STREAM_IDX_W-1:0]               burst_index;
  logic                                  burst_any;
  logic                                  burst_issue;

  // DMA SLOT REQUESTS
  logic [      SLOT_W-1:0]               dma_head_slot;
  logic                                  dma_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             1:0]               dma_count;  // depth not needed
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_dma_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_rd_valid),
      .in_ready (dma_rd_ready),
      .in_data  (dma_rd.slot),
      .out_valid(dma_head_valid),
      .out_ready(job_load[0]),
      .out_data (dma_head_slot),
      .count    (dma_count)
  );

  assign job_next[0].slot  = dma_head_slot;
  assign job_next[0].burst = '0;
  assign job_next[0].last  = '1;

  // ENCODER CODEWORD REQUESTS
  // Each request first looks up its slot in the op's reservation record.
  logic [NUM_ENCODERS-1:0] enc_head_valid;
  logic [NUM_ENCODERS-1:0][OPSLOT_ADDR_W-1:0] enc_head_addr;
  logic [NUM_ENCODERS-1:0][1:0] enc_head_cw;
  logic [NUM_ENCODERS-1:0] enc_head_pop;
  logic [NUM_ENCODERS-1:0] enc_job_valid;
  enc_job_t [NUM_ENCODERS-1:0] enc_job_head;
  logic [NUM_ENCODERS-1:0][1:0] enc_job_count;
  logic [NUM_ENCODERS-1:0] enc_job_push;
  logic [NUM_ENCODERS-1:0] lookup_request;
  logic [NUM_ENCODERS-1:0] lookup_grant;
  logic lookup_pending_q;
  logic [ENC_IDX_W-1:0] lookup_encoder_q;
  logic [1:0] lookup_cw_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENC_IDX_W-1:0] lookup_index;
  logic lookup_any;
  logic [NUM_ENCODERS-1:0][1:0] enc_req_count;
  logic [NUM_ENCODERS-1:0] enc_job_in_ready;  // room is checked before the lookup
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : g_enc_req
    logic     [OPSLOT_ADDR_W+1:0] req_in;
    logic     [OPSLOT_ADDR_W+1:0] req_head;
    enc_job_t                     job_in;

    assign req_in = {enc_rd[e].op, enc_rd[e].index, enc_rd[e].cw};

    sm_fifo #(
        .WIDTH(OPSLOT_ADDR_W + 2),
        .DEPTH(2)
    ) u_req_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (enc_rd_valid[e]),
        .in_ready (enc_rd_ready[e]),
        .in_data  (req_in),
        .out_valid(enc_head_valid[e]),
        .out_ready(enc_head_pop[e]),
        .out_data (req_head),
        .count    (enc_req_count[e])
    );

    assign enc_head_addr[e] = req_head[OPSLOT_ADDR_W+1:2];
    assign enc_head_cw[e] = req_head[1:0];

    // at most one lookup in flight, and only with room for its job
    assign lookup_request[e] = enc_head_valid[e] && !lookup_pending_q && (enc_job_count[e] != 2'd2);
    assign enc_head_pop[e] = lookup_grant[e] && slot_req_ready;
    assign enc_job_push[e] = slot_rsp_valid && (lookup_encoder_q == (ENC_IDX_W)'(e));

    assign job_in.slot = slot_rsp;
    assign job_in.cw = lookup_cw_q;

    sm_fifo #(
        .WIDTH($bits(enc_job_t)),
        .DEPTH(2)
    ) u_job_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (enc_job_push[e]),
        .in_ready (enc_job_in_ready[e]),
        .in_data  (job_in),
        .out_valid(enc_job_valid[e]),
        .out_ready(job_load[e+1]),
        .out_data (enc_job_head[e]),
        .count    (enc_job_count[e])
    );

    assign job_next[e+1].slot  = enc_job_head[e].slot;
    assign job_next[e+1].burst = {enc_job_head[e].cw, 2'b00};
    assign job_next[e+1].last  = {enc_job_head[e].cw, 2'b11};
  end

  if (NUM_ENCODERS > 1) begin : g_lookup_arb
    sm_rr_arb #(
        .N(NUM_ENCODERS)
    ) u_lookup_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (lookup_request),
        .advance    (slot_req_ready),
        .grant      (lookup_grant),
        .grant_index(lookup_index),
        .grant_valid(lookup_any)
    );
  end else begin : g_lookup_single
    assign lookup_grant = lookup_request;
    assign lookup_index = '0;
    assign lookup_any   = lookup_request[0];
  end

  logic [1:0] lookup_cw;

  always_comb begin
    slot_req_addr = enc_head_addr[0];
    lookup_cw     = enc_head_cw[0];
    for (int e = 0; e < NUM_ENCODERS; e++) begin
      if (lookup_grant[e]) begin
        slot_req_addr = enc_head_addr[e];
        lookup_cw     = enc_head_cw[e];
      end
    end
  end

  assign slot_req_valid = (lookup_request != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pending_q <= 1'b0;
    end else begin
      lookup_pending_q <= slot_req_valid && slot_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_req_valid && slot_req_ready) begin
      lookup_encoder_q <= (ENC_IDX_W)'(lookup_index);
      lookup_cw_q      <= lookup_cw;
    end
  end

  // BURST ISSUE
  // A stream offers its next burst only when its data queue has room for
  // all 16 beats, so read data is always taken at once.
  logic                   ar_valid_q;
  logic [   STREAM_W-1:0] ar_stream_q;
  logic [DRAM_ADDR_W-1:0] ar_addr_q;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic last_burst;

    assign last_burst       = (job_q[s].burst == job_q[s].last);
    assign burst_request[s] = job_valid_q[s] && (credit_q[s] >= CREDIT_W'(BURST_BEATS));

    if (s == 0) begin : g_dma
      assign job_load[s] = dma_head_valid && (!job_valid_q[s] || (burst_issue && burst_grant[s] && last_burst));
    end else begin : g_enc
      assign job_load[s] = enc_job_valid[s-1]
                        && (!job_valid_q[s] || (burst_issue && burst_grant[s] && last_burst));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_valid_q[s] <= 1'b0;
        credit_q[s]    <= CREDIT_W'((s == 0) ? DMA_DEPTH : ENC_DEPTH);
      end else begin
        if (job_load[s]) begin
          job_valid_q[s] <= 1'b1;
        end else if (burst_issue && burst_grant[s] && last_burst) begin
          job_valid_q[s] <= 1'b0;
        end
        credit_q[s] <= credit_q[s] + CREDIT_W'(data_pop[s])
                     - ((burst_issue && burst_grant[s]) ? CREDIT_W'(BURST_BEATS) : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (job_load[s]) begin
        job_q[s] <= job_next[s];
      end else if (burst_issue && burst_grant[s]) begin
        job_q[s].burst <= job_q[s].burst + 1'b1;
      end
    end
  end

  sm_rr_arb #(
      .N(NUM_STREAMS)
  ) u_burst_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (burst_request),
      .advance    (burst_issue),
      .grant      (burst_grant),
      .grant_index(burst_index),
      .grant_valid(burst_any)
  );

  assign burst_issue = burst_any && (!ar_valid_q || m_dram_arready);

  // The grant is always below NUM_STREAMS. Codes past it read the last
  // stream, so that the read stays inside the jobs of a three-stream build.
  function automatic logic [STREAM_IDX_W-1:0] stream_bounded(input logic [STREAM_IDX_W-1:0] index);
    return (index >= STREAM_IDX_W'(NUM_STREAMS - 1)) ? STREAM_IDX_W'(NUM_STREAMS - 1) : index;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || m_dram_arready) begin
      ar_valid_q <= burst_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_issue) begin
      ar_stream_q <= STREAM_W'(burst_index);
      ar_addr_q <= DRAM_ADDR_W'({
        job_q[stream_bounded(burst_index)].slot,
        job_q[stream_bounded(burst_index)].burst,
        BURST_W'(0),
        BEAT_BYTES_W'(0)
      });
    end
  end

  assign m_dram_arvalid = ar_valid_q;
  assign m_dram_arid    = DRAM_ID_W'(ar_stream_q);
  assign m_dram_araddr  = ar_addr_q;
  assign m_dram_arlen   = 8'(BURST_BEATS - 1);
  assign m_dram_arsize  = AXI_SIZE_16;
  assign m_dram_arburst = AXI_INCR;

  // READ DATA
  logic [NUM_STREAMS-1:0] data_push;
  logic [NUM_STREAMS-1:0] data_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_dram_rready <= 1'b0;
    end else begin
      m_dram_rready <= 1'b1;
    end
  end

  // Read beats are registered at the port before they reach the data
  // queues. Their RAM inputs sit far from the port, and hold repair on that
  // wire did not survive routing at BC. The queues keep room for every
  // promised beat, so the extra cycle needs no ready.
  logic                   beat_valid_q;
  logic [  DRAM_ID_W-1:0] beat_id_q;
  logic [DRAM_DATA_W-1:0] beat_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= m_dram_rvalid && m_dram_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_dram_rvalid && m_dram_rready) begin
      beat_id_q   <= m_dram_rid;
      beat_data_q <= m_dram_rdata;
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_data
    assign data_push[s] = beat_valid_q && (beat_id_q == DRAM_ID_W'(s));
  end

  assign stray_data = (beat_valid_q && (beat_id_q >= DRAM_ID_W'(NUM_STREAMS)))
                   || ((data_push & ~data_in_ready) != '0);

  // slot data to sm_dma, last on every 256th beat
  logic [SLOT_BEATS_W-1:0] dma_beat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DMA_DEPTH+3)-1:0] dma_data_count;
  logic [NUM_ENCODERS-1:0][$clog2(ENC_DEPTH+3)-1:0] enc_data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sm_fifo_ram #(
      .WIDTH(DRAM_DATA_W),
      .DEPTH(DMA_DEPTH)
  ) u_dma_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push[0]),
      .in_ready (data_in_ready[0]),
      .in_data  (beat_data_q),
      .out_valid(dma_data_valid),
      .out_ready(dma_data_ready),
      .out_data (dma_data),
      .count    (dma_data_count)
  );

  assign data_pop[0]   = dma_data_valid && dma_data_ready;
  assign dma_data_last = (dma_beat_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_beat_q <= '0;
    end else if (data_pop[0]) begin
      dma_beat_q <= dma_beat_q + 1'b1;
    end
  end

  // codeword data to each encoder, last on every 64th beat
  for (genvar e = 0; e < NUM_ENCODERS; e++) begin : g_enc_data
    logic [CW_BEATS_W-1:0] beat_q;

    sm_fifo_ram #(
        .WIDTH(DRAM_DATA_W),
        .DEPTH(ENC_DEPTH)
    ) u_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (data_push[e+1]),
        .in_ready (data_in_ready[e+1]),
        .in_data  (beat_data_q),
        .out_valid(enc_data_valid[e]),
        .out_ready(enc_data_ready[e]),
        .out_data (enc_data[e]),
        .count    (enc_data_count[e])
    );

    assign data_pop[e+1]    = enc_data_valid[e] && enc_data_ready[e];
    assign enc_data_last[e] = (beat_q == '1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (data_pop[e+1]) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // IDLE
  // Every promised beat has been delivered when each stream has its full credit.
  logic credits_home;

  always_comb begin
    credits_home = (credit_q[0] == CREDIT_W'(DMA_DEPTH));
    for (int s = 1; s < NUM_STREAMS; s++) begin
      credits_home &= (credit_q[s] == CREDIT_W'(ENC_DEPTH));
    end
  end

  assign busy = dma_head_valid || (enc_head_valid != '0) || (enc_job_valid != '0) || (job_valid_q != '0)
             || lookup_pending_q || ar_valid_q || beat_valid_q || !credits_home;

endmodule
