// Walker age proof bench

module walker_age_core
  import ume_pkg::*;
  import ume_walk_pkg::*;
  import walker_age_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic any_walk_valid,
    input logic any_walk_tag,
    input logic [3:0] any_walk_index,
    input ctr_line_t any_walk_block,
    input tree_node_t any_top_node,
    input logic [PAGE_ADDR_W-1:0] any_meta_base,
    input logic [DATA_W-1:0] any_dn_data,
    input block_t [AES_LANES-1:0] any_aes_result,
    input block_t any_hash,
    output logic [1:0][AGE_W-1:0] o_age,
    output logic o_bad_tag
);


  // Walker under proof
  logic [AGE_TAGS-1:0] open_r;
  logic walk_valid;
  walk_req_t walk_req;
  logic walk_ready;
  logic walk_rsp_valid;
  walk_rsp_t walk_rsp;
  logic dn_req_valid;
  dn_req_t dn_req;
  logic dn_rsp_valid;
  dn_rsp_t dn_rsp;
  logic gh_req_valid;
  gh_req_t gh_req;
  logic gh_rsp_valid;
  gh_rsp_t gh_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid;
  logic [AES_LANES-1:0] aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;

  // Metadata base, fixed after reset
  logic [PAGE_ADDR_W-1:0] meta_base_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_base_r <= any_meta_base;
    end
  end

  // Stand-in state
  logic dn_busy_r;
  dn_req_t dn_held_r;
  logic dn_beat_r;
  logic gh_busy_r;
  logic [JOB_W-1:0] gh_job_r;
  logic aes_busy_r;
  aes_req_t aes_held_r;

  assign walk_valid = any_walk_valid && !open_r[any_walk_tag];
  assign walk_req = '{
          tag: JOB_W'(any_walk_tag),
          op: AGE_UPDATE ? WALK_UPDATE : WALK_VERIFY,
          index: ctr_idx_t'(any_walk_index),
          block: any_walk_block
      };

  ume_walker #(
      .SLOTS   (AGE_SLOTS),
      .MSHRS   (AGE_MSHRS),
      .SETS    (1),
      .WAYS    (2),
      .WB_DEPTH(2),
      .LEVELS  (AGE_LEVELS)
  ) u_walker (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (1'b0),
      .i_meta_base     (meta_base_r),
      .i_locked        (1'b0),
      .i_inval         (1'b0),
      .o_inval_done    (),
      .i_span          ('0),
      .i_init_valid    (1'b0),
      .o_init_ready    (),
      .i_init_walk     ('0),
      .o_init_busy     (),
      .i_walk_req_valid(walk_valid),
      .o_walk_req_ready(walk_ready),
      .i_walk_req      (walk_req),
      .o_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp_ready(1'b1),
      .o_walk_rsp      (walk_rsp),
      .o_top_rd_level  (),
      .o_top_rd_index  (),
      .i_top_rd_node   (any_top_node),
      .o_top_wr_valid  (),
      .o_top_wr_level  (),
      .o_top_wr_index  (),
      .o_top_wr_entry  (),
      .o_top_wr_mac    (),
      .o_dn_req_valid  (dn_req_valid),
      .i_dn_req_ready  (!dn_busy_r),
      .o_dn_req        (dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .o_gh_req_valid  (gh_req_valid),
      .i_gh_req_ready  (!gh_busy_r),
      .o_gh_req        (gh_req),
      .i_gh_rsp_valid  (gh_rsp_valid),
      .o_gh_rsp_ready  (),
      .i_gh_rsp        (gh_rsp),
      .o_aes_req_valid (aes_req_valid),
      .i_aes_req_ready (!aes_busy_r),
      .o_aes_req       (aes_req),
      .i_aes_rsp_valid (aes_rsp_valid),
      .o_aes_rsp_ready (aes_rsp_ready),
      .i_aes_rsp       (aes_rsp),
      .o_err_valid     (),
      .o_err           (),
      .o_stat_node_hit (),
      .o_stat_node_miss(),
      .o_clk_en        ()
  );

  // Stand-ins serve one request at a time and answer in the next cycle. A
  // node read returns its two beats back to back. Data and results are free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_busy_r  <= 1'b0;
      gh_busy_r  <= 1'b0;
      aes_busy_r <= 1'b0;
    end else begin
      if (dn_req_valid && !dn_busy_r) begin
        dn_busy_r <= 1'b1;
        dn_held_r <= dn_req;
        dn_beat_r <= 1'b0;
      end else if (dn_busy_r) begin
        dn_beat_r <= 1'b1;
        if (dn_held_r.cls == DN_META_WR || dn_beat_r) begin
          dn_busy_r <= 1'b0;
        end
      end
      gh_busy_r <= gh_req_valid && !gh_busy_r;
      if (gh_req_valid && !gh_busy_r) begin
        gh_job_r <= gh_req.job;
      end
      aes_busy_r <= aes_req_valid && !aes_busy_r;
      if (aes_req_valid && !aes_busy_r) begin
        aes_held_r <= aes_req;
      end
    end
  end

  assign dn_rsp_valid = dn_busy_r;
  assign dn_rsp = '{
          tag: dn_held_r.tag,
          write: dn_held_r.cls == DN_META_WR,
          beat: dn_beat_r,
          data: any_dn_data,
          resp: RESP_OKAY
      };
  assign gh_rsp_valid = gh_busy_r;
  assign gh_rsp = '{job: gh_job_r, hash: any_hash};

  // The walker asks only for raw blocks, answered on lane 0
  always_comb begin
    for (int l = 0; l < AES_LANES; l++) begin
      aes_rsp_valid[l] = aes_busy_r && (l == 0);
      aes_rsp[l] = '{job: aes_held_r.job, counter: 3'd0, result: any_aes_result[l]};
    end
  end

  // Walks open by tag, sent again only after their answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= '0;
    end else begin
      if (walk_rsp_valid) begin
        open_r[walk_rsp.tag[0]] <= 1'b0;
      end
      if (walk_valid && walk_ready) begin
        open_r[any_walk_tag] <= 1'b1;
      end
    end
  end

  assign o_bad_tag = walk_rsp_valid && ((walk_rsp.tag[JOB_W-1:1] != '0) || !open_r[walk_rsp.tag[0]]);

  // Age of each walk slot, in cycles since it left idle
  logic [1:0][AGE_W-1:0] age_r;

  always_ff @(posedge clk) begin
    for (int s = 0; s < AGE_SLOTS; s++) begin
      if (!rst_n || (u_walker.slot_r[s].state == SLOT_IDLE)) begin
        age_r[s] <= '0;
      end else if (age_r[s] != '1) begin
        age_r[s] <= age_r[s] + 1'b1;
      end
    end
  end

  assign o_age = age_r;

endmodule
