// MAC cache loaded epoch

module ume_mac_epoch_seen (
    input logic i_ex_valid,
    input logic i_ex_epoch
);

  // Keep the point although nothing reads it, so that the equivalence check compares it
  (* keep *) logic seen;

  assign seen = i_ex_valid && i_ex_epoch;

endmodule

bind ume_mac_cache ume_mac_epoch_seen u_epoch_seen (
    .i_ex_valid(ex_valid),
    .i_ex_epoch(ex_epoch_r)
);
