// Synchronous valid/ready FIFO on a 1R1W RAM with a two-entry output stage.
module sm_fifo_ram #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 3)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W:0] ram_count_q;  // words in the RAM, not yet read
  logic             read_pending_q;  // RAM read data arrives this cycle
  logic [WIDTH-1:0] ram_rd_data;
  logic             push;
  logic             ram_read;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             skid_in_ready;  // always set, reads are only issued with room
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      1:0] skid_count;

  assign push = in_valid && in_ready;
  assign in_ready = (ram_count_q != (PTR_W + 1)'(DEPTH));

  // Read the RAM only when the output stage can take the word a cycle later,
  // counting the word already in flight and the word leaving now.
  assign ram_read = (ram_count_q != '0)
                 && (({1'b0, skid_count} + 3'(read_pending_q) < 3'd2) || (out_valid && out_ready));

  sm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data)
  );

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != ram_read) begin
        ram_count_q <= push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  sm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (skid_in_ready),
      .in_data  (ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (skid_count)
  );

  assign count = CNT_W'(ram_count_q) + CNT_W'(read_pending_q) + CNT_W'(skid_count);

endmodule
