// High-water mark proof harness

module hwm_formal
  import ume_pkg::*;
(
    input logic clk,
    input logic any_rst_n,
    input logic any_cold_rst_n,
    input logic [1:0] any_hwm_valid,
    input major_t [1:0] any_hwm_value,
    input logic [$clog2(L6_NODES)-1:0] any_rd_index,
    input level_t any_rd_level,
    input logic any_wr_valid,
    input level_t any_wr_level,
    input logic [$clog2(L6_NODES)-1:0] any_wr_index,
    input logic [2:0] any_wr_entry,
    input mac_t any_wr_mac,
    input logic any_init_valid,
    input level_t any_init_level,
    input logic [$clog2(L6_NODES)-1:0] any_init_index,
    input tree_node_t any_init_node,
    input logic [3:0] any_flags,
    input logic [3:0] any_err_valid,
    input err_evt_t [3:0] any_err,
    input logic any_err_clear
);

  logic started_r = 1'b0;
  logic cold_rst_n;
  major_t hwm;
  major_t past_hwm_r;
  logic past_live_r;
  logic [1:0] past_valid_r;
  major_t [1:0] past_value_r;

  // Start in a cold reset, then let both resets come and go freely
  assign cold_rst_n = started_r && any_cold_rst_n;

  ume_tree_top_small u_tree_top (
      .i_clk             (clk),
      .i_rst_n           (cold_rst_n && any_rst_n),
      .i_cold_rst_n      (cold_rst_n),
      .i_rd_level        (any_rd_level),
      .i_rd_index        (any_rd_index),
      .o_rd_node         (),
      .i_wr_valid        (any_wr_valid),
      .i_wr_level        (any_wr_level),
      .i_wr_index        (any_wr_index),
      .i_wr_entry        (any_wr_entry),
      .i_wr_mac          (any_wr_mac),
      .i_init_valid      (any_init_valid),
      .i_init_level      (any_init_level),
      .i_init_index      (any_init_index),
      .i_init_node       (any_init_node),
      .i_hwm_valid       (any_hwm_valid),
      .i_hwm_value       (any_hwm_value),
      .o_hwm             (hwm),
      .i_tree_valid_set  (any_flags[0]),
      .i_tree_valid_clear(any_flags[1]),
      .i_clean_set       (any_flags[2]),
      .i_clean_clear     (any_flags[3]),
      .o_tree_valid      (),
      .o_clean           (),
      .o_locked          (),
      .i_err_valid       (any_err_valid),
      .i_err             (any_err),
      .i_err_clear       (any_err_clear),
      .o_err_valid       (),
      .o_err_cause       (),
      .o_err_level       (),
      .o_err_addr        ()
  );

  // Remember the last cycle
  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    past_live_r <= cold_rst_n;
    past_hwm_r <= hwm;
    past_valid_r <= cold_rst_n ? any_hwm_valid : '0;
    past_value_r <= any_hwm_value;
  end

  // Highest of the held mark and every major raised in the last cycle
  major_t highest;

  always_comb begin
    highest = past_hwm_r;
    for (int m = 0; m < 2; m++) begin
      if (past_valid_r[m] && (past_value_r[m] > highest)) begin
        highest = past_value_r[m];
      end
    end
  end

  // The mark never falls outside a cold reset, and takes every raised major
  always_ff @(posedge clk) begin
    if (cold_rst_n && past_live_r) begin
      assert (hwm >= past_hwm_r);
      if (past_valid_r[0]) begin
        assert (hwm >= past_value_r[0]);
      end
      if (past_valid_r[1]) begin
        assert (hwm >= past_value_r[1]);
      end
    end
  end

  // A major is taken only where it is higher than the mark and every other one
  always_ff @(posedge clk) begin
    if (cold_rst_n && past_live_r) begin
      assert (hwm == highest);
    end
  end

endmodule
