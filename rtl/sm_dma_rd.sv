// Host read engine: 32 IDs with landing slots, responses in request order per client.
module sm_dma_rd
  import sm_pkg::*;
  import sm_dma_pkg::*;
#(
    parameter int RESERVED_IDS = 1  // kept back for the PRP walker so list reads always find an ID
) (
    input logic clk,
    input logic rst_n,

    // CLIENTS
    input  logic            [NUM_RD_CLIENTS-1:0] req_valid,
    output logic            [NUM_RD_CLIENTS-1:0] req_ready,
    input  sm_host_rd_req_t [NUM_RD_CLIENTS-1:0] req,
    output logic            [NUM_RD_CLIENTS-1:0] rsp_valid,
    input  logic            [NUM_RD_CLIENTS-1:0] rsp_ready,
    output sm_host_rd_rsp_t [NUM_RD_CLIENTS-1:0] rsp,

    // HOST READ CHANNELS
    output logic [  HOST_ID_W-1:0] m_host_arid,
    output logic [HOST_ADDR_W-1:0] m_host_araddr,
    output logic [            7:0] m_host_arlen,
    output logic [            2:0] m_host_arsize,
    output logic [            1:0] m_host_arburst,
    output logic                   m_host_arvalid,
    input  logic                   m_host_arready,
    input  logic [  HOST_ID_W-1:0] m_host_rid,
    input  logic [HOST_DATA_W-1:0] m_host_rdata,
    input  logic [            1:0] m_host_rresp,
    input  logic                   m_host_rlast,
    input  logic                   m_host_rvalid,
    output logic                   m_host_rready,

    output logic idle
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int COUNT_W = READ_ID_W + 1;
  localparam int BEAT_CNT_W = $clog2(BURST_BEATS + 1);
  localparam int LANDING_DEPTH = NUM_READ_IDS * BURST_BEATS;

  typedef struct packed {
    logic                 marker;
    logic                 two;
    logic [READ_ID_W-1:0] id_first;
    logic [READ_ID_W-1:0] id_second;
    logic [15:0]          ctx;
  } order_t;

  // a request with the lengths of its one or two reads
  typedef struct packed {
    sm_host_rd_req_t req;
    logic            marker;
    logic            split;
    logic [3:0]      first_len;
    logic [3:0]      second_len;
  } staged_req_t;

  typedef enum logic [1:0] {
    AR_IDLE,
    AR_FIRST,
    AR_SECOND
  } ar_state_e;

  function automatic int order_depth(input int client);
    return (client == RD_FILL) ? 32 : (client == RD_PRP) ? 4 : 8;
  endfunction

  // A streamed client takes each beat as soon as it has landed, so its ID
  // frees right behind the last beat instead of after a 16-cycle drain. Only
  // the fill streams, since it fails the whole fill on an error beat, while
  // the other clients need the error on every beat of a failed read.
  function automatic logic streamed(input int client);
    return client == RD_FILL;
  endfunction

  function automatic logic [READ_ID_W-1:0] lowest_set(input logic [NUM_READ_IDS-1:0] bits);
    logic [READ_ID_W-1:0] index;
    index = '0;
    for (int i = NUM_READ_IDS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = READ_ID_W'(i);
      end
    end
    return index;
  endfunction

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ID POOL
  logic [NUM_READ_IDS-1:0] id_free_q;
  logic [     COUNT_W-1:0] free_count_q;
  logic                    alloc_valid;
  logic [   READ_ID_W-1:0] alloc_id;
  logic                    release_valid;
  logic [   READ_ID_W-1:0] release_id;

  assign alloc_id = lowest_set(id_free_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q    <= '1;
      free_count_q <= COUNT_W'(NUM_READ_IDS);
    end else begin
      if (alloc_valid) begin
        id_free_q[alloc_id] <= 1'b0;
      end
      if (release_valid) begin
        id_free_q[release_id] <= 1'b1;
      end
      if (alloc_valid != release_valid) begin
        free_count_q <= alloc_valid ? free_count_q - 1'b1 : free_count_q + 1'b1;
      end
    end
  end

  // REQUEST STAGE
  // Requests wait in a short queue per client with their shape worked out,
  // so the readies are registered and arbitration starts from flops. Each
  // read stays inside one 256-byte block.
  staged_req_t [NUM_RD_CLIENTS-1:0]      staged_in;
  staged_req_t [NUM_RD_CLIENTS-1:0]      staged;
  logic        [NUM_RD_CLIENTS-1:0]      staged_valid;
  logic        [NUM_RD_CLIENTS-1:0]      staged_pop;
  logic        [NUM_RD_CLIENTS-1:0][1:0] req_need;
  logic        [NUM_RD_CLIENTS-1:0]      order_room;
  logic        [NUM_RD_CLIENTS-1:0]      eligible;

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      logic [9:0] end_bytes;
      logic [5:0] single_beats;
      logic [5:0] second_beats;
      end_bytes = {2'b00, req[c].addr[7:0]} + {1'b0, req[c].nbytes};
      single_beats = 6'(({6'b0, req[c].addr[3:0]} + {1'b0, req[c].nbytes} + 10'd15) >> 4);
      second_beats = 6'((end_bytes - 10'd256 + 10'd15) >> 4);
      staged_in[c].req = req[c];
      staged_in[c].marker = (req[c].nbytes == '0);
      staged_in[c].split = (end_bytes > 10'd256);
      staged_in[c].first_len = staged_in[c].split ? ~req[c].addr[7:4] : 4'(single_beats - 6'd1);
      staged_in[c].second_len = 4'(second_beats - 6'd1);
    end
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_stage
    logic       room;
    logic [1:0] count;

    sm_fifo #(
        .WIDTH($bits(staged_req_t)),
        .DEPTH(2)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid[c] && live_q),
        .in_ready (room),
        .in_data  (staged_in[c]),
        .out_valid(staged_valid[c]),
        .out_ready(staged_pop[c]),
        .out_data (staged[c]),
        .count    (count)
    );

    assign req_ready[c] = room && live_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_count;
    assign unused_count = ^count;  // room comes from in_ready
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ID RESERVE
  // The fill may take the reserved IDs while no queue or vector read waits,
  // because fill data always drains into the buffer. A waiting queue or
  // vector read puts the reserve back, or fills would take every ID it needs.
  logic                                   fill_reserve;
  logic [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] reserve;

  assign fill_reserve = staged_valid[RD_QUEUE] || staged_valid[RD_VECTOR];

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      reserve[c] = COUNT_W'(RESERVED_IDS);
      if (c == RD_PRP || (c == RD_FILL && !fill_reserve)) begin
        reserve[c] = '0;
      end
      req_need[c] = staged[c].marker ? 2'd0 : staged[c].split ? 2'd2 : 2'd1;
      eligible[c] = staged_valid[c] && order_room[c] && (free_count_q >= COUNT_W'(req_need[c]) + reserve[c]);
    end
  end

  // AR ISSUE
  ar_state_e                        ar_state_q;
  logic                             ar_valid_q;
  logic        [     READ_ID_W-1:0] ar_id_q;
  logic        [   HOST_ADDR_W-1:0] ar_addr_q;
  logic        [               3:0] ar_len_q;
  logic        [   HOST_ADDR_W-1:0] second_addr_q;
  logic        [               3:0] second_len_q;
  logic        [               1:0] ar_client_q;
  logic                             ar_two_q;
  logic        [     READ_ID_W-1:0] ar_first_q;
  logic        [              15:0] ar_ctx_q;
  logic                             ar_marker_q;

  logic        [NUM_RD_CLIENTS-1:0] ar_grant;
  logic        [               1:0] ar_grant_index;
  logic                             ar_grant_valid;
  logic                             ar_pick;
  staged_req_t                      picked;
  logic                             ar_done;

  logic                             order_push;
  logic        [               1:0] order_push_client;
  order_t                           order_push_entry;

  sm_rr_arb #(
      .N(NUM_RD_CLIENTS)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible & {NUM_RD_CLIENTS{ar_state_q == AR_IDLE && !ar_marker_q}}),
      .advance    (ar_pick),
      .grant      (ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  assign ar_pick    = ar_grant_valid;
  assign staged_pop = ar_grant & {NUM_RD_CLIENTS{ar_pick}};
  assign picked     = staged[ar_grant_index];

  assign ar_done    = ar_valid_q && m_host_arready;

  // A marker takes its order entry in the cycle after its pick, from the
  // client and context registers, so that no path runs from the arbiter into
  // the order FIFOs. Nothing is picked in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_marker_q <= 1'b0;
    end else begin
      ar_marker_q <= ar_state_q == AR_IDLE && ar_pick && picked.marker;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_state_q <= AR_IDLE;
      ar_valid_q <= 1'b0;
    end else begin
      case (ar_state_q)
        AR_IDLE: begin
          if (ar_pick && !picked.marker) begin
            ar_state_q <= AR_FIRST;
            ar_valid_q <= 1'b1;
          end
        end
        AR_FIRST: begin
          if (ar_done) begin
            ar_state_q <= ar_two_q ? AR_SECOND : AR_IDLE;
            ar_valid_q <= ar_two_q;
          end
        end
        default: begin
          if (ar_done) begin
            ar_state_q <= AR_IDLE;
            ar_valid_q <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ar_state_q == AR_IDLE && ar_pick) begin
      ar_client_q   <= ar_grant_index;
      ar_two_q      <= picked.split;
      ar_first_q    <= alloc_id;
      ar_ctx_q      <= picked.req.ctx;
      ar_id_q       <= alloc_id;
      ar_addr_q     <= {picked.req.addr[HOST_ADDR_W-1:4], 4'b0000};
      ar_len_q      <= picked.first_len;
      second_addr_q <= {picked.req.addr[HOST_ADDR_W-1:12], picked.req.addr[11:8] + 4'd1, 8'h00};
      second_len_q  <= picked.second_len;
    end else if (ar_state_q == AR_FIRST && ar_done && ar_two_q) begin
      ar_id_q   <= alloc_id;
      ar_addr_q <= second_addr_q;
      ar_len_q  <= second_len_q;
    end
  end

  assign alloc_valid = (ar_state_q == AR_IDLE && ar_pick && !picked.marker)
                    || (ar_state_q == AR_FIRST && ar_done && ar_two_q);

  assign m_host_arid = HOST_ID_W'(ar_id_q);
  assign m_host_araddr = ar_addr_q;
  assign m_host_arlen = {4'b0000, ar_len_q};
  assign m_host_arsize = 3'd4;
  assign m_host_arburst = 2'b01;
  assign m_host_arvalid = ar_valid_q;

  // ORDER ENTRIES
  always_comb begin
    order_push = 1'b0;
    order_push_client = ar_client_q;
    order_push_entry = '{
        marker: 1'b0,
        two: ar_two_q,
        id_first: ar_first_q,
        id_second: ar_id_q,
        ctx: ar_ctx_q
    };
    if (ar_marker_q) begin
      order_push = 1'b1;
      order_push_entry = '{
          marker: 1'b1,
          two: 1'b0,
          id_first: '0,
          id_second: '0,
          ctx: ar_ctx_q
      };
    end else if (ar_done && (ar_state_q == AR_SECOND || !ar_two_q)) begin
      order_push = 1'b1;
    end
  end

  logic   [NUM_RD_CLIENTS-1:0] order_valid;
  logic   [NUM_RD_CLIENTS-1:0] order_queued;
  logic   [NUM_RD_CLIENTS-1:0] order_pop;
  order_t [NUM_RD_CLIENTS-1:0] order_head;

  // Each client's oldest entry waits in registers in front of its FIFO, so
  // the ID lookups at delivery start from flops. An entry that finds the
  // queue empty goes straight into the head.
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_order
    localparam int DEPTH = order_depth(c);
    logic                         push;
    logic                         refill;
    logic                         queued_valid;
    order_t                       queued;
    logic                         head_valid_q;
    order_t                       head_q;
    logic   [$clog2(DEPTH+1)-1:0] count;

    assign push   = order_push && (order_push_client == 2'(c));
    assign refill = !head_valid_q || order_pop[c];

    sm_fifo #(
        .WIDTH($bits(order_t)),
        .DEPTH(DEPTH)
    ) u_order (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push && !(refill && !queued_valid)),
        .in_ready (order_room[c]),
        .in_data  (order_push_entry),
        .out_valid(queued_valid),
        .out_ready(refill),
        .out_data (queued),
        .count    (count)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else if (refill) begin
        head_valid_q <= queued_valid || push;
      end
    end

    always_ff @(posedge clk) begin
      if (refill) begin
        head_q <= queued_valid ? queued : order_push_entry;
      end
    end

    assign order_valid[c]  = head_valid_q;
    assign order_queued[c] = queued_valid;
    assign order_head[c]   = head_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_count;
    assign unused_count = ^count;  // room comes from in_ready
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // READ DATA INTO LANDING SLOTS
  logic                                    r_valid_q;
  logic [   READ_ID_W-1:0]                 r_id_q;
  logic [ HOST_DATA_W-1:0]                 r_data_q;
  logic                                    r_error_q;
  logic                                    r_last_q;
  logic [NUM_READ_IDS-1:0][BEAT_CNT_W-1:0] beat_count_q;
  logic [NUM_READ_IDS-1:0]                 id_done_q;
  logic [NUM_READ_IDS-1:0]                 id_error_q;

  assign m_host_rready = live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_host_rvalid && m_host_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_host_rvalid && m_host_rready) begin
      r_id_q    <= m_host_rid[READ_ID_W-1:0];
      r_data_q  <= m_host_rdata;
      r_error_q <= m_host_rresp[1];
      r_last_q  <= m_host_rlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      id_done_q    <= '0;
      id_error_q   <= '0;
    end else begin
      if (r_valid_q) begin
        beat_count_q[r_id_q] <= beat_count_q[r_id_q] + 1'b1;
        id_error_q[r_id_q]   <= id_error_q[r_id_q] || r_error_q;
        id_done_q[r_id_q]    <= id_done_q[r_id_q] || r_last_q;
      end
      if (release_valid) begin
        beat_count_q[release_id] <= '0;
        id_error_q[release_id]   <= 1'b0;
        id_done_q[release_id]    <= 1'b0;
      end
    end
  end

  logic                             landing_rd_en;
  logic [$clog2(LANDING_DEPTH)-1:0] landing_rd_addr;
  logic [          HOST_DATA_W-1:0] landing_rd_data;

  sm_ram_1r1w #(
      .DEPTH(LANDING_DEPTH),
      .WIDTH(HOST_DATA_W)
  ) u_landing (
      .clk    (clk),
      .rd_en  (landing_rd_en),
      .rd_addr(landing_rd_addr),
      .rd_data(landing_rd_data),
      .wr_en  (r_valid_q),
      .wr_addr({r_id_q, beat_count_q[r_id_q][3:0]}),
      .wr_data(r_data_q)
  );

  // DELIVERY
  // Each client keeps its own cursor, and beats are granted one at a time to
  // a client with room, so a client that stops taking data never holds up
  // the others (the PRP walker above all).
  logic [NUM_RD_CLIENTS-1:0]                 cur_valid_q;
  logic [NUM_RD_CLIENTS-1:0]                 cur_marker_q;
  logic [NUM_RD_CLIENTS-1:0][ READ_ID_W-1:0] cur_id_q;
  logic [NUM_RD_CLIENTS-1:0][ READ_ID_W-1:0] cur_second_q;
  logic [NUM_RD_CLIENTS-1:0]                 cur_two_q;
  logic [NUM_RD_CLIENTS-1:0]                 cur_phase_q;
  logic [NUM_RD_CLIENTS-1:0][           3:0] cur_beat_q;
  logic [NUM_RD_CLIENTS-1:0][BEAT_CNT_W-1:0] cur_nbeats_q;
  logic [NUM_RD_CLIENTS-1:0]                 cur_error_q;
  logic [NUM_RD_CLIENTS-1:0][          15:0] cur_ctx_q;

  logic                                      pipe_valid_q;
  logic [               1:0]                 pipe_client_q;
  logic                                      pipe_marker_q;
  logic                                      pipe_last_q;
  logic                                      pipe_error_q;
  logic [              15:0]                 pipe_ctx_q;

  logic [NUM_RD_CLIENTS-1:0]                 out_room;
  logic [NUM_RD_CLIENTS-1:0][ OUT_CNT_W-1:0] out_count;
  logic [NUM_RD_CLIENTS-1:0]                 cur_load;
  logic [NUM_RD_CLIENTS-1:0]                 cur_landed;
  logic [NUM_RD_CLIENTS-1:0]                 cur_id_last;
  logic [NUM_RD_CLIENTS-1:0]                 cur_beat_error;
  logic [NUM_RD_CLIENTS-1:0]                 beat_request;
  logic [NUM_RD_CLIENTS-1:0]                 dl_grant;
  logic [               1:0]                 dl_grant_index;
  logic                                      dl_grant_valid;
  logic                                      dl_marker;
  logic                                      dl_issue;
  logic                                      dl_id_end;
  logic                                      dl_entry_end;
  logic [     READ_ID_W-1:0]                 dl_id;
  logic [               3:0]                 dl_beat;

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      logic [BEAT_CNT_W-1:0] landed;
      landed = beat_count_q[cur_id_q[c]];
      out_room[c] = ({1'b0, out_count[c]} + ((pipe_valid_q && pipe_client_q == 2'(c)) ? 4'd1 : 4'd0))
                    < (OUT_CNT_W + 1)'(OUT_DEPTH);
      if (streamed(c)) begin
        cur_load[c]       = !cur_valid_q[c] && order_valid[c];
        cur_landed[c]     = cur_marker_q[c] || ({1'b0, cur_beat_q[c]} < landed);
        cur_id_last[c]    = id_done_q[cur_id_q[c]] && ({1'b0, cur_beat_q[c]} == landed - 1'b1);
        cur_beat_error[c] = id_error_q[cur_id_q[c]];
      end else begin
        cur_load[c] = !cur_valid_q[c] && order_valid[c]
                   && (order_head[c].marker
                       || (id_done_q[order_head[c].id_first]
                           && (!order_head[c].two || id_done_q[order_head[c].id_second])));
        cur_landed[c] = 1'b1;
        cur_id_last[c] = ({1'b0, cur_beat_q[c]} == cur_nbeats_q[c] - 1'b1);
        cur_beat_error[c] = cur_error_q[c];
      end
      beat_request[c] = cur_valid_q[c] && out_room[c] && cur_landed[c];
    end
  end

  assign order_pop = cur_load;

  sm_rr_arb #(
      .N(NUM_RD_CLIENTS)
  ) u_dl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (beat_request),
      .advance    (dl_grant_valid),
      .grant      (dl_grant),
      .grant_index(dl_grant_index),
      .grant_valid(dl_grant_valid)
  );

  assign dl_marker = cur_marker_q[dl_grant_index];
  assign dl_id = cur_id_q[dl_grant_index];
  assign dl_beat = cur_beat_q[dl_grant_index];
  assign dl_issue = dl_grant_valid && !dl_marker;
  assign dl_id_end = dl_issue && cur_id_last[dl_grant_index];
  assign dl_entry_end = dl_grant_valid
                     && (dl_marker || (dl_id_end && (!cur_two_q[dl_grant_index] || cur_phase_q[dl_grant_index])));

  assign release_valid = dl_id_end;
  assign release_id = dl_id;
  assign landing_rd_en = dl_issue;
  assign landing_rd_addr = {dl_id, dl_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (cur_load[c]) begin
          cur_valid_q[c] <= 1'b1;
        end else if (dl_entry_end && dl_grant[c]) begin
          cur_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (cur_load[c]) begin
        cur_marker_q[c] <= order_head[c].marker;
        cur_id_q[c] <= order_head[c].id_first;
        cur_second_q[c] <= order_head[c].id_second;
        cur_two_q[c] <= order_head[c].two;
        cur_phase_q[c] <= 1'b0;
        cur_beat_q[c] <= '0;
        cur_nbeats_q[c] <= beat_count_q[order_head[c].id_first];
        cur_error_q[c]  <= id_error_q[order_head[c].id_first]
                        || (order_head[c].two && id_error_q[order_head[c].id_second]);
        cur_ctx_q[c] <= order_head[c].ctx;
      end else if (dl_issue && dl_grant[c]) begin
        if (dl_id_end) begin
          cur_id_q[c]     <= cur_second_q[c];
          cur_phase_q[c]  <= 1'b1;
          cur_beat_q[c]   <= '0;
          cur_nbeats_q[c] <= beat_count_q[cur_second_q[c]];
        end else begin
          cur_beat_q[c] <= cur_beat_q[c] + 1'b1;
        end
      end
    end
  end

  // One cycle for the landing read, then into the client's output queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= dl_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dl_grant_valid) begin
      pipe_client_q <= dl_grant_index;
      pipe_marker_q <= dl_marker;
      pipe_last_q   <= dl_entry_end;
      pipe_error_q  <= !dl_marker && cur_beat_error[dl_grant_index];
      pipe_ctx_q    <= cur_ctx_q[dl_grant_index];
    end
  end

  sm_host_rd_rsp_t pipe_out;

  assign pipe_out = '{
          data: pipe_marker_q ? '0 : landing_rd_data,
          last: pipe_last_q,
          error: pipe_error_q,
          ctx: pipe_ctx_q
      };

  logic [NUM_RD_CLIENTS-1:0] out_in_ready;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_out
    sm_fifo #(
        .WIDTH($bits(sm_host_rd_rsp_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pipe_valid_q && (pipe_client_q == 2'(c))),
        .in_ready (out_in_ready[c]),
        .in_data  (pipe_out),
        .out_valid(rsp_valid[c]),
        .out_ready(rsp_ready[c]),
        .out_data (rsp[c]),
        .count    (out_count[c])
    );
  end

  // IDLE
  assign idle = (staged_valid == '0) && (free_count_q == COUNT_W'(NUM_READ_IDS)) && (ar_state_q == AR_IDLE)
             && !ar_marker_q && (cur_valid_q == '0) && !pipe_valid_q && !r_valid_q
             && (order_valid == '0) && (rsp_valid == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{out_in_ready, m_host_rid[HOST_ID_W-1:READ_ID_W], m_host_rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
