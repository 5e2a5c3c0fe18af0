// Walker age proof

module walker_age_formal
  import ume_pkg::*;
  import walker_age_pkg::*;
(
    input logic clk,
    input logic any_walk_valid,
    input logic any_walk_tag,
    input logic [3:0] any_walk_index,
    input ctr_line_t any_walk_block,
    input tree_node_t any_top_node,
    input logic [PAGE_ADDR_W-1:0] any_meta_base,
    input logic [DATA_W-1:0] any_dn_data,
    input block_t [AES_LANES-1:0] any_aes_result,
    input block_t any_hash
);


  logic rst_n = 1'b0;
  logic [1:0][AGE_W-1:0] age;
  logic bad_tag;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  walker_age_core u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .any_walk_valid(any_walk_valid),
      .any_walk_tag  (any_walk_tag),
      .any_walk_index(any_walk_index),
      .any_walk_block(any_walk_block),
      .any_top_node  (any_top_node),
      .any_meta_base (any_meta_base),
      .any_dn_data   (any_dn_data),
      .any_aes_result(any_aes_result),
      .any_hash      (any_hash),
      .o_age         (age),
      .o_bad_tag     (bad_tag)
  );

  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef WALK_AGE_BOUND
      assert (age[0] <= AGE_W'(`WALK_AGE_BOUND));
      assert (age[1] <= AGE_W'(`WALK_AGE_BOUND));
`endif
      assert (!bad_tag);
    end
  end

endmodule
