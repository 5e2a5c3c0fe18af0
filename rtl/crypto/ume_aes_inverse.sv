// Tower-field inverse

module ume_aes_inverse
  import ume_aes_pkg::*;
(
    input  logic [7:0] i_in,
    output logic [7:0] o_out
);

  localparam int unsigned HALF_W = 4;

  logic [HALF_W-1:0] high;
  logic [HALF_W-1:0] low;
  logic [HALF_W-1:0] sum;
  logic [HALF_W-1:0] norm;
  logic [HALF_W-1:0] norm_inverse;
  logic [HALF_W-1:0][HALF_W-1:0] scaled;
  logic [HALF_W-1:0][HALF_W-1:0] high_terms;
  logic [HALF_W-1:0][HALF_W-1:0] low_terms;

  assign high = i_in[7:4];
  assign low = i_in[3:0];
  assign sum = high ^ low;

  // Take the norm of the element over GF(16)
  assign norm = gf256_norm(high, low);

  // Scale the norm's inverse by each basis element
  // Every bit of scaled depends on the four norm bits alone. Synthesis can then build the
  // inversion and the scaling as one shallow block instead of an inverse and a multiplier.
  assign norm_inverse = gf16_inverse(norm);

  for (genvar i = 0; i < HALF_W; i++) begin : g_scale
    assign scaled[i] = gf16_mul(HALF_W'(1 << i), norm_inverse);
    assign high_terms[i] = high[i] ? scaled[i] : '0;
    assign low_terms[i] = sum[i] ? scaled[i] : '0;
  end

  // Sum the gated multiples in pairs
  assign o_out[7:4] = (high_terms[0] ^ high_terms[1]) ^ (high_terms[2] ^ high_terms[3]);
  assign o_out[3:0] = (low_terms[0] ^ low_terms[1]) ^ (low_terms[2] ^ low_terms[3]);

endmodule
