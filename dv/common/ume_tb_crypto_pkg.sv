// Testbench AES-128 and GHASH models

package ume_tb_crypto_pkg;

  typedef logic [127:0] block_t;

  // Multiply in GF(2^8) with the AES polynomial
  function automatic logic [7:0] gf8_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product = 8'h00;
    logic [7:0] shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = shifted[7] ? ((shifted << 1) ^ 8'h1b) : (shifted << 1);
    end
    return product;
  endfunction

  // Inverse by exponentiation (a^254), then the affine map
  function automatic logic [7:0] sbox(input logic [7:0] a);
    logic [7:0] inverse = 8'h01;
    logic [7:0] value;
    for (int i = 0; i < 254; i++) inverse = gf8_mul(inverse, a);
    if (a == 8'h00) inverse = 8'h00;
    value = inverse;
    for (int i = 1; i < 5; i++) value ^= 8'((inverse << i) | (inverse >> (8 - i)));
    return value ^ 8'h63;
  endfunction

  function automatic logic [7:0] state_byte(input block_t state, input int index);
    return state[127-8*index-:8];
  endfunction

  function automatic block_t aes128_encrypt(input block_t key, input block_t plain);
    block_t round_key = key;
    block_t state = plain ^ key;
    logic [7:0] rcon = 8'h01;
    for (int round = 1; round <= 10; round++) begin
      block_t shifted;
      block_t mixed;
      logic [31:0] word;

      // SubBytes and ShiftRows
      for (int col = 0; col < 4; col++) begin
        for (int row = 0; row < 4; row++) begin
          shifted[127-8*(4*col+row)-:8] = sbox(state_byte(state, 4 * ((col + row) % 4) + row));
        end
      end

      // MixColumns except in the last round
      mixed = shifted;
      if (round != 10) begin
        for (int col = 0; col < 4; col++) begin
          logic [7:0] s0, s1, s2, s3;
          s0 = state_byte(shifted, 4 * col);
          s1 = state_byte(shifted, 4 * col + 1);
          s2 = state_byte(shifted, 4 * col + 2);
          s3 = state_byte(shifted, 4 * col + 3);
          mixed[127-8*(4*col)-:8] = gf8_mul(s0, 2) ^ gf8_mul(s1, 3) ^ s2 ^ s3;
          mixed[127-8*(4*col+1)-:8] = s0 ^ gf8_mul(s1, 2) ^ gf8_mul(s2, 3) ^ s3;
          mixed[127-8*(4*col+2)-:8] = s0 ^ s1 ^ gf8_mul(s2, 2) ^ gf8_mul(s3, 3);
          mixed[127-8*(4*col+3)-:8] = gf8_mul(s0, 3) ^ s1 ^ s2 ^ gf8_mul(s3, 2);
        end
      end

      // Next round key
      word = round_key[31:0];
      word = {sbox(word[23:16]), sbox(word[15:8]), sbox(word[7:0]), sbox(word[31:24])};
      word[31:24] ^= rcon;
      round_key[127:96] ^= word;
      round_key[95:64] ^= round_key[127:96];
      round_key[63:32] ^= round_key[95:64];
      round_key[31:0] ^= round_key[63:32];
      rcon = gf8_mul(rcon, 2);

      state = mixed ^ round_key;
    end
    return state;
  endfunction

  // GCM multiply, bit 127 is the coefficient of x^0
  function automatic block_t gf128_mul(input block_t x, input block_t y);
    block_t product = '0;
    block_t v = y;
    for (int i = 127; i >= 0; i--) begin
      if (x[i]) product ^= v;
      v = v[0] ? ((v >> 1) ^ {8'he1, 120'd0}) : (v >> 1);
    end
    return product;
  endfunction

  // GHASH over four blocks and a length block
  function automatic block_t ghash4(input block_t h, input block_t b1, input block_t b2,
                                    input block_t b3, input block_t b4, input block_t len);
    block_t x = '0;
    x = gf128_mul(x ^ b1, h);
    x = gf128_mul(x ^ b2, h);
    x = gf128_mul(x ^ b3, h);
    x = gf128_mul(x ^ b4, h);
    x = gf128_mul(x ^ len, h);
    return x;
  endfunction

endpackage
