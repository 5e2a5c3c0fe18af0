// Walker proof harness

module walker_formal
  import ume_pkg::*;
(
    input logic clk,
    input logic any_walk_valid,
    input logic any_walk_tag,
    input logic any_walk_update,
    input logic [3:0] any_walk_page,
    input ctr_block_t any_walk_block,
    input tree_node_t any_top_node,
    input logic [PAGE_ADDR_W-1:0] any_meta_base,
    input logic [DATA_W-1:0] any_dn_data,
    input block_t [AES_LANES-1:0] any_aes_result,
    input block_t any_hash
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned MSHRS = 2 * TREE_DRAM_LEVELS;
  localparam int unsigned TAGS = 2;
  localparam int unsigned TIME_W = 12;
  localparam int unsigned PICK = 2 * (SLOTS + MSHRS) + 4;

  typedef logic [TIME_W-1:0] time_t;

  logic rst_n = 1'b0;
  logic [PAGE_ADDR_W-1:0] meta_base_r;
  time_t now;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      meta_base_r <= any_meta_base;
      now <= '0;
    end else if (now != '1) begin
      now <= now + 1'b1;
    end
  end

  // Walker under proof, with the counter cache sending each tag again only
  // after its answer and taking every answer at once
  logic [TAGS-1:0] open_r;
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

  logic dn_busy_r;
  dn_req_t dn_held_r;
  logic dn_beat_r;
  logic gh_busy_r;
  logic [JOB_W-1:0] gh_job_r;
  logic aes_busy_r;
  aes_req_t aes_held_r;
  logic [2:0] aes_count_r;
  logic [2:0] aes_next;

  assign walk_valid = any_walk_valid && !open_r[any_walk_tag];
  assign walk_req = '{
          tag: JOB_W'(any_walk_tag),
          op: any_walk_update ? WALK_UPDATE : WALK_VERIFY,
          page: page_idx_t'(any_walk_page),
          block: any_walk_block
      };

  ume_walker_small u_walker (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_meta_base     (meta_base_r),
      .i_locked        (1'b0),
      .i_walk_req_valid(walk_valid),
      .o_walk_req_ready(walk_ready),
      .i_walk_req      (walk_req),
      .o_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp_ready(1'b1),
      .o_walk_rsp      (walk_rsp),
      .o_top_rd_level  (),
      .o_top_rd_index  (),
      .i_top_rd_node   (any_top_node),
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
      .i_aes_rsp       (aes_rsp)
  );

  // Stand-ins serve one request at a time and answer in the next cycle. A
  // node read returns its two beats back to back. Data and results are free.
  logic dn_fire;
  logic gh_fire;
  logic aes_fire;

  assign dn_fire  = dn_req_valid && !dn_busy_r;
  assign gh_fire  = gh_req_valid && !gh_busy_r;
  assign aes_fire = aes_req_valid && !aes_busy_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_busy_r  <= 1'b0;
      gh_busy_r  <= 1'b0;
      aes_busy_r <= 1'b0;
    end else begin
      if (dn_fire) begin
        dn_busy_r <= 1'b1;
        dn_held_r <= dn_req;
        dn_beat_r <= 1'b0;
      end else if (dn_busy_r) begin
        dn_beat_r <= 1'b1;
        if (dn_held_r.cls == DN_META_WR || dn_beat_r) begin
          dn_busy_r <= 1'b0;
        end
      end

      if (gh_fire) begin
        gh_busy_r <= 1'b1;
        gh_job_r  <= gh_req.job;
      end else begin
        gh_busy_r <= 1'b0;
      end

      if (aes_fire) begin
        aes_busy_r  <= 1'b1;
        aes_held_r  <= aes_req;
        aes_count_r <= '0;
      end else if (aes_busy_r) begin
        aes_count_r <= aes_next;
        aes_busy_r  <= !aes_held_r.raw && (aes_next != 3'd5);
        if (aes_held_r.raw && aes_rsp_valid[0] && aes_rsp_ready[0]) begin
          aes_busy_r <= 1'b0;
        end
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

  // Raw jobs answer one block with counter 0, counter jobs their masked blocks
  always_comb begin
    aes_next = aes_count_r;
    for (int l = 0; l < AES_LANES; l++) begin
      if (aes_held_r.raw) begin
        aes_rsp_valid[l] = aes_busy_r && (l == 0);
        aes_rsp[l] = '{job: aes_held_r.job, counter: 3'd0, result: any_aes_result[l]};
      end else begin
        aes_rsp_valid[l] = aes_busy_r && (32'(aes_count_r) + l < 5) &&
            aes_held_r.mask[aes_count_r+3'(l)];
        aes_rsp[l] = '{job: aes_held_r.job, counter: aes_count_r + 3'(l) + 1'b1,
                       result: any_aes_result[l]};
        if ((32'(aes_count_r) + l < 5) && (aes_next == aes_count_r + 3'(l)) &&
            (!aes_held_r.mask[aes_count_r+3'(l)] || aes_rsp_ready[l])) begin
          aes_next = aes_count_r + 3'(l) + 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Node read and tree MAC times, in flight ones included
  // -------------------------------------------------------------------------

  localparam int unsigned DN_TAGS = 2 ** JOB_W;

  time_t dn_offer_r;
  time_t gh_offer_r;
  time_t aes_offer_r;
  logic dn_wait_r;
  logic gh_wait_r;
  logic aes_wait_r;
  time_t read_start_r;
  logic read_open_r;
  time_t gh_start_r;
  time_t aes_start_r;
  time_t read_max_r;
  time_t gh_max_r;
  time_t aes_max_r;
  time_t read_time;
  time_t gh_time;
  time_t aes_time;
  time_t span_r;
  time_t hash_span;
  time_t verify_bound;
  time_t update_bound;
  time_t one_walk;

  // Keep the first cycle of each offer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_wait_r <= 1'b0;
      gh_wait_r <= 1'b0;
      aes_wait_r <= 1'b0;
      read_open_r <= 1'b0;
      read_max_r <= '0;
      gh_max_r <= '0;
      aes_max_r <= '0;
    end else begin
      dn_wait_r  <= dn_req_valid && !dn_fire;
      gh_wait_r  <= gh_req_valid && !gh_fire;
      aes_wait_r <= aes_req_valid && !aes_fire;
      if (!dn_wait_r) dn_offer_r <= now;
      if (!gh_wait_r) gh_offer_r <= now;
      if (!aes_wait_r) aes_offer_r <= now;

      if (dn_fire && dn_req.cls == DN_META_RD) begin
        read_open_r  <= 1'b1;
        read_start_r <= dn_wait_r ? dn_offer_r : now;
      end
      if (dn_rsp_valid && !dn_rsp.write && dn_rsp.beat) begin
        read_open_r <= 1'b0;
      end
      if (gh_fire) begin
        gh_start_r <= gh_wait_r ? gh_offer_r : now;
      end
      if (aes_fire) begin
        aes_start_r <= aes_wait_r ? aes_offer_r : now;
      end
      read_max_r <= read_time;
      gh_max_r   <= gh_time;
      aes_max_r  <= aes_time;
    end
  end

  // Longest time so far, counting requests still waiting or in flight
  always_comb begin
    read_time = read_max_r;
    if (read_open_r && now - read_start_r > read_time) read_time = now - read_start_r;
    if (dn_wait_r && dn_req.cls == DN_META_RD && now - dn_offer_r > read_time) begin
      read_time = now - dn_offer_r;
    end
    gh_time = gh_max_r;
    if (gh_busy_r && now - gh_start_r > gh_time) gh_time = now - gh_start_r;
    if (gh_wait_r && now - gh_offer_r > gh_time) gh_time = now - gh_offer_r;
    aes_time = aes_max_r;
    if (aes_busy_r && now - aes_start_r > aes_time) aes_time = now - aes_start_r;
    if (aes_wait_r && now - aes_offer_r > aes_time) aes_time = now - aes_offer_r;

    // A walk with no hazard, one more for a wait on entries or an update, one
    // write-back of its node, and the update walks of every slot
    hash_span = gh_time + aes_time;
    one_walk = time_t'(5 * (PICK + 5)) + time_t'(DN_RETRIES + 1) * read_time + hash_span +
        time_t'(8 * MSHRS + 5 * (SLOTS - 1) + 12);
    verify_bound = 2 * one_walk + time_t'(DN_RETRIES + 1) * read_time;
    update_bound = time_t'(7 * SLOTS) * (time_t'(PICK + 5) + hash_span + one_walk) + time_t'(SLOTS - 1);
  end

  // -------------------------------------------------------------------------
  // Walks accepted and their age
  // -------------------------------------------------------------------------

  logic [TAGS-1:0] update_r;
  time_t start_r[TAGS];
  logic walk_fire;
  logic [TAGS-1:0] late;

  assign walk_fire = walk_valid && walk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= '0;
    end else begin
      if (walk_rsp_valid) begin
        open_r[walk_rsp.tag[0]] <= 1'b0;
      end
      if (walk_fire) begin
        open_r[any_walk_tag]   <= 1'b1;
        update_r[any_walk_tag] <= any_walk_update;
        start_r[any_walk_tag]  <= now;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      late[t] = open_r[t] && (now - start_r[t] > (update_r[t] ? update_bound : verify_bound));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every verify and update walk answers within its bound, once
      assert (late == '0);
      if (walk_rsp_valid) begin
        assert (walk_rsp.tag[JOB_W-1:1] == '0 && open_r[walk_rsp.tag[0]]);
      end
      cover (walk_rsp_valid && !update_r[walk_rsp.tag[0]]);
      cover (walk_rsp_valid && update_r[walk_rsp.tag[0]]);
    end
  end

endmodule
