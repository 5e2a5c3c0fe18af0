// Tracker entry age matrix

module ume_tracker_age #(
    parameter int unsigned ENTRIES = 32,
    localparam int unsigned IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, with the entries valid at that time
    input logic               i_alloc,
    input logic [  IDX_W-1:0] i_alloc_idx,
    input logic [ENTRIES-1:0] i_valid,

    // Row e holds the entries older than entry e
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;

  // A new entry is younger than every valid one, and no entry is younger
  // than a slot that is reused. Write a row only when it changes, so that
  // each row can sit behind one clock gate.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_row
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        older_r[e] <= '0;
      end else if (i_alloc && (i_alloc_idx == IDX_W'(e))) begin
        older_r[e] <= i_valid & ~(ENTRIES'(1) << e);
      end else if (i_alloc && older_r[e][i_alloc_idx]) begin
        older_r[e] <= older_r[e] & ~(ENTRIES'(1) << i_alloc_idx);
      end
    end
  end

  assign o_older = older_r;

`ifndef SYNTHESIS
  a_not_self_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |=> !o_older[$past(
      i_alloc_idx
  )][$past(
      i_alloc_idx
  )]);
`endif

endmodule
