// AES tower-field arithmetic

package ume_aes_pkg;

  // The lanes keep their state in the tower field GF(((2^2)^2)^2), built as GF(4) over
  // W^2 = W + 1, GF(16) over Z^2 = Z + W and GF(256) over Y^2 = Y + (W + 1)Z. The map into the
  // tower sends the AES polynomial's root x to 8'h5a. Row i of every map gives bit i of its result.

  function automatic logic [7:0] linear_map(input logic [7:0][7:0] rows, input logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  // Change basis
  function automatic logic [7:0] to_tower(input logic [7:0] value);
    return linear_map({8'ha0, 8'hde, 8'hac, 8'hae, 8'h66, 8'h40, 8'hfe, 8'hed}, value);
  endfunction

  function automatic logic [7:0] to_normal(input logic [7:0] value);
    return linear_map({8'hc2, 8'h04, 8'h42, 8'h16, 8'hde, 8'h7e, 8'h30, 8'h25}, value);
  endfunction

  // Map every byte of a block or key
  function automatic logic [127:0] block_to_tower(input logic [127:0] value);
    logic [127:0] result;
    for (int b = 0; b < 16; b++) begin
      result[8*b+:8] = to_tower(value[8*b+:8]);
    end
    return result;
  endfunction

  function automatic logic [127:0] block_to_normal(input logic [127:0] value);
    logic [127:0] result;
    for (int b = 0; b < 16; b++) begin
      result[8*b+:8] = to_normal(value[8*b+:8]);
    end
    return result;
  endfunction

  // GF(4)
  function automatic logic [1:0] gf4_mul(input logic [1:0] a, input logic [1:0] b);
    return {(a[1] & b[1]) ^ (a[1] & b[0]) ^ (a[0] & b[1]), (a[1] & b[1]) ^ (a[0] & b[0])};
  endfunction

  function automatic logic [1:0] gf4_square(input logic [1:0] a);
    return {a[1], a[1] ^ a[0]};
  endfunction

  function automatic logic [1:0] gf4_scale(input logic [1:0] a);
    return gf4_mul(a, 2'b10);
  endfunction

  // GF(16)
  function automatic logic [3:0] gf16_mul(input logic [3:0] a, input logic [3:0] b);
    logic [1:0] high;
    logic [1:0] low;
    high = gf4_mul(a[3:2], b[3:2]);
    low  = gf4_mul(a[1:0], b[1:0]);
    return {gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]) ^ low, gf4_scale(high) ^ low};
  endfunction

  // Invert through the GF(4) norm, whose inverse is its square and keeps zero at zero
  function automatic logic [3:0] gf16_inverse(input logic [3:0] a);
    logic [1:0] sum;
    logic [1:0] norm;
    logic [1:0] norm_inverse;
    sum = a[3:2] ^ a[1:0];
    norm = gf4_scale(gf4_square(a[3:2])) ^ gf4_mul(sum, a[1:0]);
    norm_inverse = gf4_square(norm);
    return {gf4_mul(a[3:2], norm_inverse), gf4_mul(sum, norm_inverse)};
  endfunction

  // Expand the GF(256) norm (W + 1)Z high^2 + high low + low^2 into products of one low and one
  // high bit plus the squares. The norm is then one AND and a short XOR tree deep.
  function automatic logic [3:0] gf256_norm(input logic [3:0] high, input logic [3:0] low);
    logic [3:0][3:0] p;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        p[i][j] = low[i] & high[j];
      end
    end
    return {
      ((p[0][3] ^ p[1][2]) ^ (p[1][3] ^ p[2][1])) ^ ((p[2][3] ^ p[3][0]) ^ (p[3][1] ^ p[3][2])) ^
          (p[3][3] ^ (low[3] ^ high[0]) ^ (high[1] ^ high[2])),
      ((p[0][2] ^ p[1][3]) ^ (p[2][0] ^ p[2][2])) ^ ((p[3][1] ^ p[3][3]) ^
          ((low[2] ^ low[3]) ^ (high[0] ^ high[3]))),
      ((p[0][1] ^ p[1][0]) ^ (p[1][1] ^ p[2][2])) ^ ((p[2][3] ^ p[3][2]) ^
          (low[1] ^ low[2] ^ high[3])),
      ((p[0][0] ^ p[1][1]) ^ (p[2][3] ^ p[3][2])) ^ (p[3][3] ^
          ((low[0] ^ low[1]) ^ (low[3] ^ high[2] ^ high[3])))
    };
  endfunction

  // Apply the affine step of the S-box to an inverse, with the result in either basis, where
  // the constant 8'h63 becomes 8'haf in the tower
  function automatic logic [7:0] affine_to_normal(input logic [7:0] inverse);
    return linear_map({8'h4c, 8'hf0, 8'hc4, 8'ha3, 8'h77, 8'had, 8'h91, 8'hb7}, inverse) ^ 8'h63;
  endfunction

  function automatic logic [7:0] affine_to_tower(input logic [7:0] inverse);
    return linear_map({8'h88, 8'h54, 8'h52, 8'hc3, 8'h08, 8'hf0, 8'h90, 8'h15}, inverse) ^ 8'haf;
  endfunction

endpackage
