// Tree top at proof size

module ume_tree_top_small
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cold_rst_n,
    input level_t i_rd_level,
    input logic [$clog2(L6_NODES)-1:0] i_rd_index,
    output tree_node_t o_rd_node,
    input logic i_wr_valid,
    input level_t i_wr_level,
    input logic [$clog2(L6_NODES)-1:0] i_wr_index,
    input logic [ 2:0] i_wr_entry,
    input mac_t i_wr_mac,
    input logic i_init_valid,
    input level_t i_init_level,
    input logic [$clog2(L6_NODES)-1:0] i_init_index,
    input tree_node_t i_init_node,
    input logic [1:0] i_hwm_valid,
    input major_t [1:0] i_hwm_value,
    output major_t o_hwm,
    input logic i_tree_valid_set,
    input logic i_tree_valid_clear,
    input logic i_clean_set,
    input logic i_clean_clear,
    output logic o_tree_valid,
    output logic o_clean,
    output logic o_locked,
    input logic [3:0] i_err_valid,
    input err_evt_t [3:0] i_err,
    input logic i_err_clear,
    output logic o_err_valid,
    output cause_e o_err_cause,
    output level_t o_err_level,
    output logic [ADDR_W-1:0] o_err_addr
);

  ume_tree_top #(
      .ERR_SOURCES (4),
      .MARK_SOURCES(2)
  ) u_unit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cold_rst_n(i_cold_rst_n),
      .i_rd_level(i_rd_level),
      .i_rd_index(i_rd_index),
      .o_rd_node(o_rd_node),
      .i_wr_valid(i_wr_valid),
      .i_wr_level(i_wr_level),
      .i_wr_index(i_wr_index),
      .i_wr_entry(i_wr_entry),
      .i_wr_mac(i_wr_mac),
      .i_init_valid(i_init_valid),
      .i_init_level(i_init_level),
      .i_init_index(i_init_index),
      .i_init_node(i_init_node),
      .i_hwm_valid(i_hwm_valid),
      .i_hwm_value(i_hwm_value),
      .o_hwm(o_hwm),
      .i_tree_valid_set(i_tree_valid_set),
      .i_tree_valid_clear(i_tree_valid_clear),
      .i_clean_set(i_clean_set),
      .i_clean_clear(i_clean_clear),
      .o_tree_valid(o_tree_valid),
      .o_clean(o_clean),
      .o_locked(o_locked),
      .i_err_valid(i_err_valid),
      .i_err(i_err),
      .i_err_clear(i_err_clear),
      .o_err_valid(o_err_valid),
      .o_err_cause(o_err_cause),
      .o_err_level(o_err_level),
      .o_err_addr(o_err_addr)
  );

endmodule
