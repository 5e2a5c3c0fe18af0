// AES S-box

module ume_aes_sbox (
    input  logic [7:0] i_in,
    output logic [7:0] o_out
);

  // The inversion runs in the tower field GF(((2^2)^2)^2), built as GF(4) over W^2 = W + 1,
  // GF(16) over Z^2 = Z + PHI and GF(256) over Y^2 = Y + LAMBDA. Row i of each map gives bit i.
  // TO_TOWER sends x to the root 8'h7a of the AES polynomial, and FROM_TOWER is its inverse
  // followed by the affine map of the standard, whose constant is AFFINE_CONSTANT.
  localparam logic [1:0] PHI = 2'b10;
  localparam logic [3:0] LAMBDA = 4'b1000;
  localparam logic [7:0][7:0] TO_TOWER = {
    8'ha0, 8'h7e, 8'h72, 8'ha2, 8'hca, 8'h24, 8'hc2, 8'h05
  };
  localparam logic [7:0][7:0] FROM_TOWER = {
    8'h54, 8'hd0, 8'h3c, 8'h39, 8'h75, 8'h03, 8'h07, 8'h35
  };
  localparam logic [7:0] AFFINE_CONSTANT = 8'h63;

  function automatic logic [7:0] linear_map(input logic [7:0][7:0] rows, input logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  function automatic logic [1:0] gf4_mul(input logic [1:0] a, input logic [1:0] b);
    return {(a[1] & b[1]) ^ (a[1] & b[0]) ^ (a[0] & b[1]), (a[1] & b[1]) ^ (a[0] & b[0])};
  endfunction

  function automatic logic [1:0] gf4_square(input logic [1:0] a);
    return {a[1], a[1] ^ a[0]};
  endfunction

  function automatic logic [3:0] gf16_mul(input logic [3:0] a, input logic [3:0] b);
    logic [1:0] high;
    logic [1:0] low;
    high = gf4_mul(a[3:2], b[3:2]);
    low  = gf4_mul(a[1:0], b[1:0]);
    return {gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]) ^ low, gf4_mul(high, PHI) ^ low};
  endfunction

  function automatic logic [3:0] gf16_square(input logic [3:0] a);
    logic [1:0] high;
    high = gf4_square(a[3:2]);
    return {high, gf4_mul(high, PHI) ^ gf4_square(a[1:0])};
  endfunction

  // Invert in GF(4), where the inverse is the square and maps zero to zero
  function automatic logic [3:0] gf16_inverse(input logic [3:0] a);
    logic [1:0] sum;
    logic [1:0] norm;
    logic [1:0] norm_inverse;
    sum = a[3:2] ^ a[1:0];
    norm = gf4_mul(gf4_square(a[3:2]), PHI) ^ gf4_mul(sum, a[1:0]);
    norm_inverse = gf4_square(norm);
    return {gf4_mul(a[3:2], norm_inverse), gf4_mul(sum, norm_inverse)};
  endfunction

  logic [7:0] tower;
  logic [3:0] high;
  logic [3:0] sum;
  logic [3:0] norm;
  logic [3:0] norm_inverse;
  logic [7:0] inverse;

  // Map into the tower field
  assign tower = linear_map(TO_TOWER, i_in);
  assign high = tower[7:4];
  assign sum = tower[7:4] ^ tower[3:0];

  // Invert through the GF(16) norm
  assign norm = gf16_mul(gf16_square(high), LAMBDA) ^ gf16_mul(sum, tower[3:0]);
  assign norm_inverse = gf16_inverse(norm);
  assign inverse = {gf16_mul(high, norm_inverse), gf16_mul(sum, norm_inverse)};

  // Map back and apply the affine step
  assign o_out = linear_map(FROM_TOWER, inverse) ^ AFFINE_CONSTANT;

endmodule
