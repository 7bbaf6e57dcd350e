// NVMe controller registers, doorbells, enable sequencing and MSI-X table.
module sm_regs
  import sm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // HOST REGISTER PORT
    /* verilator lint_off UNUSEDSIGNAL */
    // Accesses are word aligned, so the byte offset bits are not decoded.
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // CONTROL AND CONFIGURATION
    output sm_ctrl_t            regs_all_ctrl,
    output sm_admin_queue_cfg_t regs_all_admin_cfg,
    output sm_vendor_cfg_t      regs_all_vendor,

    // DOORBELLS AND INTERRUPTS
    output logic                           regs_queue_db_valid,
    output sm_doorbell_t                   regs_queue_db,
    input  logic                           queue_regs_db_ready,
    input  logic                           queue_regs_irq_valid,
    input  logic         [      VEC_W-1:0] queue_regs_irq_vector,
    output logic                           regs_queue_irq_ready,
    input  logic                           msix_function_mask,
    output logic         [NUM_VECTORS-1:0] regs_queue_vector_mask,
    output logic                           regs_queue_function_mask,
    input  logic         [NUM_VECTORS-1:0] queue_regs_pending,
    output logic                           regs_queue_msi_valid,
    output sm_msi_t                        regs_queue_msi,
    input  logic                           queue_regs_msi_ready,

    // UNIT STATUS
    input logic                          queue_regs_idle,
    input logic                          queue_regs_fatal,
    input logic                          admin_regs_idle,
    input logic                          dma_regs_idle,
    input logic                          vector_regs_idle,
    input logic                          recover_regs_idle,
    input logic                          sched_regs_idle,
    input logic                          wbuf_regs_idle,
    input logic [NUM_CHANNELS-1:0]       chan_regs_idle,
    input logic                          chunk_regs_scan_done,
    input logic                          chunk_regs_media_idle,     // record writes and padding
    input logic [NUM_CHANNELS-1:0][31:0] chan_regs_busy_count,
    input logic [            31:0]       sched_regs_pair_programs,
    input logic [            31:0]       sched_regs_pair_erases
);

  localparam int PBA_WORDS = (NUM_VECTORS + 31) / 32;
  localparam int PBA_WORD_W = (PBA_WORDS > 1) ? $clog2(PBA_WORDS) : 1;
  localparam int PBA_SLOTS = 1 << PBA_WORD_W;
  localparam int WORD_W = REG_ADDR_W - 2;
  localparam int IDLE_SETTLE = 4;  // idle cycles in a row that end a drain
  localparam int START_SETTLE = 4;  // cycles from enable before RDY may rise
  localparam int SETTLE_W = 3;

  // Register word addresses (byte address / 4)
  localparam logic [WORD_W-1:0] W_CAP_LO = REG_CAP[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_CAP_HI = W_CAP_LO + 1'b1;
  localparam logic [WORD_W-1:0] W_VS = REG_VS[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_CC = REG_CC[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_CSTS = REG_CSTS[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_AQA = REG_AQA[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_ASQ_LO = REG_ASQ[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_ASQ_HI = W_ASQ_LO + 1'b1;
  localparam logic [WORD_W-1:0] W_ACQ_LO = REG_ACQ[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_ACQ_HI = W_ACQ_LO + 1'b1;
  localparam logic [WORD_W-1:0] W_GUARD = REG_VENDOR[REG_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DLY_READ = W_GUARD + WORD_W'(1);
  localparam logic [WORD_W-1:0] W_DLY_PROG = W_GUARD + WORD_W'(2);
  localparam logic [WORD_W-1:0] W_DLY_ERASE = W_GUARD + WORD_W'(3);
  localparam logic [WORD_W-1:0] W_POLL = W_GUARD + WORD_W'(4);
  localparam logic [WORD_W-1:0] W_TO_READ = W_GUARD + WORD_W'(5);
  localparam logic [WORD_W-1:0] W_TO_PROG = W_GUARD + WORD_W'(6);
  localparam logic [WORD_W-1:0] W_TO_ERASE = W_GUARD + WORD_W'(7);
  localparam logic [WORD_W-1:0] W_ERASED = W_GUARD + WORD_W'(8);
  localparam logic [WORD_W-1:0] W_RETRIES = W_GUARD + WORD_W'(9);
  localparam logic [WORD_W-1:0] W_DRAIN = W_GUARD + WORD_W'(10);
  localparam logic [WORD_W-1:0] W_OFFSET = W_GUARD + WORD_W'(16);  // 0x4040, eight words
  localparam logic [WORD_W-1:0] W_BUSY = W_GUARD + WORD_W'(64);  // 0x4100, one word a channel
  localparam logic [WORD_W-1:0] W_PAIR_PROG = W_GUARD + WORD_W'(96);  // 0x4180
  localparam logic [WORD_W-1:0] W_PAIR_ERASE = W_GUARD + WORD_W'(97);

  // CAP fields
  localparam logic [15:0] CAP_MQES = 16'd1023;
  localparam logic CAP_CQR = 1'b1;
  localparam logic [1:0] CAP_AMS = 2'b01;
  localparam logic [7:0] CAP_TO = 8'd2;
  localparam logic [7:0] CAP_CSS = 8'h01;
  localparam logic [63:0] CAP_VALUE = {
    8'd0, 4'd0, 4'd0, 3'd0, CAP_CSS, 1'b0, 4'd0, CAP_TO, 5'd0, CAP_AMS, CAP_CQR, CAP_MQES
  };
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;

  // Vendor register reset values
  localparam logic [3:0] RST_GUARD = 4'd4;
  localparam logic [15:0] RST_DLY_READ = 16'd1600;
  localparam logic [15:0] RST_DLY_PROG = 16'd8000;
  localparam logic [15:0] RST_DLY_ERASE = 16'd16000;
  localparam logic [15:0] RST_POLL = 16'd64;
  localparam logic [23:0] RST_TIMEOUT = 24'hFF_FFFF;
  localparam logic [7:0] RST_ERASED = 8'd16;
  localparam logic [31:0] RST_DRAIN = 32'h0800_0000;

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_DOORBELL,
    ACC_TABLE_START,
    ACC_TABLE_WAIT,
    ACC_BRESP,
    ACC_RRESP
  } access_state_e;

  typedef enum logic [2:0] {
    CTRL_OFF,
    CTRL_START,
    CTRL_READY,
    CTRL_SHUTDOWN,
    CTRL_DRAIN,
    CTRL_SHUT_DONE
  } ctrl_state_e;

  typedef struct packed {
    logic       en;
    logic [2:0] css;
    logic [3:0] mps;
    logic [2:0] ams;
    logic [1:0] shn;
    logic [3:0] iosqes;
    logic [3:0] iocqes;
  } cc_t;

  // AXI HOLDING REGISTERS
  logic awready_q;
  logic aw_valid_q;
  logic [WORD_W-1:0] aw_word_q;
  logic wready_q;
  logic w_valid_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic arready_q;
  logic ar_valid_q;
  logic [WORD_W-1:0] ar_word_q;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic write_done;
  logic read_done;

  // ACCESS ENGINE
  access_state_e access_state_q;
  logic access_is_write_q;
  logic last_was_read_q;
  logic [31:0] rdata_q;
  logic start_write;
  logic start_read;
  logic write_full;
  logic [WORD_W-1:0] access_word;
  logic [31:0] read_value;

  // ADDRESS DECODE (of the access being started)
  logic hit_doorbell;
  logic hit_table;
  logic hit_pba;
  logic hit_offset;
  logic hit_busy;
  logic [QID_W-1:0] doorbell_queue;
  logic [9:0] table_word;

  // REGISTERS
  cc_t cc_q;
  logic [11:0] asqs_q;
  logic [11:0] acqs_q;
  logic [63:12] asq_q;
  logic [63:12] acq_q;
  sm_vendor_cfg_t vendor_q;
  logic [31:0] drain_limit_q;
  sm_doorbell_t doorbell_q;

  // CONTROLLER STATE
  ctrl_state_e ctrl_state_q;
  sm_ctrl_t ctrl_q;
  logic rdy_q;
  logic cfs_q;
  logic [1:0] shst_q;
  logic scanned_q;
  logic padded_q;
  logic abrupt_q;
  logic [31:0] drain_count_q;
  logic [SETTLE_W-1:0] settle_q;
  logic all_idle_q;
  logic admin_queues_valid;

  // MSI-X
  logic table_ready;
  logic table_start;
  logic table_done;
  logic [31:0] table_rdata;
  logic [PBA_WORDS*32-1:0] pba;
  logic [PBA_SLOTS-1:0][31:0] pba_words;  // padded, so a word index never passes the end

  // AXI CHANNELS
  // Each channel has one holding register. Ready comes from a flop that is
  // low in reset and high while the register is empty.
  assign aw_take = s_axil_awvalid && awready_q;
  assign w_take  = s_axil_wvalid && wready_q;
  assign ar_take = s_axil_arvalid && arready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q  <= 1'b0;
      aw_valid_q <= 1'b0;
      wready_q   <= 1'b0;
      w_valid_q  <= 1'b0;
      arready_q  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_valid_q <= 1'b1;
      end else if (write_done) begin
        aw_valid_q <= 1'b0;
      end
      if (w_take) begin
        w_valid_q <= 1'b1;
      end else if (write_done) begin
        w_valid_q <= 1'b0;
      end
      if (ar_take) begin
        ar_valid_q <= 1'b1;
      end else if (read_done) begin
        ar_valid_q <= 1'b0;
      end
      awready_q <= !(aw_take || (aw_valid_q && !write_done));
      wready_q  <= !(w_take || (w_valid_q && !write_done));
      arready_q <= !(ar_take || (ar_valid_q && !read_done));
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_word_q <= s_axil_awaddr[REG_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_word_q <= s_axil_araddr[REG_ADDR_W-1:2];
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_arready = arready_q;
  assign s_axil_bresp = 2'b00;
  assign s_axil_rresp = 2'b00;
  assign s_axil_bvalid = (access_state_q == ACC_BRESP);
  assign s_axil_rvalid = (access_state_q == ACC_RRESP);
  assign s_axil_rdata = rdata_q;
  assign write_done = s_axil_bvalid && s_axil_bready;
  assign read_done = s_axil_rvalid && s_axil_rready;

  // ACCESS SELECTION
  // One access runs at a time. Reads and writes alternate when both wait.
  assign write_full = aw_valid_q && w_valid_q;
  assign start_write = (access_state_q == ACC_IDLE) && write_full && (!ar_valid_q || last_was_read_q);
  assign start_read = (access_state_q == ACC_IDLE) && ar_valid_q && !start_write;
  assign access_word = start_write ? aw_word_q : ar_word_q;

  // ADDRESS DECODE
  assign hit_doorbell   = (access_word[13:10] == 4'h1)
                       && ({1'b0, access_word[9:1]} < 10'(NUM_QUEUES));
  assign hit_table = (access_word[13:10] == 4'h2) && (access_word[9:2] < 8'(NUM_VECTORS));
  assign hit_pba = (access_word[13:10] == 4'h3) && (access_word[9:0] < 10'(PBA_WORDS));
  assign hit_offset = (access_word[13:3] == W_OFFSET[13:3]);
  assign hit_busy       = (access_word[13:6] == W_BUSY[13:6])
                       && ({1'b0, access_word[5:0]} < 7'(NUM_CHANNELS));
  assign doorbell_queue = QID_W'(access_word[9:1]);

  // READ DATA
  always_comb begin
    read_value = '0;
    case (access_word)
      W_CAP_LO: read_value = CAP_VALUE[31:0];
      W_CAP_HI: read_value = CAP_VALUE[63:32];
      W_VS: read_value = VS_VALUE;
      W_CC:
      read_value = {
        8'd0, cc_q.iocqes, cc_q.iosqes, cc_q.shn, cc_q.ams, cc_q.mps, cc_q.css, 3'd0, cc_q.en
      };
      W_CSTS: read_value = {28'd0, shst_q, cfs_q, rdy_q};
      W_AQA: read_value = {4'd0, acqs_q, 4'd0, asqs_q};
      W_ASQ_LO: read_value = {asq_q[31:12], 12'd0};
      W_ASQ_HI: read_value = asq_q[63:32];
      W_ACQ_LO: read_value = {acq_q[31:12], 12'd0};
      W_ACQ_HI: read_value = acq_q[63:32];
      W_GUARD: read_value = 32'(vendor_q.read_guard);
      W_DLY_READ: read_value = 32'(vendor_q.poll_delay_read);
      W_DLY_PROG: read_value = 32'(vendor_q.poll_delay_prog);
      W_DLY_ERASE: read_value = 32'(vendor_q.poll_delay_erase);
      W_POLL: read_value = 32'(vendor_q.poll_interval);
      W_TO_READ: read_value = 32'(vendor_q.timeout_read);
      W_TO_PROG: read_value = 32'(vendor_q.timeout_prog);
      W_TO_ERASE: read_value = 32'(vendor_q.timeout_erase);
      W_ERASED: read_value = 32'(vendor_q.erased_zero_limit);
      W_RETRIES: read_value = 32'(vendor_q.retry_levels);
      W_DRAIN: read_value = drain_limit_q;
      W_PAIR_PROG: read_value = sched_regs_pair_programs;
      W_PAIR_ERASE: read_value = sched_regs_pair_erases;
      default: begin
        if (hit_offset) begin
          read_value = 32'(vendor_q.retry_offset[access_word[2:0]]);
        end else if (hit_busy) begin
          read_value = chan_regs_busy_count[access_word[CH_W-1:0]];
        end else if (hit_pba) begin
          read_value = pba_words[access_word[PBA_WORD_W-1:0]];
        end
      end
    endcase
  end

  // ACCESS ENGINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q    <= ACC_IDLE;
      access_is_write_q <= 1'b0;
      last_was_read_q   <= 1'b0;
      rdata_q           <= '0;
    end else begin
      case (access_state_q)
        ACC_IDLE: begin
          if (start_write) begin
            access_is_write_q <= 1'b1;
            last_was_read_q   <= 1'b0;
            if (w_strb_q != 4'hF) begin
              access_state_q <= ACC_BRESP;
            end else if (hit_doorbell) begin
              access_state_q <= (cc_q.en && rdy_q) ? ACC_DOORBELL : ACC_BRESP;
            end else if (hit_table) begin
              access_state_q <= ACC_TABLE_START;
            end else begin
              access_state_q <= ACC_BRESP;
            end
          end else if (start_read) begin
            access_is_write_q <= 1'b0;
            last_was_read_q   <= 1'b1;
            rdata_q           <= read_value;
            access_state_q    <= hit_table ? ACC_TABLE_START : ACC_RRESP;
          end
        end
        ACC_DOORBELL: begin
          if (queue_regs_db_ready) begin
            access_state_q <= ACC_BRESP;
          end
        end
        ACC_TABLE_START: begin
          if (table_ready) begin
            access_state_q <= ACC_TABLE_WAIT;
          end
        end
        ACC_TABLE_WAIT: begin
          if (table_done) begin
            rdata_q        <= table_rdata;
            access_state_q <= access_is_write_q ? ACC_BRESP : ACC_RRESP;
          end
        end
        ACC_BRESP: begin
          if (s_axil_bready) begin
            access_state_q <= ACC_IDLE;
          end
        end
        default: begin
          if (s_axil_rready) begin
            access_state_q <= ACC_IDLE;
          end
        end
      endcase
    end
  end

  // DOORBELL EVENT
  always_ff @(posedge clk) begin
    if (start_write && hit_doorbell) begin
      doorbell_q.is_cq <= aw_word_q[0];
      doorbell_q.qid   <= doorbell_queue;
      doorbell_q.value <= w_data_q[15:0];
    end
  end

  assign regs_queue_db_valid = (access_state_q == ACC_DOORBELL);
  assign regs_queue_db       = doorbell_q;

  // REGISTER WRITES
  // CSS, MPS and AMS take a write only while CC.EN reads 0, so one write can
  // set them together with EN.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q <= '0;
      asqs_q <= '0;
      acqs_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
      drain_limit_q <= RST_DRAIN;
      vendor_q <= '{
          read_guard: RST_GUARD,
          poll_delay_read: RST_DLY_READ,
          poll_delay_prog: RST_DLY_PROG,
          poll_delay_erase: RST_DLY_ERASE,
          poll_interval: RST_POLL,
          timeout_read: RST_TIMEOUT,
          timeout_prog: RST_TIMEOUT,
          timeout_erase: RST_TIMEOUT,
          erased_zero_limit: RST_ERASED,
          retry_levels: '0,
          retry_offset: '0
      };
    end else if (start_write && (w_strb_q == 4'hF)) begin
      case (aw_word_q)
        W_CC: begin
          cc_q.en     <= w_data_q[0];
          cc_q.shn    <= w_data_q[15:14];
          cc_q.iosqes <= w_data_q[19:16];
          cc_q.iocqes <= w_data_q[23:20];
          if (!cc_q.en) begin
            cc_q.css <= w_data_q[6:4];
            cc_q.mps <= w_data_q[10:7];
            cc_q.ams <= w_data_q[13:11];
          end
        end
        W_AQA: begin
          asqs_q <= w_data_q[11:0];
          acqs_q <= w_data_q[27:16];
        end
        W_ASQ_LO:    asq_q[31:12] <= w_data_q[31:12];
        W_ASQ_HI:    asq_q[63:32] <= w_data_q;
        W_ACQ_LO:    acq_q[31:12] <= w_data_q[31:12];
        W_ACQ_HI:    acq_q[63:32] <= w_data_q;
        W_GUARD:     vendor_q.read_guard <= w_data_q[3:0];
        W_DLY_READ:  vendor_q.poll_delay_read <= w_data_q[15:0];
        W_DLY_PROG:  vendor_q.poll_delay_prog <= w_data_q[15:0];
        W_DLY_ERASE: vendor_q.poll_delay_erase <= w_data_q[15:0];
        W_POLL:      vendor_q.poll_interval <= w_data_q[15:0];
        W_TO_READ:   vendor_q.timeout_read <= w_data_q[23:0];
        W_TO_PROG:   vendor_q.timeout_prog <= w_data_q[23:0];
        W_TO_ERASE:  vendor_q.timeout_erase <= w_data_q[23:0];
        W_ERASED:    vendor_q.erased_zero_limit <= w_data_q[7:0];
        W_RETRIES:   vendor_q.retry_levels <= w_data_q[RETRY_W-1:0];
        W_DRAIN:     drain_limit_q <= w_data_q;
        default: begin
          if (hit_offset) begin
            vendor_q.retry_offset[aw_word_q[2:0]] <= w_data_q[7:0];
          end
        end
      endcase
    end
  end

  // MSI-X TABLE AND PENDING BITS
  // The holding register of the running access stays put until its response.
  // An access waits while the table is still being cleared after reset.
  assign table_start = (access_state_q == ACC_TABLE_START) && table_ready;
  assign table_word  = access_is_write_q ? aw_word_q[9:0] : ar_word_q[9:0];

  logic msix_idle;  // no MSI-X message in flight
  logic function_mask_q;

  // The function mask is taken through one flop, which both the MSI-X logic
  // and the coalescing logic read, so that they agree on every request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      function_mask_q <= 1'b1;
    end else begin
      function_mask_q <= msix_function_mask;
    end
  end

  assign regs_queue_function_mask = function_mask_q;

  sm_regs_msix u_msix (
      .clk                  (clk),
      .rst_n                (rst_n),
      .acc_ready            (table_ready),
      .acc_start            (table_start),
      .acc_write            (access_is_write_q),
      .acc_vector           (VEC_W'(table_word[9:2])),
      .acc_word             (table_word[1:0]),
      .acc_wdata            (w_data_q),
      .acc_done             (table_done),
      .acc_rdata            (table_rdata),
      .pba                  (pba),
      .mask                 (regs_queue_vector_mask),
      .function_mask        (function_mask_q),
      .pending              (queue_regs_pending),
      .queue_regs_irq_valid (queue_regs_irq_valid),
      .queue_regs_irq_vector(queue_regs_irq_vector),
      .regs_queue_irq_ready (regs_queue_irq_ready),
      .regs_queue_msi_valid (regs_queue_msi_valid),
      .regs_queue_msi       (regs_queue_msi),
      .queue_regs_msi_ready (queue_regs_msi_ready),
      .msg_idle             (msix_idle)
  );

  assign pba_words = (PBA_SLOTS * 32)'(pba);

  // UNIT IDLE
  // A rebuild scan that has started always runs to its end, because the
  // enable after a drain does not scan again and a half-built table would
  // stay. sm_chunk has no idle output, so its scan done stands in for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_idle_q <= 1'b0;
    end else begin
      all_idle_q <= msix_idle && queue_regs_idle && admin_regs_idle && dma_regs_idle && vector_regs_idle
                 && recover_regs_idle && sched_regs_idle && wbuf_regs_idle && (&chan_regs_idle)
                 && (chunk_regs_scan_done || !scanned_q) && chunk_regs_media_idle;
    end
  end

  // ENABLE, DISABLE AND SHUTDOWN
  // A drain ends after the units have reported idle for IDLE_SETTLE cycles in
  // a row, because their idle outputs lag the cancel and fetch controls.
  assign admin_queues_valid = (asqs_q != '0) && (asqs_q < 12'd1024)
                           && (acqs_q != '0) && (acqs_q < 12'd1024);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state_q  <= CTRL_OFF;
      ctrl_q        <= '0;
      rdy_q         <= 1'b0;
      cfs_q         <= 1'b0;
      shst_q        <= 2'b00;
      scanned_q     <= 1'b0;
      padded_q      <= 1'b0;
      abrupt_q      <= 1'b0;
      drain_count_q <= '0;
      settle_q      <= '0;
    end else begin
      ctrl_q.scan_start   <= 1'b0;
      ctrl_q.pad_start    <= 1'b0;
      ctrl_q.queues_clear <= 1'b0;
      ctrl_q.unsafe_disable <= 1'b0;

      // idle and start settling
      if (((ctrl_state_q == CTRL_DRAIN) || (ctrl_state_q == CTRL_SHUTDOWN)) && !all_idle_q) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_W'(IDLE_SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end

      // completion drop timer
      if (ctrl_state_q == CTRL_DRAIN) begin
        if (drain_count_q < drain_limit_q) begin
          drain_count_q <= drain_count_q + 1'b1;
        end else begin
          ctrl_q.drop_cqe <= 1'b1;
        end
      end

      // a host port error on a queue entry is fatal to the controller
      if (queue_regs_fatal) begin
        cfs_q <= 1'b1;
      end

      case (ctrl_state_q)
        CTRL_OFF: begin
          shst_q <= (cc_q.shn != 2'b00) ? 2'b10 : 2'b00;
          if (!cc_q.en) begin
            cfs_q <= 1'b0;
          end else if (!cfs_q) begin
            if (admin_queues_valid) begin
              ctrl_state_q      <= CTRL_START;
              ctrl_q.enabled    <= 1'b1;
              ctrl_q.fetch      <= 1'b1;
              ctrl_q.scan_start <= !scanned_q;
              scanned_q         <= 1'b1;
              shst_q            <= 2'b00;
              settle_q          <= '0;
            end else begin
              cfs_q <= 1'b1;
            end
          end
        end
        CTRL_START, CTRL_READY: begin
          if ((ctrl_state_q == CTRL_START) && chunk_regs_scan_done
              && (settle_q >= SETTLE_W'(START_SETTLE))) begin
            ctrl_state_q <= CTRL_READY;
            rdy_q        <= 1'b1;
          end
          if (!cc_q.en || (cc_q.shn[1] == 1'b1)) begin
            ctrl_state_q          <= CTRL_DRAIN;
            ctrl_q.unsafe_disable <= !cc_q.en;
            ctrl_q.fetch          <= 1'b0;
            ctrl_q.cancel         <= 1'b1;
            abrupt_q              <= cc_q.en;
            shst_q                <= cc_q.en ? 2'b01 : 2'b00;
            drain_count_q         <= '0;
            settle_q              <= '0;
          end else if (cc_q.shn == 2'b01) begin
            ctrl_state_q <= CTRL_SHUTDOWN;
            ctrl_q.fetch <= 1'b0;
            shst_q       <= 2'b01;
            settle_q     <= '0;
            padded_q     <= 1'b0;
          end
        end
        CTRL_SHUTDOWN: begin
          if (!cc_q.en || (cc_q.shn[1] == 1'b1)) begin
            ctrl_state_q          <= CTRL_DRAIN;
            ctrl_q.unsafe_disable <= !cc_q.en;
            ctrl_q.cancel         <= 1'b1;
            abrupt_q              <= cc_q.en;
            shst_q                <= cc_q.en ? 2'b01 : 2'b00;
            drain_count_q         <= '0;
            settle_q              <= '0;
          end else if (settle_q == SETTLE_W'(IDLE_SETTLE)) begin
            // Padding starts once every fetched command has ended, and the
            // shutdown completes when the units are idle again after it.
            if (!padded_q) begin
              ctrl_q.pad_start <= 1'b1;
              padded_q         <= 1'b1;
              settle_q         <= '0;
            end else begin
              ctrl_state_q <= CTRL_SHUT_DONE;
              shst_q       <= 2'b10;
            end
          end
        end
        CTRL_DRAIN: begin
          if (!cc_q.en) begin
            abrupt_q <= 1'b0;
          end
          if (settle_q == SETTLE_W'(IDLE_SETTLE)) begin
            ctrl_q.cancel   <= 1'b0;
            ctrl_q.drop_cqe <= 1'b0;
            if (abrupt_q && cc_q.en) begin
              ctrl_state_q <= CTRL_SHUT_DONE;
              shst_q       <= 2'b10;
            end else begin
              ctrl_state_q        <= CTRL_OFF;
              ctrl_q.enabled      <= 1'b0;
              ctrl_q.queues_clear <= 1'b1;
              rdy_q               <= 1'b0;
              shst_q              <= 2'b00;
            end
          end
        end
        default: begin
          if (!cc_q.en) begin
            ctrl_state_q  <= CTRL_DRAIN;
            ctrl_q.cancel <= 1'b1;
            abrupt_q      <= 1'b0;
            drain_count_q <= '0;
            settle_q      <= '0;
          end
        end
      endcase
    end
  end

  // UNIT CONFIGURATION
  assign regs_all_ctrl             = ctrl_q;
  assign regs_all_vendor           = vendor_q;
  assign regs_all_admin_cfg.iosqes = cc_q.iosqes;
  assign regs_all_admin_cfg.iocqes = cc_q.iocqes;
  assign regs_all_admin_cfg.ams    = cc_q.ams;
  assign regs_all_admin_cfg.mps    = cc_q.mps;
  assign regs_all_admin_cfg.asqs   = asqs_q;
  assign regs_all_admin_cfg.acqs   = acqs_q;
  assign regs_all_admin_cfg.asq    = {asq_q, 12'd0};
  assign regs_all_admin_cfg.acq    = {acq_q, 12'd0};

endmodule
