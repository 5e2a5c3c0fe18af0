// Shared stand-in helpers

package tb_standin_pkg;
  import ume_tb_crypto_pkg::block_t;
  import ume_tb_crypto_pkg::gf8_mul;

  // AES with a table S-box, the crypto package's algorithm. The table is filled
  // on the first call, because computing each S-box entry by inversion is slow.
  logic [7:0] sbox_table[256];
  bit sbox_filled = 1'b0;

  function automatic block_t aes(input block_t key, input block_t plain);
    block_t round_key = key;
    block_t state = plain ^ key;
    logic [7:0] rcon = 8'h01;
    if (!sbox_filled) begin
      for (int i = 0; i < 256; i++) sbox_table[i] = ume_tb_crypto_pkg::sbox(8'(i));
      sbox_filled = 1'b1;
    end
    for (int round = 1; round <= 10; round++) begin
      block_t shifted;
      block_t mixed;
      logic [31:0] word;
      for (int col = 0; col < 4; col++) begin
        for (int row = 0; row < 4; row++) begin
          shifted[127-8*(4*col+row)-:8] = sbox_table[state[127-8*(4*((col+row)%4)+row)-:8]];
        end
      end
      mixed = shifted;
      if (round != 10) begin
        for (int col = 0; col < 4; col++) begin
          logic [7:0] s0, s1, s2, s3;
          s0 = shifted[127-8*(4*col)-:8];
          s1 = shifted[127-8*(4*col+1)-:8];
          s2 = shifted[127-8*(4*col+2)-:8];
          s3 = shifted[127-8*(4*col+3)-:8];
          mixed[127-8*(4*col)-:8] = gf8_mul(s0, 2) ^ gf8_mul(s1, 3) ^ s2 ^ s3;
          mixed[127-8*(4*col+1)-:8] = s0 ^ gf8_mul(s1, 2) ^ gf8_mul(s2, 3) ^ s3;
          mixed[127-8*(4*col+2)-:8] = s0 ^ s1 ^ gf8_mul(s2, 2) ^ gf8_mul(s3, 3);
          mixed[127-8*(4*col+3)-:8] = gf8_mul(s0, 3) ^ s1 ^ s2 ^ gf8_mul(s3, 2);
        end
      end
      word = round_key[31:0];
      word = {
        sbox_table[word[23:16]],
        sbox_table[word[15:8]],
        sbox_table[word[7:0]],
        sbox_table[word[31:24]]
      };
      word[31:24] ^= rcon;
      round_key[127:96] ^= word;
      round_key[95:64] ^= round_key[127:96];
      round_key[63:32] ^= round_key[95:64];
      round_key[31:0] ^= round_key[63:32];
      rcon  = gf8_mul(rcon, 2);
      state = mixed ^ round_key;
    end
    return state;
  endfunction

endpackage
