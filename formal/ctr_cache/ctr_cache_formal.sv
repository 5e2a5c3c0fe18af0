// Counter cache proof harness

module ctr_cache_formal
  import ume_pkg::*;
(
    input logic clk,

    // Tracker requests
    input logic any_req_valid,
    input logic any_req_tag,
    input ctr_op_e any_req_op,
    input logic [1:0] any_req_page,
    input logic [LINE_IN_PAGE_W-1:0] any_req_line,
    input key_id_t any_req_key,
    input logic any_rsp_ready,

    // Downstream, walker and re-encryption answers
    input logic any_dn_ready,
    input logic any_dn_answer,
    input line_t any_dn_data,
    input logic any_walk_ready,
    input logic any_walk_answer,
    input logic any_walk_slot,
    input logic any_walk_fail,
    input logic any_reenc_ready,
    input logic any_reenc_done,
    input logic any_flush,
    input page_idx_t any_watch_page,
    input logic [LINE_IN_PAGE_W-1:0] any_watch_line
);

  localparam int unsigned TAGS = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Pick the page and line under watch in reset, then hold them
  page_idx_t watch_page;
  logic [LINE_IN_PAGE_W-1:0] watch_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_page <= any_watch_page;
      watch_line <= any_watch_line;
    end
  end


  cfg_t cfg;
  line_addr_t watch_addr;

  assign cfg = '{default: '0};
  assign watch_addr = line_addr_t'(ctr_line_addr(
      cfg.meta_base, ctr_index(watch_page)
  ) >> LINE_OFS_W);

  // -------------------------------------------------------------------------
  // Counter cache under proof
  // -------------------------------------------------------------------------

  logic req_valid;
  logic req_ready;
  ctr_req_t req;
  logic rsp_valid;
  ctr_rsp_t rsp;
  logic walk_valid;
  logic walk_ready;
  walk_req_t walk;
  logic walk_rsp_valid;
  logic walk_rsp_ready;
  walk_rsp_t walk_rsp;
  logic dn_valid;
  logic dn_ready;
  dn_req_t dn;
  logic dn_rsp_valid;
  dn_rsp_t dn_rsp;
  logic reenc_valid;
  logic reenc_ready;
  reenc_req_t reenc;
  logic reenc_done;
  page_idx_t reenc_done_page;
  logic hwm_valid;
  major_t hwm_major;
  logic flush_ready;

  logic [TAGS-1:0] open_r;
  logic stat_ovf_limit;
  logic stat_ovf_full;
  logic stat_rebase;
  logic stat_uneven;

  // Send a tag only while it has no answer outstanding
  assign req_valid = any_req_valid && !open_r[any_req_tag];
  // Pages: the watched one, the other page of its counter line, a page of
  // the next counter line, which lies in the other set, and one of a counter
  // line in the same set
  page_idx_t req_page;

  always_comb begin
    case (any_req_page)
      2'd0: req_page = watch_page;
      2'd1: req_page = watch_page ^ page_idx_t'(1);
      2'd2: req_page = watch_page ^ page_idx_t'(2);
      default: req_page = watch_page ^ page_idx_t'(4);
    endcase
  end
  assign req = '{
          tag: TRK_TAG_W'(any_req_tag),
          op: any_req_op,
          page: req_page,
          line: any_req_line,
          key_id: any_req_key
      };

  ume_ctr_cache_small u_ctr_cache (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req            (req),
      .o_rsp_valid      (rsp_valid),
      .i_rsp_ready      (any_rsp_ready),
      .o_rsp            (rsp),
      .o_walk_valid     (walk_valid),
      .i_walk_ready     (walk_ready),
      .o_walk           (walk),
      .i_walk_rsp_valid (walk_rsp_valid),
      .o_walk_rsp_ready (walk_rsp_ready),
      .i_walk_rsp       (walk_rsp),
      .o_dn_valid       (dn_valid),
      .i_dn_ready       (dn_ready),
      .o_dn             (dn),
      .i_dn_rsp_valid   (dn_rsp_valid),
      .i_dn_rsp         (dn_rsp),
      .o_reenc_valid    (reenc_valid),
      .i_reenc_ready    (reenc_ready),
      .o_reenc          (reenc),
      .i_reenc_done     (reenc_done),
      .i_reenc_done_page(reenc_done_page),
      .o_hwm_valid      (hwm_valid),
      .o_hwm_major      (hwm_major),
      .i_flush_valid    (any_flush),
      .o_flush_ready    (flush_ready),
      .o_flush_done     (),
      .i_inv_valid      (1'b0),
      .o_inv_ready      (),
      .i_inv_first_page ('0),
      .i_inv_pages      ('0),
      .o_inv_done       (),
      .i_edge_valid     (1'b0),
      .o_edge_ready     (),
      .i_edge           ('0),
      .o_edge_done      (),
      .o_edge_fail      (),
      .o_stat_hit       (),
      .o_stat_miss      (),
      .o_stat_ovf_limit (stat_ovf_limit),
      .o_stat_ovf_full  (stat_ovf_full),
      .o_stat_rebase    (stat_rebase),
      .o_stat_uneven    (stat_uneven),
      .o_changed        (),
      .o_err_valid      (),
      .o_err            ()
  );

  // -------------------------------------------------------------------------
  // Downstream stand-in: one request at a time, in acceptance order. The
  // watched counter block keeps what was last written to it, every other
  // read returns free data.
  // -------------------------------------------------------------------------

  logic dn_busy_r;
  dn_req_t dn_held_r;
  line_t dn_data_r;
  logic dn_beat_r;
  line_t watch_mem_r;

  // Take nothing while the unit is in reset
  assign dn_ready = rst_n && !dn_busy_r && any_dn_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_busy_r <= 1'b0;
      dn_beat_r <= 1'b0;
    end else if (dn_valid && dn_ready) begin
      dn_busy_r <= 1'b1;
      dn_beat_r <= 1'b0;
    end else if (dn_busy_r && any_dn_answer) begin
      dn_beat_r <= !dn_beat_r;
      if (dn_held_r.cls == DN_META_WR || dn_beat_r) begin
        dn_busy_r <= 1'b0;
      end
    end
  end

  // The watched counter line keeps the rules of the counter line format, as
  // the engine writes it. Other lines may hold anything, because they never
  // reach the watched line. Majors stay below the top half, because
  // majors come from the high-water mark, which rises by one per
  // initialization or overflow from 0 and cannot reach the top in the
  // product's life, so the all-ones major that would wrap never occurs.
  function automatic logic line_ok(input ctr_line_t ctr);
    logic ok;
    ok = (ctr.zero == '0);
    for (int p = 0; p < PAGES_PER_CTR; p++) begin
      if (ctr.entry[p].major[MAJOR_W-1]) ok = 1'b0;
      if (ctr.entry[p].base == '1 && ctr.entry[p].written != '0) ok = 1'b0;
    end
    for (int a = 0; a < CTR_EXT_ENTRIES; a++) begin
      if (ctr.ext[a].high == '0) begin
        if (ctr.ext[a].page != 1'b0 || ctr.ext[a].line != '0) ok = 1'b0;
      end else begin
        if ({1'b0, ctr.entry[ctr.ext[a].page].base} +
            {1'b0, ctr.ext[a].high, ctr.entry[ctr.ext[a].page].written[ctr.ext[a].line]} >
            (MINOR_W + 1)'(2 ** MINOR_W - 1)) begin
          ok = 1'b0;
        end
      end
      for (int b = a + 1; b < CTR_EXT_ENTRIES; b++) begin
        if (ctr.ext[a].high != '0 && ctr.ext[b].high != '0 && ctr.ext[a].page == ctr.ext[b].page &&
            ctr.ext[a].line == ctr.ext[b].line) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Load the watched counter line in reset
  line_t watch_init;

  assign watch_init = any_dn_data;

  always_comb begin
    if (!rst_n) begin
      assume (line_ok(watch_init));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_mem_r <= watch_init;
    end else if (dn_valid && dn_ready && dn.cls == DN_META_WR && dn.line_addr == watch_addr) begin
      watch_mem_r <= dn.data;
    end
  end

  always_ff @(posedge clk) begin
    if (dn_valid && dn_ready) begin
      dn_held_r <= dn;
      dn_data_r <= (dn.line_addr == watch_addr) ? watch_mem_r : any_dn_data;
    end
  end

  assign dn_rsp_valid = dn_busy_r && any_dn_answer;
  assign dn_rsp = '{
          tag: dn_held_r.tag,
          write: dn_held_r.cls == DN_META_WR,
          beat: dn_beat_r,
          data: dn_data_r[DATA_W*dn_beat_r+:DATA_W],
          resp: RESP_OKAY
      };

  // -------------------------------------------------------------------------
  // Walker stand-in: two walks in flight, answered in any order, verify
  // walks pass or fail freely
  // -------------------------------------------------------------------------

  logic [1:0] walk_busy_r;
  walk_req_t [1:0] walk_held_r;
  logic walk_free_slot;

  assign walk_free_slot = walk_busy_r[0];
  assign walk_ready = rst_n && !(&walk_busy_r) && any_walk_ready;
  assign walk_rsp_valid = walk_busy_r[any_walk_slot] && any_walk_answer && walk_rsp_ready;
  assign walk_rsp = '{
          tag: walk_held_r[any_walk_slot].tag,
          op: walk_held_r[any_walk_slot].op,
          fail: any_walk_fail && (walk_held_r[any_walk_slot].op == WALK_VERIFY),
          level: '0
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_r <= '0;
    end else begin
      if (walk_rsp_valid) begin
        walk_busy_r[any_walk_slot] <= 1'b0;
      end
      if (walk_valid && walk_ready) begin
        walk_busy_r[walk_free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid && walk_ready) begin
      walk_held_r[walk_free_slot] <= walk;
    end
  end

  // -------------------------------------------------------------------------
  // Re-encryption stand-in: one page at a time, done after any delay
  // -------------------------------------------------------------------------

  logic reenc_busy_r;
  page_idx_t reenc_page_r;

  assign reenc_ready = rst_n && !reenc_busy_r && any_reenc_ready;
  assign reenc_done = reenc_busy_r && any_reenc_done;
  assign reenc_done_page = reenc_page_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reenc_busy_r <= 1'b0;
    end else if (reenc_valid && reenc_ready) begin
      reenc_busy_r <= 1'b1;
    end else if (reenc_done) begin
      reenc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reenc_valid && reenc_ready) begin
      reenc_page_r <= reenc.page;
    end
  end

  // -------------------------------------------------------------------------
  // Reference: the counter last assigned to the watched line
  // -------------------------------------------------------------------------

  logic req_fire;
  logic rsp_fire;
  ctr_op_e [TAGS-1:0] open_op_r;
  page_idx_t [TAGS-1:0] open_page_r;
  logic [TAGS-1:0][LINE_IN_PAGE_W-1:0] open_line_r;
  logic rsp_tag;
  logic rsp_watch_page;
  logic rsp_watch_line;
  logic rsp_ok;
  logic rsp_inc;
  major_t last_major_r;
  minor_t last_minor_r;
  logic hwm_seen_r;
  major_t hwm_r;
  major_t hwm_now;
  major_t next_major;
  minor_t next_minor;
  logic assign_now;
  key_id_t watch_key_r;

  assign req_fire = req_valid && req_ready;
  assign rsp_fire = rsp_valid && any_rsp_ready;
  assign rsp_tag = rsp.tag[0];
  assign rsp_ok = rsp_fire && (rsp.status == CTR_ST_OK);
  assign rsp_inc = open_op_r[rsp_tag] == CTR_OP_INC;
  assign rsp_watch_page = open_page_r[rsp_tag] == watch_page;
  assign rsp_watch_line = rsp_watch_page && (open_line_r[rsp_tag] == watch_line);
  assign hwm_now = (hwm_valid && (!hwm_seen_r || hwm_major > hwm_r)) ? hwm_major : hwm_r;

  // An overflow on the page assigns {major, 0} to every line of it
  assign assign_now = rsp_ok && rsp_inc && (rsp_watch_line || (rsp_watch_page && rsp.overflow));
  assign next_major = rsp.major;
  assign next_minor = rsp.overflow ? '0 : rsp.minor_new;

  ctr_line_t watch_line_init;
  logic watch_sel;

  assign watch_line_init = ctr_line_t'(watch_init);
  assign watch_sel = any_watch_page[0];

  // The cache starts empty, so the watched line starts at its counter in DRAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_r <= '0;
      last_major_r <= watch_line_init.entry[watch_sel].major;
      last_minor_r <= ctr_minor(watch_line_init, watch_sel, any_watch_line);
      watch_key_r <= watch_line_init.entry[watch_sel].key_id;
      hwm_seen_r <= 1'b0;
    end else begin
      if (rsp_fire) begin
        open_r[rsp_tag] <= 1'b0;
      end
      if (req_fire) begin
        open_r[any_req_tag] <= 1'b1;
      end
      if (assign_now || (rsp_ok && rsp_watch_line)) begin
        last_major_r <= next_major;
        last_minor_r <= rsp_inc ? next_minor : rsp.minor_new;
      end
      if (hwm_valid) begin
        hwm_seen_r <= 1'b1;
        hwm_r <= hwm_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      open_op_r[any_req_tag]   <= any_req_op;
      open_page_r[any_req_tag] <= req_page;
      open_line_r[any_req_tag] <= any_req_line;
    end
  end

  // Overflows of the watched page against re-encryption requests for it,
  // which may leave in either order. The counter of the watched line before
  // the overflow is kept for the request.
  logic reenc_fire;
  logic reenc_watch;
  logic page_overflow;
  logic [1:0] balance_r;
  major_t prev_major_r;
  minor_t prev_minor_r;
  logic prev_own_r;
  logic watch_inc_open;

  assign reenc_fire = reenc_valid && reenc_ready;
  assign reenc_watch = reenc_fire && (reenc.page == watch_page);
  assign page_overflow = rsp_ok && rsp_inc && rsp_watch_page && rsp.overflow;

  always_comb begin
    watch_inc_open = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (open_r[t] && open_op_r[t] == CTR_OP_INC && open_page_r[t] == watch_page &&
          open_line_r[t] == watch_line) begin
        watch_inc_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance_r <= 2'd0;
    end else begin
      balance_r <= balance_r + 2'(page_overflow) - 2'(reenc_watch);
    end
  end

  always_ff @(posedge clk) begin
    if (page_overflow) begin
      prev_major_r <= last_major_r;
      prev_minor_r <= last_minor_r;
      prev_own_r   <= rsp_watch_line;
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Answer only tags that are open
      if (rsp_fire) begin
        assert (open_r[rsp_tag] && rsp.tag[TRK_TAG_W-1:1] == '0);
      end

      // Hand out strictly increasing counters per line
      if (assign_now) begin
        assert ({next_major, next_minor} > {last_major_r, last_minor_r});
      end

      // Step the minor by one, or bump the major and clear the minor. Only the
      // minor-limit cause overflows at 127, and a minor at 127 always overflows.
      if (rsp_ok && rsp_inc && rsp_watch_line) begin
        if (rsp.overflow) begin
          assert (rsp.minor_new == '0);
        end else begin
          assert (rsp.minor_old != '1 && rsp.minor_new == rsp.minor_old + 1'b1);
        end
      end
      if (assign_now && rsp_watch_line) begin
        assert (rsp.major_old == last_major_r && rsp.minor_old == last_minor_r);
        assert (rsp.major == (rsp.overflow ? last_major_r + 1'b1 : last_major_r));
      end

      // Read the counter last handed out
      if (rsp_ok && !rsp_inc && rsp_watch_line) begin
        assert (rsp.major == last_major_r && rsp.minor_new == last_minor_r);
        assert (rsp.major_old == rsp.major && rsp.minor_old == rsp.minor_new && !rsp.overflow);
      end

      // Hand the old page and the next major to re-encryption
      if (reenc_valid) begin
        assert (reenc.new_major == reenc.old_major + 1'b1);
      end

      // Re-encrypt the watched page once per overflow, from the counter its
      // lines are stored under. The overflowing line itself is skipped by the
      // engine, so its old minor is not checked.
      assert (balance_r != 2'd2 && balance_r != 2'd3);
      if (reenc_watch && balance_r == 2'd1) begin
        assert (reenc.old_major == prev_major_r && reenc.new_major == last_major_r);
        assert (reenc.key_id == watch_key_r);
        assert (prev_own_r || reenc.old_minor[watch_line] == prev_minor_r);
      end
      if (reenc_watch && balance_r == 2'd0) begin
        assert (reenc.old_major == last_major_r && reenc.key_id == watch_key_r);
        assert (watch_inc_open || reenc.old_minor[watch_line] == last_minor_r);
      end

      // Raise the high-water mark before an overflow answer leaves
      if (rsp_ok && rsp_inc && rsp.overflow) begin
        assert ((hwm_seen_r || hwm_valid) && rsp.major <= hwm_now);
      end

      cover (assign_now && rsp_watch_line && !rsp.overflow);
      cover (assign_now && rsp_watch_line && rsp.overflow);
      cover (assign_now && !rsp_watch_line);
      cover (rsp_ok && !rsp_inc && rsp_watch_line);
      cover (reenc_watch && !prev_own_r && balance_r == 2'd1);
      cover (reenc_watch && balance_r == 2'd0);
      cover (stat_ovf_limit);
      cover (stat_ovf_full);
      cover (stat_rebase);
      cover (stat_uneven);
      cover (assign_now && rsp_watch_line && rsp.overflow && rsp.minor_old != '1);
    end
  end

endmodule
