// AES-128 round

module ume_aes_round
  import ume_pkg::*;
  import ume_aes_pkg::*;
  import ume_aes_mix_pkg::*;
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
  localparam int unsigned COLUMNS = 4;
  localparam int unsigned ROWS = 4;

  // The S-box constant 8'h63 in the tower basis, which MixColumns leaves as it is
  localparam logic [7:0] TOWER_SBOX_CONSTANT = 8'haf;

  logic [7:0] inverse[STATE_BYTES];
  logic [7:0] shifted[STATE_BYTES];

  // Invert every state byte
  for (genvar b = 0; b < STATE_BYTES; b++) begin : g_inverse
    ume_aes_inverse u_inverse (
        .i_in (i_state[BLOCK_W-1-8*b-:8]),
        .o_out(inverse[b])
    );
  end

  // Shift rows, byte 4c+r comes from column c+r
  always_comb begin
    for (int col = 0; col < COLUMNS; col++) begin
      for (int row = 0; row < ROWS; row++) begin
        shifted[4*col+row] = inverse[4*((col+row)%COLUMNS)+row];
      end
    end
  end

  // Finish the last round in the standard basis without MixColumns
  if (FINAL) begin : g_final
    for (genvar b = 0; b < STATE_BYTES; b++) begin : g_byte
      logic [7:0] key_byte;
      assign key_byte = to_normal(i_round_key[BLOCK_W-1-8*b-:8]);
      assign o_state[BLOCK_W-1-8*b-:8] = affine_to_normal(shifted[b]) ^ key_byte;
    end
  end else begin : g_middle
    // Map each shifted column straight into the next round's tower basis
    for (genvar col = 0; col < COLUMNS; col++) begin : g_column
      logic [COLUMN_W-1:0] column_inverse;
      logic [COLUMN_W-1:0] column_key;
      logic [COLUMN_W-1:0] column_state;

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        localparam int unsigned TOP = BLOCK_W - 1 - 8 * (4 * col + row);

        assign column_inverse[8*row+:8] = shifted[4*col+row];
        assign column_key[8*row+:8] = i_round_key[TOP-:8] ^ TOWER_SBOX_CONSTANT;
        assign o_state[TOP-:8] = column_state[8*row+:8];
      end

      ume_aes_mix u_mix (
          .i_inverse  (column_inverse),
          .i_round_key(column_key),
          .o_column   (column_state)
      );
    end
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
