// AES-128 key expansion step

module ume_aes_key_step
  import ume_pkg::*;
#(
    parameter bit TOWER = 1'b0
) (
    input  key_t       i_key,
    input  logic [7:0] i_rcon,
    output key_t       o_key
);

  localparam int unsigned WORD_W = 32;

  logic [3:0][WORD_W-1:0] words;
  logic [3:0][WORD_W-1:0] words_next;
  logic [3:0][7:0] sub;
  logic [WORD_W-1:0] temp;

  assign words = i_key;

  // Substitute the rotated last word
  for (genvar b = 0; b < 4; b++) begin : g_sbox
    ume_aes_sbox #(
        .TOWER_IN (TOWER),
        .TOWER_OUT(TOWER)
    ) u_sbox (
        .i_in (words[0][8*((b+3)%4)+:8]),
        .o_out(sub[b])
    );
  end

  assign temp = {sub[3] ^ i_rcon, sub[2], sub[1], sub[0]};

  // Write each word as a flat XOR so the chain stays two gates deep
  assign words_next[3] = words[3] ^ temp;
  assign words_next[2] = words[2] ^ words[3] ^ temp;
  assign words_next[1] = words[1] ^ words[2] ^ words[3] ^ temp;
  assign words_next[0] = words[0] ^ words[1] ^ words[2] ^ words[3] ^ temp;
  assign o_key = words_next;

endmodule
