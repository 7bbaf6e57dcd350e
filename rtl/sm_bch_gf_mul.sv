// GF(2^14) multiplier in the polynomial basis of the BCH field.
module sm_bch_gf_mul
  import sm_bch_tables_pkg::*;
(
    input  logic [GF_M-1:0] a,
    input  logic [GF_M-1:0] b,
    output logic [GF_M-1:0] product
);

  logic [GF_M-1:0] a_times_x[GF_M];  // a * x^i mod GF_POLY

  always_comb begin
    a_times_x[0] = a;
    for (int i = 1; i < GF_M; i++) begin
      a_times_x[i] = {a_times_x[i-1][GF_M-2:0], 1'b0}
                     ^ ({GF_M{a_times_x[i-1][GF_M-1]}} & GF_POLY[GF_M-1:0]);
    end
  end

  always_comb begin
    product = '0;
    for (int i = 0; i < GF_M; i++) begin
      product ^= {GF_M{b[i]}} & a_times_x[i];
    end
  end

endmodule
