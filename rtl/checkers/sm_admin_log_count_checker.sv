// Checks of the split 64-bit event counter: steps, carry and output lag.
module sm_admin_log_count_checker #(
    parameter int INC_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [INC_W-1:0] inc,
    input logic [     31:0] raw_low,
    input logic [     31:0] raw_high,
    input logic             raw_carry,
    input logic [     63:0] value
);

  // The count held inside, with the carry still owed to the upper half
  logic [63:0] inner;
  logic [63:0] inner_q;
  logic [63:0] step_q;
  logic        started_q;

  assign inner = {raw_high + 32'(raw_carry), raw_low};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_q   <= '0;
      step_q    <= '0;
      started_q <= 1'b0;
    end else begin
      inner_q   <= inner;
      step_q    <= 64'(inc);
      started_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> (inner == inner_q + step_q))
  else $error("log count: moved by other than its increment across %h", inner_q);

  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> (value == inner_q))
  else $error("log count: output %h is not the count of the last cycle %h", value, inner_q);

  assert property (@(posedge clk) disable iff (!rst_n) raw_carry |-> (raw_low < 32'(2 ** INC_W)))
  else $error("log count: carry owed with the low half at %h", raw_low);

endmodule

bind sm_admin_log_count sm_admin_log_count_checker #(
    .INC_W(INC_W)
) u_count_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .inc      (inc),
    .raw_low  (raw_low),
    .raw_high (raw_high),
    .raw_carry(raw_carry),
    .value    (value)
);
