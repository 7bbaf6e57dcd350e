// Clock and port packing around sm_top for the Python testbench.
module sm_tb
  import sm_pkg::*;
();

  localparam int CLOCK_HALF_PS = 870;
  localparam int MAX_DIES      = 8;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CLOCK_HALF_PS * 1ps) clk = ~clk;

  // REGISTER PORT
  logic [REG_ADDR_W-1:0] s_axil_awaddr;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [31:0]           s_axil_wdata;
  logic [3:0]            s_axil_wstrb;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [1:0]            s_axil_bresp;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [REG_ADDR_W-1:0] s_axil_araddr;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [31:0]           s_axil_rdata;
  logic [1:0]            s_axil_rresp;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;

  // HOST MEMORY PORT
  logic [HOST_ID_W-1:0]   m_host_awid;
  logic [HOST_ADDR_W-1:0] m_host_awaddr;
  logic [7:0]             m_host_awlen;
  logic [2:0]             m_host_awsize;
  logic [1:0]             m_host_awburst;
  logic                   m_host_awvalid;
  logic                   m_host_awready;
  logic [HOST_DATA_W-1:0] m_host_wdata;
  logic [15:0]            m_host_wstrb;
  logic                   m_host_wlast;
  logic                   m_host_wvalid;
  logic                   m_host_wready;
  logic [HOST_ID_W-1:0]   m_host_bid;
  logic [1:0]             m_host_bresp;
  logic                   m_host_bvalid;
  logic                   m_host_bready;
  logic [HOST_ID_W-1:0]   m_host_arid;
  logic [HOST_ADDR_W-1:0] m_host_araddr;
  logic [7:0]             m_host_arlen;
  logic [2:0]             m_host_arsize;
  logic [1:0]             m_host_arburst;
  logic                   m_host_arvalid;
  logic                   m_host_arready;
  logic [HOST_ID_W-1:0]   m_host_rid;
  logic [HOST_DATA_W-1:0] m_host_rdata;
  logic [1:0]             m_host_rresp;
  logic                   m_host_rlast;
  logic                   m_host_rvalid;
  logic                   m_host_rready;

  // DRAM PORT
  logic [DRAM_ID_W-1:0]   m_dram_awid;
  logic [DRAM_ADDR_W-1:0] m_dram_awaddr;
  logic [7:0]             m_dram_awlen;
  logic [2:0]             m_dram_awsize;
  logic [1:0]             m_dram_awburst;
  logic                   m_dram_awvalid;
  logic                   m_dram_awready;
  logic [DRAM_DATA_W-1:0] m_dram_wdata;
  logic [15:0]            m_dram_wstrb;
  logic                   m_dram_wlast;
  logic                   m_dram_wvalid;
  logic                   m_dram_wready;
  logic [DRAM_ID_W-1:0]   m_dram_bid;
  logic [1:0]             m_dram_bresp;
  logic                   m_dram_bvalid;
  logic                   m_dram_bready;
  logic [DRAM_ID_W-1:0]   m_dram_arid;
  logic [DRAM_ADDR_W-1:0] m_dram_araddr;
  logic [7:0]             m_dram_arlen;
  logic [2:0]             m_dram_arsize;
  logic [1:0]             m_dram_arburst;
  logic                   m_dram_arvalid;
  logic                   m_dram_arready;
  logic [DRAM_ID_W-1:0]   m_dram_rid;
  logic [DRAM_DATA_W-1:0] m_dram_rdata;
  logic [1:0]             m_dram_rresp;
  logic                   m_dram_rlast;
  logic                   m_dram_rvalid;
  logic                   m_dram_rready;

  // NAND CHANNELS
  logic [NUM_CHANNELS-1:0][DIES_PER_CHANNEL-1:0] nand_ce_n;
  logic [NUM_CHANNELS-1:0]                       nand_cle;
  logic [NUM_CHANNELS-1:0]                       nand_ale;
  logic [NUM_CHANNELS-1:0]                       nand_we_n;
  logic [NUM_CHANNELS-1:0]                       nand_re_n;
  logic [NUM_CHANNELS-1:0][NAND_DQ_W-1:0]        nand_dq_o;
  logic [NUM_CHANNELS-1:0]                       nand_dq_oe;
  logic [NUM_CHANNELS-1:0][NAND_DQ_W-1:0]        nand_dq_i;
  logic [NUM_CHANNELS-1:0]                       nand_dqs_i;

