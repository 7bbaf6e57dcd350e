// 64-bit event counter with the carry into the upper half taken a cycle later.
module sm_admin_log_count #(
    parameter int INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [INC_W-1:0] inc,
    output logic [     31:0] raw_low,
    output logic [     31:0] raw_high,
    output logic             raw_carry,  // still owed to raw_high
    output logic [     63:0] value       // the count one cycle ago
);

  logic [31:0] low_q;
  logic [31:0] high_q;
  logic        carry_q;
  logic [63:0] value_q;
  logic [32:0] low_sum;

  assign low_sum = {1'b0, low_q} + 33'(inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
      value_q <= '0;
    end else begin
      if (inc != '0) begin
        low_q <= low_sum[31:0];
      end
      carry_q <= low_sum[32];
      if (carry_q) begin
        high_q <= high_q + 32'd1;
      end
      value_q <= {high_q + 32'(carry_q), low_q};
    end
  end

  assign raw_low   = low_q;
  assign raw_high  = high_q;
  assign raw_carry = carry_q;
  assign value     = value_q;

endmodule
