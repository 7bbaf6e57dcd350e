// Two-entry valid/ready register slice with registered outputs and ready.
module sm_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;
  logic             push;
  logic             out_load;
  logic             skid_valid_next;

  // The skid entry takes the beat that arrives while the output stalls, so
  // the ready seen upstream never waits on out_ready. The ready is low in
  // reset and in the first cycle after it.
  assign in_ready        = in_ready_q;
  assign push            = in_valid && in_ready_q;
  assign out_load        = !out_valid_q || out_ready;
  assign skid_valid_next = !out_load && (skid_valid_q || push);

  assign out_valid       = out_valid_q;
  assign out_data        = out_data_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || push;
      end
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  // The skid entry loads whenever it is free rather than on a push, so the
  // input valid does not drive the enable of every data bit.
  always_ff @(posedge clk) begin
    if (in_ready_q) begin
      skid_data_q <= in_data;
    end
  end

endmodule