`ifdef VERILATOR
  // Register port outputs as the design drives them, before the copies
  // that the register master reads (see MODEL READS)
  logic        axil_awready;
  logic        axil_wready;
  logic [1:0]  axil_bresp;
  logic        axil_bvalid;
  logic        axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0]  axil_rresp;
  logic        axil_rvalid;
`endif

  // The testbench drives the function mask of the endpoint.
  logic msix_function_mask = 1'b0;

  sm_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .msix_function_mask(msix_function_mask),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_rready (s_axil_rready),
`ifdef VERILATOR
    .s_axil_awready(axil_awready),
    .s_axil_wready (axil_wready),
    .s_axil_bresp  (axil_bresp),
    .s_axil_bvalid (axil_bvalid),
    .s_axil_arready(axil_arready),
    .s_axil_rdata  (axil_rdata),
    .s_axil_rresp  (axil_rresp),
    .s_axil_rvalid (axil_rvalid),
`else
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
`endif
    .m_host_awid   (m_host_awid),
    .m_host_awaddr (m_host_awaddr),
    .m_host_awlen  (m_host_awlen),
    .m_host_awsize (m_host_awsize),
    .m_host_awburst(m_host_awburst),
    .m_host_awvalid(m_host_awvalid),
    .m_host_awready(m_host_awready),
    .m_host_wdata  (m_host_wdata),
    .m_host_wstrb  (m_host_wstrb),
    .m_host_wlast  (m_host_wlast),
    .m_host_wvalid (m_host_wvalid),
    .m_host_wready (m_host_wready),
    .m_host_bid    (m_host_bid),
    .m_host_bresp  (m_host_bresp),
    .m_host_bvalid (m_host_bvalid),
    .m_host_bready (m_host_bready),
    .m_host_arid   (m_host_arid),
    .m_host_araddr (m_host_araddr),
    .m_host_arlen  (m_host_arlen),
    .m_host_arsize (m_host_arsize),
    .m_host_arburst(m_host_arburst),
    .m_host_arvalid(m_host_arvalid),
    .m_host_arready(m_host_arready),
    .m_host_rid    (m_host_rid),
    .m_host_rdata  (m_host_rdata),
    .m_host_rresp  (m_host_rresp),
    .m_host_rlast  (m_host_rlast),
    .m_host_rvalid (m_host_rvalid),
    .m_host_rready (m_host_rready),
    .m_dram_awid   (m_dram_awid),
    .m_dram_awaddr (m_dram_awaddr),
    .m_dram_awlen  (m_dram_awlen),
    .m_dram_awsize (m_dram_awsize),
    .m_dram_awburst(m_dram_awburst),
    .m_dram_awvalid(m_dram_awvalid),
    .m_dram_awready(m_dram_awready),
    .m_dram_wdata  (m_dram_wdata),
    .m_dram_wstrb  (m_dram_wstrb),
    .m_dram_wlast  (m_dram_wlast),
    .m_dram_wvalid (m_dram_wvalid),
    .m_dram_wready (m_dram_wready),
    .m_dram_bid    (m_dram_bid),
    .m_dram_bresp  (m_dram_bresp),
    .m_dram_bvalid (m_dram_bvalid),
    .m_dram_bready (m_dram_bready),
    .m_dram_arid   (m_dram_arid),
    .m_dram_araddr (m_dram_araddr),
    .m_dram_arlen  (m_dram_arlen),
    .m_dram_arsize (m_dram_arsize),
    .m_dram_arburst(m_dram_arburst),
    .m_dram_arvalid(m_dram_arvalid),
    .m_dram_arready(m_dram_arready),
    .m_dram_rid    (m_dram_rid),
    .m_dram_rdata  (m_dram_rdata),
    .m_dram_rresp  (m_dram_rresp),
    .m_dram_rlast  (m_dram_rlast),
    .m_dram_rvalid (m_dram_rvalid),
    .m_dram_rready (m_dram_rready),
    .nand_ce_n     (nand_ce_n),
    .nand_cle      (nand_cle),
    .nand_ale      (nand_ale),
    .nand_we_n     (nand_we_n),
    .nand_re_n     (nand_re_n),
    .nand_dq_o     (nand_dq_o),
    .nand_dq_oe    (nand_dq_oe),
    .nand_dq_i     (nand_dq_i),
    .nand_dqs_i    (nand_dqs_i)
  );

  // PYTHON-DRIVEN INPUTS
  // The models write these at the rising edge without waiting for the
  // write phase, so they pass a falling-edge register before the design
  // sees them. That keeps the design from sampling a value written in the
  // same time step as the edge.
  logic [2:0]  host_drive_ready;  // wready, awready, arready
  logic [8:0]  host_drive_b;      // bvalid, bresp, bid
  logic [9:0]  host_drive_r;      // rvalid, rlast, rresp, rid
  logic [31:0] host_drive_rdata [4];
  logic [2:0]  dram_drive_ready;
  logic [8:0]  dram_drive_b;
  logic [9:0]  dram_drive_r;
  logic [31:0] dram_drive_rdata [4];
  logic [16:0] nand_drive [NUM_CHANNELS];  // dqs, dq

  always_ff @(negedge clk) begin
    m_host_arready <= host_drive_ready[0];
    m_host_awready <= host_drive_ready[1];
    m_host_wready  <= host_drive_ready[2];
    m_host_bid     <= host_drive_b[HOST_ID_W-1:0];
    m_host_bresp   <= host_drive_b[7:6];
    m_host_bvalid  <= host_drive_b[8];
    m_host_rid     <= host_drive_r[HOST_ID_W-1:0];
    m_host_rresp   <= host_drive_r[7:6];
    m_host_rlast   <= host_drive_r[8];
    m_host_rvalid  <= host_drive_r[9];
    m_host_rdata   <= {host_drive_rdata[3], host_drive_rdata[2], host_drive_rdata[1], host_drive_rdata[0]};
    m_dram_arready <= dram_drive_ready[0];
    m_dram_awready <= dram_drive_ready[1];
    m_dram_wready  <= dram_drive_ready[2];
    m_dram_bid     <= dram_drive_b[DRAM_ID_W-1:0];
    m_dram_bresp   <= dram_drive_b[7:6];
    m_dram_bvalid  <= dram_drive_b[8];
    m_dram_rid     <= dram_drive_r[DRAM_ID_W-1:0];
    m_dram_rresp   <= dram_drive_r[7:6];
    m_dram_rlast   <= dram_drive_r[8];
    m_dram_rvalid  <= dram_drive_r[9];
    m_dram_rdata   <= {dram_drive_rdata[3], dram_drive_rdata[2], dram_drive_rdata[1], dram_drive_rdata[0]};
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_nand_drive
    always_ff @(negedge clk) begin
      nand_dq_i[channel]  <= nand_drive[channel][15:0];
      nand_dqs_i[channel] <= nand_drive[channel][16];
    end
  end

  // PACKED OUTPUTS FOR THE MODELS
  // Every word is at most 32 bits, so the models read each one in one call.
  logic [19:0] host_ar_info;  // valid, burst, size, len, id
  logic [31:0] host_araddr_lo;
  logic [31:0] host_araddr_hi;
  logic [19:0] host_aw_info;
  logic [31:0] host_awaddr_lo;
  logic [31:0] host_awaddr_hi;
  logic [17:0] host_w_info;   // valid, last, strobes
  logic [31:0] host_wdata [4];
  logic [1:0]  host_ready_info;  // rready, bready
  logic [19:0] dram_ar_info;
  logic [31:0] dram_araddr_lo;
  logic [31:0] dram_araddr_hi;
  logic [19:0] dram_aw_info;
  logic [31:0] dram_awaddr_lo;
  logic [31:0] dram_awaddr_hi;
  logic [17:0] dram_w_info;
  logic [31:0] dram_wdata [4];
  logic [1:0]  dram_ready_info;
  logic [31:0] nand_bus [NUM_CHANNELS];  // oe, re_n, we_n, ale, cle, ce_n, dq
  logic [2:0]  host_valids;  // wvalid, awvalid, arvalid
  logic [2:0]  dram_valids;
  logic [15:0] nand_active;
  logic        tb_wake;

  // Live values, before the copies that the models read
  logic [$bits(host_ar_info)-1:0] host_ar_info_now;
  logic [$bits(host_araddr_lo)-1:0] host_araddr_lo_now;
  logic [$bits(host_araddr_hi)-1:0] host_araddr_hi_now;
  logic [$bits(host_aw_info)-1:0] host_aw_info_now;
  logic [$bits(host_awaddr_lo)-1:0] host_awaddr_lo_now;
  logic [$bits(host_awaddr_hi)-1:0] host_awaddr_hi_now;
  logic [$bits(host_w_info)-1:0] host_w_info_now;
  logic [$bits(host_ready_info)-1:0] host_ready_info_now;
  logic [$bits(dram_ar_info)-1:0] dram_ar_info_now;
  logic [$bits(dram_araddr_lo)-1:0] dram_araddr_lo_now;
  logic [$bits(dram_araddr_hi)-1:0] dram_araddr_hi_now;
  logic [$bits(dram_aw_info)-1:0] dram_aw_info_now;
  logic [$bits(dram_awaddr_lo)-1:0] dram_awaddr_lo_now;
  logic [$bits(dram_awaddr_hi)-1:0] dram_awaddr_hi_now;
  logic [$bits(dram_w_info)-1:0] dram_w_info_now;
  logic [$bits(dram_ready_info)-1:0] dram_ready_info_now;
  logic [$bits(host_valids)-1:0] host_valids_now;
  logic [$bits(dram_valids)-1:0] dram_valids_now;
  logic [31:0] host_wdata_now [4];
  logic [31:0] dram_wdata_now [4];
  logic [31:0] nand_bus_now [NUM_CHANNELS];
  logic [15:0] nand_active_now;

  assign host_ar_info_now    = {m_host_arvalid, m_host_arburst, m_host_arsize, m_host_arlen, m_host_arid};
  assign host_araddr_lo_now  = m_host_araddr[31:0];
  assign host_araddr_hi_now  = m_host_araddr[63:32];
  assign host_aw_info_now    = {m_host_awvalid, m_host_awburst, m_host_awsize, m_host_awlen, m_host_awid};
  assign host_awaddr_lo_now  = m_host_awaddr[31:0];
  assign host_awaddr_hi_now  = m_host_awaddr[63:32];
  assign host_w_info_now     = {m_host_wvalid, m_host_wlast, m_host_wstrb};
  assign host_ready_info_now = {m_host_rready, m_host_bready};
  assign dram_ar_info_now    = {m_dram_arvalid, m_dram_arburst, m_dram_arsize, m_dram_arlen, 1'b0, m_dram_arid};
  assign dram_araddr_lo_now  = m_dram_araddr;
  assign dram_araddr_hi_now  = '0;
  assign dram_aw_info_now    = {m_dram_awvalid, m_dram_awburst, m_dram_awsize, m_dram_awlen, 1'b0, m_dram_awid};
  assign dram_awaddr_lo_now  = m_dram_awaddr;
  assign dram_awaddr_hi_now  = '0;
  assign dram_w_info_now     = {m_dram_wvalid, m_dram_wlast, m_dram_wstrb};
  assign dram_ready_info_now = {m_dram_rready, m_dram_bready};
  assign host_valids_now     = {m_host_wvalid, m_host_awvalid, m_host_arvalid};
  assign dram_valids_now     = {m_dram_wvalid, m_dram_awvalid, m_dram_arvalid};

  for (genvar word = 0; word < 4; word++) begin : gen_wdata
    assign host_wdata_now[word] = m_host_wdata[32*word+:32];
    assign dram_wdata_now[word] = m_dram_wdata[32*word+:32];
  end

  for (genvar channel = 0; channel < 16; channel++) begin : gen_nand_bus
    if (channel < NUM_CHANNELS) begin : gen_used
      logic [MAX_DIES-1:0] ce_n_padded;
      assign ce_n_padded = {{(MAX_DIES - DIES_PER_CHANNEL) {1'b1}}, nand_ce_n[channel]};
      assign nand_bus_now[channel] = {
        3'b000,
        nand_dq_oe[channel],
        nand_re_n[channel],
        nand_we_n[channel],
        nand_ale[channel],
        nand_cle[channel],
        ce_n_padded,
        nand_dq_o[channel]
      };
      assign nand_active_now[channel] = !(&nand_ce_n[channel]) || !nand_we_n[channel] || !nand_re_n[channel];
    end else begin : gen_unused
      assign nand_active_now[channel] = 1'b0;
    end
  end

  assign tb_wake = m_host_arvalid || m_host_awvalid || m_host_wvalid
                || m_dram_arvalid || m_dram_awvalid || m_dram_wvalid
                || (|nand_active_now);

  // MODEL READS
  // The models read these words at the rising edge and take them as the
  // values of the cycle before it. Verilator calls them back after the
  // edge's own updates, so there every word is registered at the rising
  // edge to keep that meaning. The wake request stays on the live values.
`ifdef VERILATOR
  // The register master reads the port's outputs at the rising edge as
  // well, and wakes on a rising valid or ready, so they pass a falling-edge
  // register. Read live, an arready that rose at the edge looked like a
  // handshake the design never saw. Registered at the rising edge, an rvalid
  // held for one cycle was over before the master looked.
  always_ff @(negedge clk) begin
    s_axil_awready <= axil_awready;
    s_axil_wready <= axil_wready;
    s_axil_bresp <= axil_bresp;
    s_axil_bvalid <= axil_bvalid;
    s_axil_arready <= axil_arready;
    s_axil_rdata <= axil_rdata;
    s_axil_rresp <= axil_rresp;
    s_axil_rvalid <= axil_rvalid;
  end

  always_ff @(posedge clk) begin
    host_ar_info <= host_ar_info_now;
    host_araddr_lo <= host_araddr_lo_now;
    host_araddr_hi <= host_araddr_hi_now;
    host_aw_info <= host_aw_info_now;
    host_awaddr_lo <= host_awaddr_lo_now;
    host_awaddr_hi <= host_awaddr_hi_now;
    host_w_info <= host_w_info_now;
    host_ready_info <= host_ready_info_now;
    dram_ar_info <= dram_ar_info_now;
    dram_araddr_lo <= dram_araddr_lo_now;
    dram_araddr_hi <= dram_araddr_hi_now;
    dram_aw_info <= dram_aw_info_now;
    dram_awaddr_lo <= dram_awaddr_lo_now;
    dram_awaddr_hi <= dram_awaddr_hi_now;
    dram_w_info <= dram_w_info_now;
    dram_ready_info <= dram_ready_info_now;
    host_valids <= host_valids_now;
    dram_valids <= dram_valids_now;
    host_wdata <= host_wdata_now;
    dram_wdata <= dram_wdata_now;
    nand_bus <= nand_bus_now;
    nand_active <= nand_active_now;
  end
