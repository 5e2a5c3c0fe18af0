// GF(2^128) carry-less multiplier

module ume_gf128_mul
  import ume_pkg::*;
(
    input  block_t                 i_a,
    input  block_t                 i_b,
    output logic   [2*BLOCK_W-2:0] o_product
);

  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;

  logic [BLOCK_W-1:0] a_poly;
  logic [BLOCK_W-1:0] b_poly;

  // Reverse into polynomial order, GCM keeps x^0 in the top bit
  always_comb begin
    for (int i = 0; i < BLOCK_W; i++) begin
      a_poly[i] = i_a[BLOCK_W-1-i];
      b_poly[i] = i_b[BLOCK_W-1-i];
    end
  end

  // Sum the shifted partial products
  always_comb begin
    o_product = '0;
    for (int j = 0; j < BLOCK_W; j++) begin
      o_product = o_product ^ ((PRODUCT_W'(a_poly) << j) & {PRODUCT_W{b_poly[j]}});
    end
  end

endmodule
