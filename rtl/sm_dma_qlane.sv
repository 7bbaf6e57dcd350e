// Host write lane for completion entries and MSI-X messages, one beat each.
module sm_dma_qlane
  import sm_pkg::*;
  import sm_dma_pkg::*;
#(
    parameter int CREDITS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic            queue_dma_wr_valid,
    input  sm_host_wr_req_t queue_dma_wr,
    output logic            dma_queue_wr_ready,
    output logic            dma_queue_wr_ack_valid,
    output logic            dma_queue_wr_ack_error,

    output logic          burst_valid,
    input  logic          burst_ready,
    output sm_dma_burst_t burst,
    output logic          wbeat_valid,
    input  logic          wbeat_ready,
    output sm_dma_wbeat_t wbeat,
    input  logic          bresp_valid,
    input  logic          bresp_error,

    output logic idle
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);

  logic                         live_q;
  logic          [CREDIT_W-1:0] credits_q;
  logic                         w_room;
  logic                         burst_room;
  logic                         accept;
  logic          [        15:0] byte_mask;
  sm_dma_wbeat_t                beat_in;
  sm_dma_burst_t                burst_in;
  logic          [         1:0] w_count;
  logic          [         1:0] burst_count;

  assign dma_queue_wr_ready = live_q && w_room && burst_room && (credits_q != CREDIT_W'(CREDITS));
  assign accept = queue_dma_wr_valid && dma_queue_wr_ready;

  // Byte 0 of the request lands on lane addr % 16.
  assign byte_mask = 16'((17'h1 << queue_dma_wr.nbytes) - 17'h1);
  assign beat_in = '{
          data: rotate_up(queue_dma_wr.data, queue_dma_wr.addr[3:0]),
          strb: byte_mask << queue_dma_wr.addr[3:0],
          last: 1'b1
      };

  always_comb begin
    burst_in      = '0;
    burst_in.base = queue_dma_wr.addr[HOST_ADDR_W-1:PAGE_OFS_W];
    burst_in.beat = queue_dma_wr.addr[PAGE_OFS_W-1:4];
  end

  sm_fifo #(
      .WIDTH($bits(sm_dma_wbeat_t)),
      .DEPTH(2)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (w_room),
      .in_data  (beat_in),
      .out_valid(wbeat_valid),
      .out_ready(wbeat_ready),
      .out_data (wbeat),
      .count    (w_count)
  );

  sm_fifo #(
      .WIDTH($bits(sm_dma_burst_t)),
      .DEPTH(2)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (burst_room),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    (burst_count)
  );

  // ACKNOWLEDGEMENTS IN REQUEST ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q                 <= 1'b0;
      credits_q              <= '0;
      dma_queue_wr_ack_valid <= 1'b0;
      dma_queue_wr_ack_error <= 1'b0;
    end else begin
      live_q                 <= 1'b1;
      dma_queue_wr_ack_valid <= bresp_valid;
      dma_queue_wr_ack_error <= bresp_valid && bresp_error;
      if (accept != bresp_valid) begin
        credits_q <= accept ? credits_q + 1'b1 : credits_q - 1'b1;
      end
    end
  end

  assign idle = (credits_q == '0) && !dma_queue_wr_ack_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{w_count, burst_count, queue_dma_wr.is_msi};  // strobes come from nbytes alone
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
