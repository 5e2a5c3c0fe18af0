// AES-128 round

module ume_aes_round
  import ume_pkg::*;
  import ume_aes_pkg::*;
#(
    parameter bit FINAL = 1'b0
) (
    input  block_t       i_state,
    input  key_t         i_round_key,
    input  logic   [7:0] i_next_rcon,
    output block_t       o_state,
    output key_t         o_next_key
);

  localparam int unsigned STATE_BYTES = BLOCK_W / 8;

  logic [7:0] sub_bytes[STATE_BYTES];
  logic [7:0] shifted  [STATE_BYTES];

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return tower_double(value);
  endfunction

  // Substitute every state byte, leaving the tower field after the last round
  for (genvar b = 0; b < STATE_BYTES; b++) begin : g_sbox
    ume_aes_sbox #(
        .TOWER_IN (1'b1),
        .TOWER_OUT(!FINAL)
    ) u_sbox (
        .i_in (i_state[BLOCK_W-1-8*b-:8]),
        .o_out(sub_bytes[b])
    );
  end

  // Shift rows, byte 4c+r comes from column c+r
  always_comb begin
    for (int col = 0; col < 4; col++) begin
      for (int row = 0; row < 4; row++) begin
        shifted[4*col+row] = sub_bytes[4*((col+row)%4)+row];
      end
    end
  end

  // Mix columns except in the last round, then add the round key
  if (FINAL) begin : g_final
    block_t shifted_block;

    always_comb begin
      for (int b = 0; b < STATE_BYTES; b++) begin
        shifted_block[BLOCK_W-1-8*b-:8] = shifted[b];
      end
    end

    assign o_state = shifted_block ^ block_to_normal(i_round_key);
  end else begin : g_middle
    block_t mixed_block;

    always_comb begin
      for (int col = 0; col < 4; col++) begin
        logic [7:0] s0, s1, s2, s3;
        s0 = shifted[4*col];
        s1 = shifted[4*col+1];
        s2 = shifted[4*col+2];
        s3 = shifted[4*col+3];
        mixed_block[BLOCK_W-1-32*col-:8] = xtime(s0) ^ xtime(s1) ^ s1 ^ s2 ^ s3;
        mixed_block[BLOCK_W-9-32*col-:8] = s0 ^ xtime(s1) ^ xtime(s2) ^ s2 ^ s3;
        mixed_block[BLOCK_W-17-32*col-:8] = s0 ^ s1 ^ xtime(s2) ^ xtime(s3) ^ s3;
        mixed_block[BLOCK_W-25-32*col-:8] = xtime(s0) ^ s0 ^ s1 ^ s2 ^ xtime(s3);
      end
    end

    assign o_state = mixed_block ^ i_round_key;
  end

  // Expand the key of the next round beside the state path
  ume_aes_key_step #(
      .TOWER(1'b1)
  ) u_key_step (
      .i_key (i_round_key),
      .i_rcon(i_next_rcon),
      .o_key (o_next_key)
  );

endmodule
