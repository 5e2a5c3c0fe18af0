// Oldest entry of a set

module ume_tracker_pick #(
    parameter int unsigned ENTRIES = 32,
    localparam int unsigned IDX_W = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0]              i_want,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    output logic                            o_valid,
    output logic [  IDX_W-1:0]              o_idx
);

  // Test every entry against the age matrix at once, so the pick has no
  // search along the entries
  always_comb begin
    o_idx = '0;
    for (int unsigned k = 0; k < ENTRIES; k++) begin
      o_idx |= (i_want[k] && ((i_want & i_older[k]) == '0)) ? IDX_W'(k) : '0;
    end
  end

  assign o_valid = (i_want != '0);

endmodule
