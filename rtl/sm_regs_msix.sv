// MSI-X table, pending bits and message requests for sm_queue.
module sm_regs_msix
  import sm_pkg::*;
#(
    localparam int PBA_WORDS = (NUM_VECTORS + 31) / 32
) (
    input logic clk,
    input logic rst_n,

    // REGISTER ACCESS
    output logic                    acc_ready,      // table cleared and no access running
    input  logic                    acc_start,      // one-cycle pulse, only while ready
    input  logic                    acc_write,
    input  logic [       VEC_W-1:0] acc_vector,
    input  logic [             1:0] acc_word,       // 0 addr low, 1 addr high, 2 data, 3 control
    input  logic [            31:0] acc_wdata,
    output logic                    acc_done,       // one-cycle pulse, read data valid
    output logic [            31:0] acc_rdata,
    output logic [PBA_WORDS*32-1:0] pba,
    output logic [ NUM_VECTORS-1:0] mask,           // vector control mask bits
    input  logic                    function_mask,
    input  logic [ NUM_VECTORS-1:0] pending,        // pending bits, kept by sm_queue

    // MESSAGES
    input  logic                queue_regs_irq_valid,
    input  logic    [VEC_W-1:0] queue_regs_irq_vector,
    output logic                regs_queue_irq_ready,
    output logic                regs_queue_msi_valid,
    output sm_msi_t             regs_queue_msi,
    input  logic                queue_regs_msi_ready,
    output logic                msg_idle                // no message being looked up or offered
);

  localparam int TABLE_W = 94;  // {data, addr high, addr low [31:2]}

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_DATA
  } acc_state_e;

  typedef enum logic [1:0] {
    MSG_IDLE,
    MSG_READ,
    MSG_DATA,
    MSG_SEND
  } msg_state_e;

  acc_state_e                    acc_state_q;
  msg_state_e                    msg_state_q;
  logic       [ NUM_VECTORS-1:0] mask_q;
  logic       [VECTOR_SLOTS-1:0] mask_span;  // padded, so a vector number never passes the end
  logic       [       VEC_W-1:0] init_index_q;
  logic                          init_done_q;
  logic                          acc_write_q;
  logic       [       VEC_W-1:0] acc_vector_q;
  logic       [             1:0] acc_word_q;
  logic       [            31:0] acc_wdata_q;
  logic                          acc_done_q;
  logic       [            31:0] acc_rdata_q;
  logic       [       VEC_W-1:0] msg_vector_q;
  sm_msi_t                       msi_q;

  logic                          ram_rd_en;
  logic       [       VEC_W-1:0] ram_rd_addr;
  logic       [     TABLE_W-1:0] ram_rd_data;
  logic                          ram_wr_en;
  logic       [       VEC_W-1:0] ram_wr_addr;
  logic       [     TABLE_W-1:0] ram_wr_data;
  logic       [     TABLE_W-1:0] merged_entry;
  logic                          acc_table_read;
  logic                          msg_table_read;
  logic                          irq_take;
  logic                          irq_masked;

  // TABLE STORAGE
  // Entries are cleared by a counter after reset so that a read of an entry
  // the host never wrote returns zero instead of an unknown value.
  sm_ram_1r1w #(
      .DEPTH(VECTOR_SLOTS),
      .WIDTH(TABLE_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= (init_index_q == VEC_W'(NUM_VECTORS - 1));
    end
  end

  // READ PORT
  // Register accesses take the read port first. A message read waits, and
  // never finds its data overwritten, because an access reads only once.
  assign acc_table_read = (acc_state_q == ACC_IDLE) && acc_start && (acc_word != 2'd3);
  assign msg_table_read = (msg_state_q == MSG_READ) && !acc_table_read;
  assign ram_rd_en      = acc_table_read || msg_table_read;
  assign ram_rd_addr    = acc_table_read ? acc_vector : msg_vector_q;

  // WRITE PORT
  always_comb begin
    merged_entry = ram_rd_data;
    case (acc_word_q)
      2'd0:    merged_entry[29:0]  = acc_wdata_q[31:2];
      2'd1:    merged_entry[61:30] = acc_wdata_q;
      default: merged_entry[93:62] = acc_wdata_q;
    endcase
  end

  assign ram_wr_en   = !init_done_q || ((acc_state_q == ACC_DATA) && acc_write_q);
  assign ram_wr_addr = init_done_q ? acc_vector_q : init_index_q;
  assign ram_wr_data = init_done_q ? merged_entry : '0;

  // REGISTER ACCESS
  always_ff @(posedge clk) begin
    if (acc_start && (acc_state_q == ACC_IDLE)) begin
      acc_write_q  <= acc_write;
      acc_vector_q <= acc_vector;
      acc_word_q   <= acc_word;
      acc_wdata_q  <= acc_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      acc_done_q  <= 1'b0;
      acc_rdata_q <= '0;
      mask_q      <= '1;
    end else begin
      acc_done_q <= 1'b0;
      case (acc_state_q)
        ACC_IDLE: begin
          if (acc_start) begin
            if (acc_word == 2'd3) begin
              acc_done_q  <= 1'b1;
              acc_rdata_q <= {31'd0, mask_span[acc_vector]};
              if (acc_write) begin
                mask_q[acc_vector] <= acc_wdata[0];
              end
            end else begin
              acc_state_q <= ACC_DATA;
            end
          end
        end
        default: begin
          acc_done_q  <= 1'b1;
          acc_state_q <= ACC_IDLE;
          case (acc_word_q)
            2'd0:    acc_rdata_q <= {ram_rd_data[29:0], 2'b00};
            2'd1:    acc_rdata_q <= ram_rd_data[61:30];
            default: acc_rdata_q <= ram_rd_data[93:62];
          endcase
        end
      endcase
    end
  end

  assign acc_ready            = init_done_q && (acc_state_q == ACC_IDLE);
  assign acc_done             = acc_done_q;
  assign acc_rdata            = acc_rdata_q;
  assign pba                  = (PBA_WORDS * 32)'(pending);
  assign mask                 = mask_q;

  assign mask_span            = VECTOR_SLOTS'(mask_q);

  // MESSAGE REQUESTS
  // A request taken on a masked vector is dropped. sm_queue sees the same
  // mask bits and sets the vector's pending bit instead.
  assign regs_queue_irq_ready = init_done_q && (msg_state_q == MSG_IDLE);
  assign irq_take             = queue_regs_irq_valid && regs_queue_irq_ready;
  assign irq_masked           = mask_span[queue_regs_irq_vector] || function_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_state_q  <= MSG_IDLE;
      msg_vector_q <= '0;
    end else begin
      case (msg_state_q)
        MSG_IDLE: begin
          if (irq_take && !irq_masked) begin
            msg_vector_q <= queue_regs_irq_vector;
            msg_state_q  <= MSG_READ;
          end
        end
        MSG_READ: begin
          if (msg_table_read) begin
            msg_state_q <= MSG_DATA;
          end
        end
        MSG_DATA: begin
          msg_state_q <= MSG_SEND;
        end
        default: begin
          if (queue_regs_msi_ready) begin
            msg_state_q <= MSG_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (msg_state_q == MSG_DATA) begin
      msi_q.addr <= {ram_rd_data[61:30], ram_rd_data[29:0], 2'b00};
      msi_q.data <= ram_rd_data[93:62];
    end
  end

  assign regs_queue_msi_valid = (msg_state_q == MSG_SEND);
  assign msg_idle             = (msg_state_q == MSG_IDLE);
  assign regs_queue_msi       = msi_q;

endmodule
