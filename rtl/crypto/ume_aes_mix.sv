// AES folded linear layer

module ume_aes_mix
  import ume_aes_mix_pkg::*;
(
    input  logic [COLUMN_W-1:0] i_inverse,
    input  logic [COLUMN_W-1:0] i_round_key,
    output logic [COLUMN_W-1:0] o_column
);

  // Sum each bit's inverse inputs and key bit in one XOR tree
  for (genvar o = 0; o < COLUMN_W; o++) begin : g_bit
    assign o_column[o] = ^{i_round_key[o], mix_row(o) & i_inverse};
  end

endmodule