`else
  always_comb begin
    host_ar_info = host_ar_info_now;
    host_araddr_lo = host_araddr_lo_now;
    host_araddr_hi = host_araddr_hi_now;
    host_aw_info = host_aw_info_now;
    host_awaddr_lo = host_awaddr_lo_now;
    host_awaddr_hi = host_awaddr_hi_now;
    host_w_info = host_w_info_now;
    host_ready_info = host_ready_info_now;
    dram_ar_info = dram_ar_info_now;
    dram_araddr_lo = dram_araddr_lo_now;
    dram_araddr_hi = dram_araddr_hi_now;
    dram_aw_info = dram_aw_info_now;
    dram_awaddr_lo = dram_awaddr_lo_now;
    dram_awaddr_hi = dram_awaddr_hi_now;
    dram_w_info = dram_w_info_now;
    dram_ready_info = dram_ready_info_now;
    host_valids = host_valids_now;
    dram_valids = dram_valids_now;
    host_wdata = host_wdata_now;
    dram_wdata = dram_wdata_now;
    nand_bus = nand_bus_now;
    nand_active = nand_active_now;
  end
`endif

  // STARTING VALUES
  // Only the testbench side starts known, before the models take over.
  // The reset falls 1 ps after time zero, so that every simulator sees the
  // fall as an event. With a fall at time zero, Verilator left the design
  // out of reset at the first clock edge, with its random start values.
  initial begin
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
  end

  initial begin
    host_drive_ready = '0;
    host_drive_b     = '0;
    host_drive_r     = '0;
    dram_drive_ready = '0;
    dram_drive_b     = '0;
    dram_drive_r     = '0;
    for (int word = 0; word < 4; word++) begin
      host_drive_rdata[word] = '0;
      dram_drive_rdata[word] = '0;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      nand_drive[channel] = '0;
    end
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  end

endmodule
