// Initialization proof harness

module init_formal
  import ume_pkg::*;
(
    input logic clk,
    input logic any_cmd_valid,
    input logic [3:0] any_cmd_page,
    input logic [4:0] any_cmd_pages,
    input key_id_t any_cmd_key_id,
    input major_t any_hwm,
    input logic [3:0] any_watch_page,
    input logic [LINE_IN_PAGE_W-1:0] any_watch_line,
    input logic any_lock,
    input logic [6:0] any_flags,
    input logic [4:0] any_ready,
    input logic [2:0] any_answer,
    input logic any_odd_window,
    input logic [2:0] any_edge,
    input logic [1:0] any_bump,
    input logic [1:0] any_gap
);

  // The window is 16 or 15 pages at fixed places, so that the solver works
  // on command regions and counters rather than on address sums
  localparam logic [PAGE_ADDR_W-1:0] WIN_BASE = PAGE_ADDR_W'(28'h0080000);
  localparam logic [PAGE_ADDR_W-1:0] META_BASE = PAGE_ADDR_W'(28'h1000000);
  localparam int unsigned WINDOW_PAGES = 16;

  logic rst_n = 1'b0;
  logic locked_r;
  logic [PAGE_ADDR_W-1:0] win_base_r;
  logic [PAGE_ADDR_W-1:0] meta_base_r;
  logic [WIN_PAGES_W-1:0] win_pages_r;
  page_idx_t watch_page_r;
  logic [LINE_IN_PAGE_W-1:0] watch_line_r;
  logic odd_window_r;
  major_t hwm_r;
  cfg_t cfg;

  // Hold the watched line and the window size, and start the mark below all ones
  assign win_base_r  = WIN_BASE;
  assign meta_base_r = META_BASE;
  assign win_pages_r = WIN_PAGES_W'(WINDOW_PAGES) - WIN_PAGES_W'(odd_window_r);

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_page_r <= page_idx_t'(any_watch_page);
      watch_line_r <= any_watch_line;
      odd_window_r <= any_odd_window;
      locked_r <= 1'b0;
    end else if (any_lock) begin
      locked_r <= 1'b1;
    end
  end

  assign cfg = '{
          win_base: win_base_r,
          win_pages: win_pages_r,
          meta_base: meta_base_r,
          arb_data_weight: '0,
          arb_meta_weight: '0,
          arb_meta_credits: '0
      };

  // Engine under proof
  logic cmd_ready;
  logic busy;
  logic accepted;
  logic done;
  logic refused;
  logic failed;
  logic hwm_valid;
  major_t hwm_value;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;
  logic gh_req_valid;
  gh_req_t gh_req;
  logic gh_rsp_valid;
  gh_rsp_t gh_rsp;
  logic dn_req_valid;
  dn_req_t dn_req;
  logic dn_rsp_valid;
  dn_rsp_t dn_rsp;
  logic region_valid;
  logic edge_valid;
  ctr_edge_t edge_req;
  logic edge_busy_r;
  logic edge_done;
  logic edge_fail;

  logic aes_busy_r;
  aes_req_t aes_held_r;
  logic [2:0] aes_count_r;
  logic [2:0] aes_next;
  logic gh_busy_r;
  logic [JOB_W-1:0] gh_job_r;
  logic dn_busy_r;
  logic [JOB_W-1:0] dn_tag_r;

  logic aes_fire;
  logic gh_fire;
  logic dn_fire;

  assign aes_fire = aes_req_valid && !aes_busy_r && any_ready[0];
  assign gh_fire = gh_req_valid && !gh_busy_r && any_ready[1];
  assign dn_fire = dn_req_valid && !dn_busy_r && any_ready[2];

  ume_init_small u_init (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_cmd_valid     (any_cmd_valid),
      .o_cmd_ready     (cmd_ready),
      .i_cmd_page      (page_idx_t'(any_cmd_page)),
      .i_cmd_pages     (WIN_PAGES_W'(any_cmd_pages)),
      .i_cmd_key_id    (any_cmd_key_id),
      .o_busy          (busy),
      .o_accepted      (accepted),
      .o_key_id        (),
      .o_done          (done),
      .o_refused       (refused),
      .o_failed        (failed),
      .i_locked        (locked_r),
      .i_quiesce_req   (any_flags[0]),
      .i_slot_valid    ({NUM_KEYS{any_flags[1]}}),
      .i_tree_key_valid(any_flags[2]),
      .i_tree_valid    (any_flags[3]),
      .o_region_valid  (region_valid),
      .o_region_page   (),
      .o_region_pages  (),
      .o_span          (),
      .i_region_drained(any_flags[4]),
      .o_ctr_drop      (),
      .i_ctr_drop_done (any_flags[5]),
      .o_mac_drop      (),
      .i_mac_drop_done (any_flags[5]),
      .o_node_drop     (),
      .i_node_drop_done(any_flags[5]),
      .o_edge_valid    (edge_valid),
      .i_edge_ready    (!edge_busy_r && any_edge[0]),
      .o_edge          (edge_req),
      .i_edge_done     (edge_done),
      .i_edge_fail     (edge_fail),
      .o_walk_valid    (),
      .i_walk_ready    (any_ready[3]),
      .o_walk          (),
      .i_walks_busy    (any_flags[6]),
      .i_hwm           (hwm_r),
      .o_hwm_valid     (hwm_valid),
      .o_hwm_value     (hwm_value),
      .o_top_valid     (),
      .o_top_level     (),
      .o_top_index     (),
      .o_top_node      (),
      .o_tree_valid_set(),
      .o_clean_clear   (),
      .o_aes_req_valid (aes_req_valid),
      .i_aes_req_ready (!aes_busy_r && any_ready[0]),
      .o_aes_req       (aes_req),
      .i_aes_rsp_valid (aes_rsp_valid),
      .o_aes_rsp_ready (),
      .i_aes_rsp       (aes_rsp),
      .o_gh_req_valid  (gh_req_valid),
      .i_gh_req_ready  (!gh_busy_r && any_ready[1]),
      .o_gh_req        (gh_req),
      .i_gh_rsp_valid  (gh_rsp_valid),
      .o_gh_rsp_ready  (),
      .i_gh_rsp        (gh_rsp),
      .o_dn_req_valid  (dn_req_valid),
      .i_dn_req_ready  (!dn_busy_r && any_ready[2]),
      .o_dn_req        (dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .o_err_valid     (),
      .o_err           ()
  );

  // Stand-ins take one request at a time and answer after free stalls. Cipher
  // and hash results are zero, because no property reads them. The counter
  // cache answers an edge page done or failed.
  assign edge_done = edge_busy_r && any_edge[1];
  assign edge_fail = edge_done && any_edge[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_busy_r  <= 1'b0;
      gh_busy_r   <= 1'b0;
      dn_busy_r   <= 1'b0;
      edge_busy_r <= 1'b0;
    end else begin
      if (edge_valid && !edge_busy_r && any_edge[0]) begin
        edge_busy_r <= 1'b1;
      end else if (edge_done) begin
        edge_busy_r <= 1'b0;
      end

      if (aes_fire) begin
        aes_busy_r  <= 1'b1;
        aes_held_r  <= aes_req;
        aes_count_r <= '0;
      end else if (aes_busy_r) begin
        aes_count_r <= aes_next;
        aes_busy_r  <= !aes_held_r.raw && (aes_next != 3'd5);
        if (aes_held_r.raw && aes_rsp_valid[0]) begin
          aes_busy_r <= 1'b0;
        end
      end

      if (gh_fire) begin
        gh_busy_r <= 1'b1;
        gh_job_r  <= gh_req.job;
      end else if (gh_rsp_valid) begin
        gh_busy_r <= 1'b0;
      end

      if (dn_fire) begin
        dn_busy_r <= 1'b1;
        dn_tag_r  <= dn_req.tag;
      end else if (dn_rsp_valid) begin
        dn_busy_r <= 1'b0;
      end
    end
  end

  // Raw jobs answer one block with counter 0, counter jobs 1 to 5 in order
  always_comb begin
    aes_next = aes_count_r;
    for (int l = 0; l < AES_LANES; l++) begin
      if (aes_held_r.raw) begin
        aes_rsp_valid[l] = aes_busy_r && any_answer[0] && (l == 0);
        aes_rsp[l] = '{job: aes_held_r.job, counter: 3'd0, result: '0};
      end else begin
        aes_rsp_valid[l] = aes_busy_r && any_answer[0] && (32'(aes_count_r) + l < 5);
        aes_rsp[l] = '{job: aes_held_r.job, counter: aes_count_r + 3'(l) + 1'b1,
                       result: '0};
        if (aes_rsp_valid[l] && (aes_next == aes_count_r + 3'(l))) begin
          aes_next = aes_count_r + 3'(l) + 1'b1;
        end
      end
    end
  end

  assign gh_rsp_valid = gh_busy_r && any_answer[1];
  assign gh_rsp = '{job: gh_job_r, hash: '0};
  assign dn_rsp_valid = dn_busy_r && any_answer[2];
  assign dn_rsp = '{tag: dn_tag_r, write: 1'b1, beat: 1'b0, data: '0, resp: RESP_OKAY};

  // -------------------------------------------------------------------------
  // Reference: the command under way and its region
  // -------------------------------------------------------------------------

  localparam int unsigned END_W = WIN_PAGES_W + 1;
  localparam int unsigned LEVELS = TREE_DRAM_LEVELS;

  logic accept;
  logic taken_r;
  logic active_r;
  logic raised_r;
  logic drain_passed_r;
  logic drain_pass;
  page_idx_t first_r;
  logic [END_W-1:0] end_r;
  key_id_t key_id_r;
  major_t mark_r;
  major_t major_r;
  logic [END_W-1:0] lo[LEVELS+1];
  logic [END_W-1:0] hi[LEVELS+1];
  logic reach_end;
  logic edge_first;
  logic edge_last;
  logic watch_ctr_r;
  logic watch_data_r;
  logic watch_edge_r;
  logic watch_sent_r;

  assign accept = any_cmd_valid && cmd_ready && !busy;

  // Items wholly inside the region per level, where a level-k item covers
  // 2 * 8^k pages and level 0 is a counter line, with the window's last
  // items owned by a region that reaches its end
  assign reach_end = (end_r == END_W'(win_pages_r));

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      lo[level] = (END_W'(first_r) + ((END_W'(1) << (3 * level + 1)) - 1'b1)) >> (3 * level + 1);
      if (reach_end) begin
        hi[level] = (end_r + ((END_W'(1) << (3 * level + 1)) - 1'b1)) >> (3 * level + 1);
      end else begin
        hi[level] = end_r >> (3 * level + 1);
      end
    end
  end

  // Edge pages: an odd first page, and an even last page with a page of
  // the window after it
  assign edge_first = first_r[0];
  assign edge_last = end_r[0] && !reach_end;

  // Classify each write by its address
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] meta_offset;
  logic [ADDR_W-1:0] node_offset;
  logic [ADDR_W-1:0] data_page;
  logic [ADDR_W-1:0] ctr_index;
  logic [ADDR_W-1:0] mac_page;
  logic [ADDR_W-1:0] node_level;
  logic [ADDR_W-1:0] node_index;
  logic is_mac;
  logic is_ctr;
  logic is_node;
  ctr_line_t written_line;
  ctr_page_t new_entry;
  line_addr_t watch_addr;
  logic watch_inside;
  logic watch_edge;
  logic edge_fire;

  assign write_addr = {dn_req.line_addr, {LINE_OFS_W{1'b0}}};
  assign meta_offset = write_addr - page_base(meta_base_r);
  assign node_offset = meta_offset - META_NODE_OFS;
  assign data_page = (write_addr - page_base(win_base_r)) >> PAGE_OFS_W;
  assign ctr_index = (meta_offset - META_CTR_OFS) >> LINE_OFS_W;
  assign mac_page = meta_offset >> (LINE_OFS_W + 3);
  assign node_level = (node_offset >> META_LEVEL_SHIFT) + 1'b1;
  assign node_index = (node_offset & ((ADDR_W'(1) << META_LEVEL_SHIFT) - 1'b1)) >> LINE_OFS_W;
  assign is_mac = meta_offset < META_CTR_OFS;
  assign is_ctr = !is_mac && meta_offset < META_NODE_OFS;
  assign is_node = meta_offset >= META_NODE_OFS;
  assign written_line = ctr_line_t'(dn_req.data);
  assign new_entry = '{written: '0, base: '0, key_id: key_id_r, major: major_r};
  assign watch_addr = {win_base_r + PAGE_ADDR_W'(watch_page_r), watch_line_r};
  assign watch_inside = (END_W'(watch_page_r) >= END_W'(first_r)) && (END_W'(watch_page_r) < end_r);
  assign watch_edge = (edge_first && (watch_page_r == first_r)) ||
      (edge_last && (END_W'(watch_page_r) + 1'b1 == end_r));
  assign edge_fire = edge_valid && !edge_busy_r && any_edge[0];

  // The engine takes the mark in the cycle in which the drain passes
  assign drain_pass = active_r && region_valid && any_flags[4] && !drain_passed_r;

  always_ff @(posedge clk) begin
    taken_r <= rst_n && accept;
    if (!rst_n) begin
      active_r <= 1'b0;
      raised_r <= 1'b0;
      drain_passed_r <= 1'b0;
      watch_ctr_r <= 1'b0;
      watch_data_r <= 1'b0;
      watch_edge_r <= 1'b0;
      watch_sent_r <= 1'b0;
    end else begin
      if (accept) begin
        active_r <= 1'b1;
        raised_r <= 1'b0;
        drain_passed_r <= 1'b0;
        first_r <= page_idx_t'(any_cmd_page);
        end_r <= END_W'(any_cmd_page) + END_W'(any_cmd_pages);
        key_id_r <= any_cmd_key_id;
        watch_ctr_r <= 1'b0;
        watch_data_r <= 1'b0;
        watch_edge_r <= 1'b0;
        watch_sent_r <= 1'b0;
      end else if (refused || done || failed) begin
        active_r <= 1'b0;
      end
      if (drain_pass) begin
        drain_passed_r <= 1'b1;
        mark_r <= hwm_r;
      end
      if (hwm_valid) begin
        raised_r <= 1'b1;
        major_r  <= hwm_value;
      end
      if (dn_fire && dn_req.cls == DN_META_WR && is_ctr && ctr_index == ADDR_W'(watch_page_r >> 1)) begin
        watch_ctr_r <= 1'b1;
      end
      if (dn_fire && dn_req.cls == DN_DATA_WR && dn_req.line_addr == watch_addr) begin
        watch_data_r <= 1'b1;
      end
      if (edge_fire && edge_req.page == watch_page_r) begin
        watch_sent_r <= 1'b1;
      end
      if (edge_done && !edge_fail && watch_sent_r) begin
        watch_edge_r <= 1'b1;
      end
    end
  end

  // Majors of the watched page and the mark
  // Every major that the watched page has held is at most watch_max_r. An
  // overflow of the page gives it its major plus one and raises the mark to
  // that value if it is higher, and an overflow of another page raises the
  // mark by one. The page is never bumped while a command that covers it is
  // past its drain, because its writes are refused and its re-encryption has
  // ended. The mark starts at or above the page's major. One bump at a free
  // time is modelled, because free bumps in every cycle leave the solver
  // short of the depth within the time limit.
  major_t watch_major_r;
  major_t watch_max_r;
  major_t watch_before_r;
  major_t bumped;
  logic watch_frozen;
  logic bump_used_r;
  logic [1:0] bump;

  assign bumped = watch_major_r + 1'b1;
  assign watch_frozen = active_r && watch_inside && (drain_passed_r || drain_pass);
  assign bump = bump_used_r ? 2'b00 : any_bump;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bump_used_r <= 1'b0;
      hwm_r <= {1'b0, any_hwm[MAJOR_W-2:0]};
      watch_major_r <= {1'b0, any_hwm[MAJOR_W-2:0]} - major_t'(any_gap & {2{any_hwm[2]}});
      watch_max_r <= {1'b0, any_hwm[MAJOR_W-2:0]} - major_t'(any_gap & {2{any_hwm[2]}});
    end else begin
      bump_used_r <= bump_used_r || (bump != 2'b00);
      if (hwm_valid && active_r && watch_inside) begin
        watch_before_r <= watch_max_r;
        watch_major_r <= hwm_value;
        if (hwm_value > watch_max_r) begin
          watch_max_r <= hwm_value;
        end
      end else if (bump[0] && !watch_frozen) begin
        watch_major_r <= bumped;
        if (bumped > watch_max_r) begin
          watch_max_r <= bumped;
        end
      end
      if (hwm_valid && hwm_value > hwm_r) begin
        hwm_r <= hwm_value;
      end else if (bump[0] && !watch_frozen && !(hwm_valid && active_r && watch_inside) &&
                   bumped > hwm_r) begin
        hwm_r <= bumped;
      end else if (bump[1]) begin
        hwm_r <= hwm_r + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // The harness keeps every major of the watched page at or below the mark
      assert (watch_max_r <= hwm_r);

      // A start passes its checks in the cycle after it is taken, before any other step
      if (accepted) begin
        assert (taken_r && active_r && !raised_r);
      end

      // The mark rises once per command, after the drain, to the mark then
      // plus one, which is above every major the watched page has held
      if (hwm_valid) begin
        assert (active_r && !raised_r && drain_passed_r);
        assert (hwm_value == mark_r + 1'b1);
        assert (hwm_value > mark_r);
        if (watch_inside) begin
          assert (hwm_value > watch_max_r);
        end
      end

      // Write only inside the region, and only after the mark has risen
      if (dn_fire) begin
        assert (active_r && raised_r);
        assert (dn_req.cls == DN_DATA_WR || dn_req.cls == DN_META_WR);
        if (dn_req.cls == DN_DATA_WR) begin
          assert (data_page >= ADDR_W'(first_r) && data_page < ADDR_W'(end_r));
          if (edge_first && data_page == ADDR_W'(first_r) && watch_page_r == first_r) begin
            assert (watch_edge_r);
          end
          if (edge_last && data_page + 1'b1 == ADDR_W'(end_r) &&
              END_W'(watch_page_r) + 1'b1 == end_r) begin
            assert (watch_edge_r);
          end
        end else if (is_ctr) begin
          assert (ctr_index >= ADDR_W'(lo[0]) && ctr_index < ADDR_W'(hi[0]));
          assert (written_line.entry[0] == new_entry);
          if ((ctr_index << 1) + 1'b1 < ADDR_W'(win_pages_r)) begin
            assert (written_line.entry[1] == new_entry);
          end else begin
            assert (written_line.entry[1] == '0);
          end
          assert (written_line.ext == '0 && written_line.zero == '0);
        end else if (is_mac) begin
          assert (mac_page >= ADDR_W'(first_r) && mac_page < ADDR_W'(end_r));
        end else begin
          assert (node_level >= 1 && node_level <= LEVELS);
          for (int level = 1; level <= LEVELS; level++) begin
            if (node_level == level) begin
              assert (node_index >= ADDR_W'(lo[level]) && node_index < ADDR_W'(hi[level]));
            end
          end
        end
      end

      // Edge pages only for the region's edges, with the new entry, after
      // the mark has risen and one at a time
      if (edge_fire) begin
        assert (active_r && raised_r);
        assert (edge_req.major == major_r && edge_req.key_id == key_id_r);
        assert ((edge_first && edge_req.page == first_r) ||
                (edge_last && END_W'(edge_req.page) + 1'b1 == end_r));
      end

      // Data pads use the new major with minor 0, on lines of the region
      if (aes_fire && !aes_req.key.tree) begin
        assert (active_r && raised_r && !aes_req.raw);
        assert (aes_req.data[BLOCK_W-LINE_ADDR_W-1-:MAJOR_W+MINOR_W] == {major_r, minor_t'(0)});
        assert (aes_req.data[BLOCK_W-1-:PAGE_ADDR_W] - win_base_r >= PAGE_ADDR_W'(first_r) &&
                aes_req.data[BLOCK_W-1-:PAGE_ADDR_W] - win_base_r < PAGE_ADDR_W'(end_r));
        if (aes_req.data[BLOCK_W-1-:PAGE_ADDR_W] - win_base_r == PAGE_ADDR_W'(watch_page_r)) begin
          assert (major_r > watch_before_r);
        end
      end

      // A finished command wrote the watched page's counter line or
      // rewrote its entry as an edge page, and every line of the page
      if (done && active_r) begin
        assert (raised_r);
        if (watch_inside) begin
          assert (watch_data_r);
          assert (watch_edge ? watch_edge_r : watch_ctr_r);
        end
      end

      cover (dn_fire && dn_req.cls == DN_META_WR && is_ctr);
      cover (dn_fire && dn_req.cls == DN_META_WR && is_ctr &&
             (ctr_index << 1) + 1'b1 == ADDR_W'(win_pages_r));
      cover (hwm_valid);
      cover (edge_fire);
      cover (edge_done && edge_fail && active_r);
      cover (failed && active_r && edge_first && !locked_r);
    end
  end

endmodule
