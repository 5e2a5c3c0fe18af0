// High-water mark properties

module ume_tree_top_props
  import ume_pkg::*;
#(
    parameter int unsigned MARK_SOURCES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [MARK_SOURCES-1:0] i_hwm_valid,
    input major_t [MARK_SOURCES-1:0] i_hwm_value,
    input major_t o_hwm
);

  // The mark never falls outside a cold reset
  a_hwm_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_hwm >= $past(o_hwm))
  else $error("tree top props: high-water mark fell");

  // Every raised mark is taken at once
  for (genvar m = 0; m < MARK_SOURCES; m++) begin : g_mark
    a_hwm_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hwm_valid[m] |=> o_hwm >= $past(
        i_hwm_value[m]
    ))
    else $error("tree top props: high-water mark below a raised major");
  end

endmodule

bind ume_tree_top ume_tree_top_props #(
    .MARK_SOURCES(MARK_SOURCES)
) u_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_cold_rst_n),
    .i_hwm_valid(i_hwm_valid),
    .i_hwm_value(i_hwm_value),
    .o_hwm      (o_hwm)
);
