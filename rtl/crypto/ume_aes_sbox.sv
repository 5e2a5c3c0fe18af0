// AES S-box

module ume_aes_sbox
  import ume_aes_pkg::*;
#(
    parameter bit TOWER_IN  = 1'b0,
    parameter bit TOWER_OUT = 1'b0
) (
    input  logic [7:0] i_in,
    output logic [7:0] o_out
);

  logic [7:0] tower;
  logic [7:0] inverse;

  // Map into the tower field
  if (TOWER_IN) begin : g_tower_in
    assign tower = i_in;
  end else begin : g_normal_in
    assign tower = to_tower(i_in);
  end

  // Invert
  ume_aes_inverse u_inverse (
      .i_in (tower),
      .o_out(inverse)
  );

  // Apply the affine step, folded into the map to the chosen basis
  if (TOWER_OUT) begin : g_tower_out
    assign o_out = affine_to_tower(inverse);
  end else begin : g_normal_out
    assign o_out = affine_to_normal(inverse);
  end

endmodule
