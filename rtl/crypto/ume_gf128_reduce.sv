// GF(2^128) reduction

module ume_gf128_reduce
  import ume_pkg::*;
(
    input  logic   [2*BLOCK_W-2:0] i_product,
    output block_t                 o_block
);

  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;

  logic [PRODUCT_W-1:0] work;

  // Fold from the top with x^128 = x^7 + x^2 + x + 1
  always_comb begin
    work = i_product;
    for (int k = PRODUCT_W - 1; k >= BLOCK_W; k--) begin
      work[k-BLOCK_W]   = work[k-BLOCK_W] ^ work[k];
      work[k-BLOCK_W+1] = work[k-BLOCK_W+1] ^ work[k];
      work[k-BLOCK_W+2] = work[k-BLOCK_W+2] ^ work[k];
      work[k-BLOCK_W+7] = work[k-BLOCK_W+7] ^ work[k];
    end
  end

  // Return to GCM bit order
  always_comb begin
    for (int i = 0; i < BLOCK_W; i++) begin
      o_block[BLOCK_W-1-i] = work[i];
    end
  end

  logic unused_high;
  assign unused_high = ^work[PRODUCT_W-1:BLOCK_W];

endmodule
