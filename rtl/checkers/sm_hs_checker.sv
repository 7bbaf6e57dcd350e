// Valid/ready handshake rules: valid holds until taken, payload holds while waiting.
module sm_hs_checker #(
    parameter int    WIDTH = 1,
    parameter string NAME  = "handshake"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  property valid_held;
    @(posedge clk) disable iff (!rst_n) (valid && !ready) |=> valid;
  endproperty

  property payload_held;
    @(posedge clk) disable iff (!rst_n) (valid && !ready) |=> $stable(
        payload
    );
  endproperty

  property no_unknown;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        valid
    ) && (!valid || !$isunknown(
        payload
    ));
  endproperty

  assert property (valid_held)
  else $error("%s: valid dropped before ready", NAME);
  assert property (payload_held)
  else $error("%s: payload changed while waiting", NAME);
  assert property (no_unknown)
  else $error("%s: unknown valid or payload", NAME);

endmodule
