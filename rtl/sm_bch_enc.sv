// BCH encoder for a group of channels, 64 bits a cycle.
module sm_bch_enc
  import sm_pkg::*;
  import sm_bch_tables_pkg::*;
#(
    parameter  int NUM_PORTS = 8,
    localparam int PORT_W    = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // encode requests
    input  logic        [NUM_PORTS-1:0] chan_enc_valid,
    input  sm_enc_req_t [NUM_PORTS-1:0] chan_enc_req,
    output logic        [NUM_PORTS-1:0] enc_chan_ready,

    // data reads from the write buffer
    output logic                enc_wbuf_rd_valid,
    output sm_enc_req_t         enc_wbuf_rd_req,
    input  logic                wbuf_enc_rd_ready,
    input  logic                wbuf_enc_data_valid,
    input  logic        [127:0] wbuf_enc_data,
    output logic                enc_wbuf_data_ready,

    // codewords to the requesting channels
    output logic [NUM_PORTS-1:0] enc_chan_valid,
    output logic [         63:0] enc_chan_data,
    output logic                 enc_chan_last,
    input  logic [NUM_PORTS-1:0] chan_enc_ready
);

  localparam int BEAT_W = $clog2(CW_BEATS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(CW_BEATS - 1);
  localparam int READS_OUTSTANDING = 2;  // the next codeword's data arrives during parity

  // REQUEST ARBITRATION
  logic                          running_q;
  logic                          data_fifo_in_ready;
  logic        [  NUM_PORTS-1:0] grant;
  logic        [     PORT_W-1:0] grant_index;
  logic                          grant_valid;
  logic                          make_offer;
  logic        [  NUM_PORTS-1:0] offer_q;
  logic        [     PORT_W-1:0] offer_index_q;
  logic                          offer_valid_q;
  logic                          take_request;
  logic                          req_valid_q;
  sm_enc_req_t                   req_q;
  logic        [     PORT_W-1:0] req_port_q;
  logic                          issue;
  logic                          port_fifo_in_ready;

  // CODEWORD STREAM
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            1:0] port_count;
  logic        [            1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          port_valid;
  logic        [     PORT_W-1:0] port_head;
  logic                          data_valid;
  logic        [          127:0] data_head;
  logic                          data_pop;
  logic                          load;
  logic                          load_data;
  logic                          codeword_done;
  logic        [     BEAT_W-1:0] beat_q;
  logic        [           63:0] half;
  logic        [           63:0] half_coeff;
  logic        [           63:0] feedback;
  logic        [PARITY_BITS-1:0] parity_q;
  logic        [PARITY_BITS-1:0] parity_fold;
  logic        [           63:0] parity_top_bytes;
  logic                          out_valid_q;
  logic        [           63:0] out_data_q;
  logic                          out_last_q;
  logic        [     PORT_W-1:0] out_port_q;
  logic                          out_taken;

  if (NUM_PORTS > 1) begin : gen_arb
    sm_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (chan_enc_valid),
        .advance    (make_offer),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );
  end else begin : gen_single_port
    assign grant       = chan_enc_valid;
    assign grant_index = '0;
    assign grant_valid = chan_enc_valid[0];
  end

  // Requests and data are refused until the first cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // The ready of a port is a flop, so no path runs from a request to a
  // ready. A port is offered the ready in the cycle after it wins, when the
  // request register will be free, and a request holds until it is taken.
  assign issue        = req_valid_q && port_fifo_in_ready && wbuf_enc_rd_ready;
  assign make_offer   = running_q && grant_valid && !offer_valid_q && (!req_valid_q || issue);
  assign take_request = offer_valid_q && chan_enc_valid[offer_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
      offer_index_q <= '0;
    end else if (make_offer) begin
      offer_valid_q <= 1'b1;
      offer_q       <= grant;
      offer_index_q <= grant_index;
    end else if (take_request) begin
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
    end
  end

  assign enc_chan_ready = offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (take_request) begin
      req_valid_q <= 1'b1;
    end else if (issue) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_request) begin
      req_q      <= chan_enc_req[offer_index_q];
      req_port_q <= offer_index_q;
    end
  end

  // A read goes out only with room to record its port, so the data of at
  // most two codewords is ever on its way.
  assign enc_wbuf_rd_valid = req_valid_q && port_fifo_in_ready;
  assign enc_wbuf_rd_req   = req_q;

  sm_fifo #(
      .WIDTH(PORT_W),
      .DEPTH(READS_OUTSTANDING)
  ) u_port_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (port_fifo_in_ready),
      .in_data  (req_port_q),
      .out_valid(port_valid),
      .out_ready(codeword_done),
      .out_data (port_head),
      .count    (port_count)
  );

  // DATA INTAKE
  sm_fifo #(
      .WIDTH(128),
      .DEPTH(2)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_enc_data_valid && running_q),
      .in_ready (data_fifo_in_ready),
      .in_data  (wbuf_enc_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  assign enc_wbuf_data_ready = data_fifo_in_ready && running_q;

  // BEAT SEQUENCE
  // Beats 0 to 127 take the low then the high half of each DRAM beat and
  // fold it into the parity. Beats 128 to 136 shift the parity out.
  assign out_taken = out_valid_q && chan_enc_ready[out_port_q];
  assign load_data = beat_q < BEAT_W'(DATA_BEATS);
  assign load = port_valid && (!out_valid_q || out_taken) && (!load_data || data_valid);
  assign data_pop = load && load_data && beat_q[0];
  assign codeword_done = load && (beat_q == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (load) begin
      beat_q <= codeword_done ? '0 : beat_q + 1'b1;
    end
  end

  // PARITY
  // The highest coefficients sit in byte 0, so coefficient order is the
  // beat with its bytes reversed, in both directions.
  assign half = beat_q[0] ? data_head[127:64] : data_head[63:0];

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      half_coeff[8*lane+:8]       = half[8*(7-lane)+:8];
      parity_top_bytes[8*lane+:8] = parity_q[PARITY_BITS-8*lane-1-:8];
    end
  end

  assign feedback = half_coeff ^ ((beat_q == '0) ? '0 : parity_q[PARITY_BITS-1-:64]);

  always_comb begin
    for (int k = 0; k < PARITY_BITS; k++) begin
      parity_fold[k] = ^(feedback & ENC_MASK[k]);
    end
    if (beat_q != '0) begin
      parity_fold[PARITY_BITS-1:64] ^= parity_q[PARITY_BITS-65:0];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      parity_q <= load_data ? parity_fold : {parity_q[PARITY_BITS-65:0], 64'b0};
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_port_q  <= '0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_port_q  <= port_head;
    end else if (out_taken) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= load_data ? half : parity_top_bytes;
      out_last_q <= codeword_done;
    end
  end

  always_comb begin
    enc_chan_valid = '0;
    enc_chan_valid[out_port_q] = out_valid_q;
  end

  assign enc_chan_data = out_data_q;
  assign enc_chan_last = out_last_q;

endmodule
