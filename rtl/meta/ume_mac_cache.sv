// MAC cache

module ume_mac_cache
  import ume_pkg::*;
#(
    parameter int unsigned SETS = MAC_SETS,
    parameter int unsigned WAYS = MAC_WAYS,
    parameter int unsigned MSHRS = MAC_MSHRS,
    parameter int unsigned WAITERS = 16,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned RETRIES = DN_RETRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Tracker port
    input  logic     i_trk_req_valid,
    output logic     o_trk_req_ready,
    input  mac_req_t i_trk_req,
    output logic     o_trk_rsp_valid,
    input  logic     i_trk_rsp_ready,
    output mac_rsp_t o_trk_rsp,

    // Re-encryption port
    input  logic     i_re_req_valid,
    output logic     o_re_req_ready,
    input  mac_req_t i_re_req,
    output logic     o_re_rsp_valid,
    input  logic     i_re_rsp_ready,
    output mac_rsp_t o_re_rsp,

    // Downstream arbiter
    output logic    o_dn_valid,
    input  logic    i_dn_ready,
    output dn_req_t o_dn,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Flush and invalidate commands
    input  logic                        i_flush_valid,
    output logic                        o_flush_ready,
    output logic                        o_flush_done,
    input  logic                        i_inv_valid,
    output logic                        o_inv_ready,
    input  page_idx_t                   i_inv_first_page,
    input  logic      [WIN_PAGES_W-1:0] i_inv_pages,
    output logic                        o_inv_done,

    // Write-backs and taken tags still owed
    output logic o_owed,

    // Statistics and errors
    output logic     o_stat_hit,
    output logic     o_stat_miss,
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned WORDS = TREE_ARITY;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned MLINE_W = WIN_LINE_W - WORD_W;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned TAGB_W = MLINE_W - SET_W;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned COUNT_W = $clog2(WAITERS + 1);
  localparam int unsigned PAGE_SHIFT = LINE_IN_PAGE_W - WORD_W;
  localparam int unsigned HELD_MAX = WAITERS + 3;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MLINE_W-1:0] mline_t;
  typedef logic [WORDS-1:0] words_t;


  typedef struct packed {
    logic re;
    mac_req_t req;
  } entry_t;

  // Queue entry with its set decoded on the way in, and its drop epoch
  typedef struct packed {
    logic [SETS-1:0] set_sel;
    logic epoch;
    entry_t entry;
  } head_t;

  // Waiter with its drop epoch
  typedef struct packed {
    logic   epoch;
    entry_t entry;
  } waiter_t;

  // Take nothing on any port during reset or in the cycle after it
  logic live_r;
  logic live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign live = live_r && i_rst_n;

  // Only the metadata base is used here
  logic unused_cfg;

  assign unused_cfg = ^{i_cfg.win_base, i_cfg.win_pages, i_cfg.arb_data_weight,
                        i_cfg.arb_meta_weight, i_cfg.arb_meta_credits};

  // Tag array and per-tag state in flops
  logic [SETS-1:0][WAYS-1:0][TAGB_W-1:0] tag_r;
  logic [SETS-1:0][WAYS-1:0] line_valid_r;
  words_t [SETS-1:0][WAYS-1:0] word_valid_r;
  words_t [SETS-1:0][WAYS-1:0] word_dirty_r;
  logic [SETS-1:0][WAYS-1:0] pin_r;

  // MSHR view
  logic [MSHRS-1:0] mshr_valid;
  mline_t [MSHRS-1:0] mshr_mline;
  way_t [MSHRS-1:0] mshr_way;
  logic [MSHRS-1:0] mshr_replay;
  logic [MSHRS-1:0] mshr_error;
  logic [MSHRS-1:0] mshr_fetched;
  logic [MSHRS-1:0] mshr_pinned;
  logic [MSHRS-1:0] mshr_retry;
  logic [MSHRS-1:0][COUNT_W-1:0] mshr_count;
  logic mshr_free_any;
  logic [MSHR_W-1:0] mshr_free_idx;

  // Take the two ports in turn into a queue of two
  logic inq_full;
  logic inq_push;
  logic pick_re;
  logic prefer_re_r;
  entry_t inq_in;
  head_t inq_head_in;
  logic lk_valid;
  head_t lk_head;
  entry_t lk_entry;
  logic lk_epoch;
  logic [SETS-1:0] lk_set_sel;
  logic lk_go;
  logic epoch_r;

  assign pick_re = i_re_req_valid && (!i_trk_req_valid || prefer_re_r);
  assign o_trk_req_ready = !inq_full && !pick_re && live;
  assign o_re_req_ready = !inq_full && pick_re && live;
  assign inq_push = (i_trk_req_valid && o_trk_req_ready) || (i_re_req_valid && o_re_req_ready);
  assign inq_in.re = pick_re;
  assign inq_in.req = pick_re ? i_re_req : i_trk_req;

  // Decode the set before the queue to keep the decoder off the lookup path
  assign inq_head_in.entry = inq_in;
  assign inq_head_in.epoch = epoch_r;
  assign inq_head_in.set_sel = SETS'(1) << inq_in.req.line[WORD_W+:SET_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_re_r <= 1'b0;
    end else if (inq_push && i_trk_req_valid && i_re_req_valid) begin
      prefer_re_r <= !pick_re;
    end
  end

  ume_meta_queue #(
      .WIDTH($bits(head_t))
  ) u_inq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (inq_push),
      .i_data (inq_head_in),
      .o_full (inq_full),
      .i_pop  (lk_go),
      .o_valid(lk_valid),
      .o_data (lk_head)
  );

  assign lk_entry   = lk_head.entry;
  assign lk_epoch   = lk_head.epoch;
  assign lk_set_sel = lk_head.set_sel;

  // Shared pipeline state
  logic inst_busy;
  logic inst_active;
  logic inst_skip;
  logic inst_read;
  logic inst_capture;
  logic inst_write;
  logic wr_pending;
  logic ex_valid;
  logic ex_go;
  logic ex_free;
  logic rp_valid_r;
  logic rp_go;
  logic rp_refetch;
  set_t inst_set;
  way_t inst_way;
  logic inst_evict;
  logic inst_present;
  logic inst_evict_only;
  logic [MSHR_W-1:0] inst_mshr;
  line_t inst_data;
  set_t inv_set;
  page_idx_t inv_first;
  logic [WIN_PAGES_W-1:0] inv_end;
  logic inv_step;
  logic inv_hit_valid;
  set_t inv_hit_set;
  logic [WAYS-1:0] inv_hit_r;

  // Lookup stage
  mline_t lk_mline;
  logic [WORD_W-1:0] lk_word;
  set_t lk_set;
  logic [WAYS-1:0] lk_hit_vec;
  logic lk_hit;
  way_t lk_way;
  logic lk_word_ok;
  logic [MSHRS-1:0] lk_mshr_vec;
  logic lk_mshr_hit;
  logic [MSHR_W-1:0] lk_mshr_idx;
  logic lk_do_hit;
  logic lk_do_merge;
  logic lk_do_miss;
  logic wait_free_any;

  assign lk_mline = lk_entry.req.line[WIN_LINE_W-1:WORD_W];
  assign lk_word  = lk_entry.req.line[WORD_W-1:0];
  assign lk_set   = lk_mline[SET_W-1:0];

  // Read the set through its one-hot select
  logic [WAYS-1:0][TAGB_W-1:0] lk_row_tag;
  logic [WAYS-1:0] lk_row_valid;
  words_t [WAYS-1:0] lk_row_words;

  always_comb begin
    lk_row_tag   = '0;
    lk_row_valid = '0;
    lk_row_words = '0;
    for (int s = 0; s < SETS; s++) begin
      if (lk_set_sel[s]) begin
        lk_row_tag   = lk_row_tag | tag_r[s];
        lk_row_valid = lk_row_valid | line_valid_r[s];
        lk_row_words = lk_row_words | word_valid_r[s];
      end
    end
  end

  // Tags hit in at most one way, so the word check needs no way index
  always_comb begin
    lk_word_ok = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      lk_hit_vec[w] = lk_row_valid[w] && (lk_row_tag[w] == lk_mline[MLINE_W-1:SET_W]);
      lk_word_ok = lk_word_ok | (lk_hit_vec[w] && lk_row_words[w][lk_word]);
    end
    lk_hit = |lk_hit_vec;
    lk_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lk_hit_vec[w]) lk_way = WAY_W'(w);
    end
    for (int m = 0; m < MSHRS; m++) begin
      lk_mshr_vec[m] = mshr_valid[m] && (mshr_mline[m] == lk_mline);
    end
    lk_mshr_hit = |lk_mshr_vec;
    lk_mshr_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (lk_mshr_vec[m]) lk_mshr_idx = MSHR_W'(m);
    end
  end

  // A write hits any present line, a read needs its own tag to be valid
  logic lk_serve;

  assign lk_serve = lk_hit && (lk_entry.req.write || lk_word_ok);

  // Hold every request but a data read off a failed fill until the fill is freed, so
  // that a retried old tag fetches the line again and a write allocates it. The top tag
  // bit marks the tracker's write entries. A re-encryption read still joins a fill that
  // has spent its own retries.
  logic lk_hold;

  assign lk_hold = (|(lk_mshr_vec & mshr_error)) && (lk_entry.req.write ||
      (lk_entry.re ? !(|(lk_mshr_vec & mshr_retry)) : lk_entry.req.tag[TRK_TAG_W-1]));

  always_comb begin
    lk_go = 1'b0;
    if (lk_valid && !inst_busy) begin
      if (lk_mshr_hit) begin
        lk_go = wait_free_any && !lk_hold;
      end else if (lk_serve) begin
        lk_go = !rp_valid_r && !wr_pending && ex_free;
      end else begin
        lk_go = wait_free_any && mshr_free_any;
      end
    end
    lk_do_merge = lk_go && lk_mshr_hit;
    lk_do_hit   = lk_go && !lk_mshr_hit && lk_serve;
    lk_do_miss  = lk_go && !lk_mshr_hit && !lk_serve;
  end

  // Replay register: the head waiter stays queued until it leaves for execute
  entry_t rp_entry_r;
  logic rp_epoch_r;
  logic rp_err_r;
  logic [MSHR_W-1:0] rp_mshr_r;
  way_t rp_way_r;
  logic rp_load;
  logic [MSHR_W-1:0] rp_pick;
  logic rp_pick_any;
  waiter_t rp_head;
  set_t rp_set;
  logic rp_word_ok;

  always_comb begin
    rp_pick_any = 1'b0;
    rp_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_replay[m] && mshr_count[m] != '0) begin
        rp_pick_any = 1'b1;
        rp_pick = MSHR_W'(m);
      end
    end
  end

  assign rp_load = !rp_valid_r && rp_pick_any && !inst_busy;
  assign rp_set = rp_entry_r.req.line[WORD_W+:SET_W];
  assign rp_word_ok = word_valid_r[rp_set][rp_way_r][rp_entry_r.req.line[WORD_W-1:0]];

  // A read behind a write that allocated the line may find its tag missing, and then
  // the MSHR goes back to fetch and merge with the read still at the head
  assign rp_refetch = rp_valid_r && !inst_busy && !rp_err_r && !rp_entry_r.req.write && !rp_word_ok;
  assign rp_go = rp_valid_r && !inst_busy && ex_free && (rp_err_r || !wr_pending) && !rp_refetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_valid_r <= 1'b0;
    end else if (rp_load) begin
      rp_valid_r <= 1'b1;
    end else if (rp_go || rp_refetch) begin
      rp_valid_r <= 1'b0;
    end
  end

  // Load the head waiter, failing only the reads of a failed fill
  always_ff @(posedge i_clk) begin
    if (rp_load) begin
      rp_entry_r <= rp_head.entry;
      rp_epoch_r <= rp_head.epoch;
      rp_err_r   <= mshr_error[rp_pick] && !rp_head.entry.req.write;
      rp_mshr_r  <= rp_pick;
      rp_way_r   <= mshr_way[rp_pick];
    end
  end

  logic rp_release;

  assign rp_release = rp_go && (mshr_count[rp_mshr_r] == COUNT_W'(1))
                      && !(lk_do_merge && lk_mshr_idx == rp_mshr_r);

  // Data RAM
  logic ram_en;
  logic ram_we;
  logic [SET_W+WAY_W-1:0] ram_addr;
  line_t ram_wdata;
  line_t ram_rdata;
  logic [SET_W+WAY_W-1:0] wr_addr;
  line_t wr_data;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {lk_set, lk_way};
    ram_wdata = wr_data;
    if (wr_pending) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wr_addr;
    end else if (inst_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = {inst_set, inst_way};
      ram_wdata = inst_data;
    end else if (inst_read) begin
      ram_en   = inst_evict || inst_present;
      ram_addr = {inst_set, inst_way};
    end else if (rp_go && !rp_err_r) begin
      ram_en   = 1'b1;
      ram_addr = {rp_set, rp_way_r};
    end else if (lk_do_hit) begin
      ram_en = 1'b1;
    end
  end

  ume_ram_1p #(
      .DEPTH(SETS * WAYS),
      .WIDTH(LINE_BITS)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Execute stage
  entry_t ex_entry;
  logic ex_err;
  set_t ex_set;
  way_t ex_way;
  logic [WORD_W-1:0] ex_word;
  logic ex_write;
  logic [1:0] ex_rsp_valid;
  logic [1:0][$bits(mac_rsp_t)-1:0] ex_rsp;
  logic unused_ex_overflow;
  logic unused_reenc_valid;
  reenc_req_t unused_reenc;
  logic unused_hwm_valid;
  major_t unused_hwm_major;
  logic [5:0] unused_ctr_events;

  ume_meta_exec #(
      .COUNTER(1'b0),
      .SETS   (SETS),
      .WAYS   (WAYS)
  ) u_exec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rp_req        (rp_entry_r),
      .i_rp_go         (rp_go),
      .i_rp_err        (rp_err_r),
      .i_rp_set        (rp_set),
      .i_rp_way        (rp_way_r),
      .i_lk_hit        (lk_do_hit),
      .i_lk_req        (lk_entry),
      .i_lk_set        (lk_set),
      .i_lk_way        (lk_way),
      .i_ram_rdata     (ram_rdata),
      .i_installed     (inst_write),
      .o_wr_pending    (wr_pending),
      .o_wr_addr       (wr_addr),
      .o_wr_data       (wr_data),
      .i_rec_hit       (1'b0),
      .i_rec_turn      (1'b0),
      .o_free          (ex_free),
      .o_valid         (ex_valid),
      .o_go            (ex_go),
      .o_inc           (ex_write),
      .o_overflow      (unused_ex_overflow),
      .o_err           (ex_err),
      .o_req           (ex_entry),
      .o_set           (ex_set),
      .o_way           (ex_way),
      .o_rsp_valid     (ex_rsp_valid),
      .i_rsp_ready     ({i_re_rsp_ready, i_trk_rsp_ready}),
      .o_rsp           (ex_rsp),
      .o_reenc_valid   (unused_reenc_valid),
      .i_reenc_ready   (1'b0),
      .o_reenc         (unused_reenc),
      .o_hwm_valid     (unused_hwm_valid),
      .o_hwm_major     (unused_hwm_major),
      .i_edge_major    ('0),
      .o_edge_done     (unused_ctr_events[0]),
      .o_edge_fail     (unused_ctr_events[1]),
      .o_stat_ovf_limit(unused_ctr_events[2]),
      .o_stat_ovf_full (unused_ctr_events[3]),
      .o_stat_rebase   (unused_ctr_events[4]),
      .o_stat_uneven   (unused_ctr_events[5])
  );

  assign ex_word = ex_entry.req.line[WORD_W-1:0];

  logic unused_ex_entry;
  assign unused_ex_entry = ^ex_entry;
  assign o_trk_rsp_valid = ex_rsp_valid[0];
  assign o_trk_rsp = mac_rsp_t'(ex_rsp[0]);
  assign o_re_rsp_valid = ex_rsp_valid[1];
  assign o_re_rsp = mac_rsp_t'(ex_rsp[1]);

  // MSHRs and fetches
  logic install_any;
  logic [MSHR_W-1:0] install_pick;
  logic inst_read_gnt;
  line_t fill_data;
  logic fetch_valid;
  logic fetch_ready;
  dn_req_t fetch;
  logic [WB_ENTRIES-1:0] wb_entry_valid;
  line_addr_t [WB_ENTRIES-1:0] wb_entry_line_addr;
  logic fill_fatal;
  line_addr_t fill_fatal_line;

  ume_mac_fill #(
      .MSHRS     (MSHRS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES),
      .RETRIES   (RETRIES)
  ) u_fill (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_meta_base(i_cfg.meta_base),
      .i_alloc(lk_do_miss),
      .i_alloc_mline(lk_mline),
      .i_alloc_no_fetch(lk_entry.req.write && !lk_hit),
      .i_alloc_pin(lk_hit),
      .i_alloc_retry(lk_entry.re),
      .i_alloc_way(lk_way),
      .o_free_any(mshr_free_any),
      .o_free_idx(mshr_free_idx),
      .i_merge_retry(lk_do_merge && lk_entry.re),
      .i_merge_write(lk_do_merge && lk_entry.req.write),
      .i_merge_idx(lk_mshr_idx),
      .o_valid(mshr_valid),
      .o_mline(mshr_mline),
      .o_way(mshr_way),
      .o_replay(mshr_replay),
      .o_error(mshr_error),
      .o_fetched(mshr_fetched),
      .o_pinned(mshr_pinned),
      .o_retry(mshr_retry),
      .o_install_any(install_any),
      .o_install_pick(install_pick),
      .i_install_skip(inst_skip),
      .i_inst_read((inst_read) && !inst_evict_only && mshr_fetched[inst_mshr]),
      .i_inst_mshr(inst_mshr),
      .o_inst_read_gnt(inst_read_gnt),
      .o_fill_data(fill_data),
      .i_installed(inst_write),
      .i_installed_way(inst_way),
      .i_refetch(rp_refetch),
      .i_release(rp_release),
      .i_replay_idx(rp_mshr_r),
      .i_wb_valid(wb_entry_valid),
      .i_wb_line_addr(wb_entry_line_addr),
      .o_fetch_valid(fetch_valid),
      .i_fetch_ready(fetch_ready),
      .o_fetch(fetch),
      .i_dn_rsp_valid(i_dn_rsp_valid),
      .i_dn_rsp(i_dn_rsp),
      .o_fatal(fill_fatal),
      .o_fatal_line(fill_fatal_line)
  );

  // Write-back buffer. A line that full writes allocated without a fetch is written
  // back with the strobes of its valid tags alone, so eviction never reads DRAM.
  logic wb_alloc;
  logic wb_alloc_ready;
  ctr_idx_t [WB_ENTRIES-1:0] unused_wb_index;
  logic wb_empty;
  logic wb_dn_valid;
  logic wb_dn_ready;
  dn_req_t wb_dn;
  logic unused_wb_walk_valid;
  walk_req_t unused_wb_walk;
  logic wb_err_valid;
  err_evt_t wb_err;
  line_addr_t inst_victim_addr;

  ume_meta_wbuf #(
      .ENTRIES    (WB_ENTRIES),
      .UPDATE_WALK(1'b0),
      .RETRIES    (RETRIES)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (wb_alloc),
      .o_alloc_ready     (wb_alloc_ready),
      .i_alloc_line_addr (inst_victim_addr),
      .i_alloc_index     ('0),
      .i_alloc_data      (ram_rdata),
      .i_alloc_word_valid(word_valid_r[inst_set][inst_way]),
      .o_entry_valid     (wb_entry_valid),
      .o_entry_line_addr (wb_entry_line_addr),
      .o_entry_index     (unused_wb_index),
      .o_empty           (wb_empty),
      .o_dn_valid        (wb_dn_valid),
      .i_dn_ready        (wb_dn_ready),
      .o_dn              (wb_dn),
      .i_dn_rsp_valid    (i_dn_rsp_valid),
      .i_dn_rsp          (i_dn_rsp),
      .o_walk_valid      (unused_wb_walk_valid),
      .i_walk_ready      (1'b1),
      .o_walk            (unused_wb_walk),
      .i_walk_rsp_valid  (1'b0),
      .i_walk_rsp        ('0),
      .o_err_valid       (wb_err_valid),
      .o_err             (wb_err)
  );

  // Downstream port: the choice holds until the request is taken
  logic dn_sel_wb;
  logic dn_lock_r;
  logic dn_lock_wb_r;

  assign dn_sel_wb = dn_lock_r ? dn_lock_wb_r : wb_dn_valid;
  assign o_dn_valid = dn_sel_wb ? wb_dn_valid : fetch_valid;
  assign o_dn = dn_sel_wb ? wb_dn : fetch;
  assign wb_dn_ready = dn_sel_wb && i_dn_ready;
  assign fetch_ready = fetch_valid && !dn_sel_wb && i_dn_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_lock_r <= 1'b0;
      dn_lock_wb_r <= 1'b0;
    end else begin
      dn_lock_r <= o_dn_valid && !i_dn_ready;
      dn_lock_wb_r <= dn_sel_wb;
    end
  end

  // Drop and flush epochs
  // A write's tag is answered upstream as soon as this cache takes it, so a
  // write taken before a drop or flush can still install or dirty a line after
  // the sweep has passed its set. Each request carries the epoch it was taken
  // in. A drop flips the epoch when it is taken and its sweep holds until no
  // request of the earlier epoch is left in the queue, the waiter lists or the
  // execute stage. A flush flips the epoch in a fence cycle and reaches the
  // installer only after the same wait.
  logic inv_accept;
  logic inv_sweep_ready;
  logic flush_fence_r;
  logic flush_fence;
  logic inst_flush_valid;
  logic inst_flush_ready;
  logic ex_epoch_r;
  logic [1:0][HELD_W-1:0] held_r;
  logic old_held;

  assign old_held = (held_r[!epoch_r] != '0);
  assign o_inv_ready = inv_sweep_ready && !old_held;
  assign inv_accept = i_inv_valid && o_inv_ready;
  assign flush_fence = i_flush_valid && !flush_fence_r && inst_flush_ready && !old_held;
  assign inst_flush_valid = i_flush_valid && flush_fence_r && !old_held;
  assign o_flush_ready = inst_flush_ready && flush_fence_r && !old_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else if (inv_accept || flush_fence) begin
      epoch_r <= !epoch_r;
    end
  end

  // Keep the fence only while the same flush waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_fence_r <= 1'b0;
    end else begin
      flush_fence_r <= i_flush_valid && (flush_fence_r || flush_fence) && !o_flush_ready;
    end
  end

  // Follow the execute stage, which takes a replay or a lookup hit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_epoch_r <= 1'b0;
    end else if (rp_go) begin
      ex_epoch_r <= rp_epoch_r;
    end else if (lk_do_hit) begin
      ex_epoch_r <= lk_epoch;
    end
  end

  // Count each epoch's requests from the queue to the answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        held_r[e] <= held_r[e] + HELD_W'(inq_push && (epoch_r == 1'(e)))
            - HELD_W'(ex_go && (ex_epoch_r == 1'(e)));
      end
    end
  end

  // Report owed work
  // A write is answered once this cache has taken its tag, so the tag can still
  // wait for its install and eviction with nothing left at the ports.
  assign o_owed = !wb_empty || (held_r != '0);

  // Installer and flush write-back own the data RAM once the pipeline drains
  // A line is dirty when any of its tags is
  logic [SETS-1:0][WAYS-1:0] line_dirty;
  logic [MLINE_W-1:0] unused_victim_mline;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        line_dirty[s][w] = |word_dirty_r[s][w];
      end
    end
  end

  ume_meta_install #(
      .COUNTER(1'b0),
      .SETS   (SETS),
      .WAYS   (WAYS),
      .MSHRS  (MSHRS)
  ) u_install (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_live          (live),
      .i_meta_base     (i_cfg.meta_base),
      .i_tag           (tag_r),
      .i_valid         (line_valid_r),
      .i_dirty         (line_dirty),
      .i_word_valid    (word_valid_r),
      .i_pin           (pin_r),
      .i_rec_busy      ('0),
      .i_rec_busy_page ('0),
      .i_install_any   (install_any),
      .i_install_pick  (install_pick),
      .i_mshr_item     (mshr_mline),
      .i_mshr_fetched  (mshr_fetched),
      .i_read_gnt      (inst_read_gnt),
      .i_fill_data     (fill_data),
      .i_ram_rdata     (ram_rdata),
      .i_ex_valid      (ex_valid),
      .i_wr_pending    (wr_pending),
      .i_inv_step      (inv_step),
      .i_touch_valid   (ex_go && !ex_err),
      .i_touch_set     (ex_set),
      .i_touch_way     (ex_way),
      .i_wb_alloc_ready(wb_alloc_ready),
      .i_wb_empty      (wb_empty),
      .i_flush_valid   (inst_flush_valid),
      .o_flush_ready   (inst_flush_ready),
      .o_flush_done    (o_flush_done),
      .o_busy          (inst_busy),
      .o_active        (inst_active),
      .o_skip          (inst_skip),
      .o_read          (inst_read),
      .o_capture       (inst_capture),
      .o_write         (inst_write),
      .o_set           (inst_set),
      .o_way           (inst_way),
      .o_evict         (inst_evict),
      .o_present       (inst_present),
      .o_evict_only    (inst_evict_only),
      .o_mshr          (inst_mshr),
      .o_data          (inst_data),
      .o_victim_item   (unused_victim_mline),
      .o_victim_addr   (inst_victim_addr),
      .o_wb_alloc      (wb_alloc)
  );

  // Invalidate: drop lines of a page range, one set per cycle, no write-back
  ume_meta_inv_sweep #(
      .SETS(SETS)
  ) u_inv_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_live          (live),
      .i_inv_valid     (i_inv_valid && !old_held),
      .o_inv_ready     (inv_sweep_ready),
      .i_inv_first_page(i_inv_first_page),
      .i_inv_pages     (i_inv_pages),
      .o_inv_done      (o_inv_done),
      .i_stall         (inst_active || old_held),
      .i_wb_empty      (wb_empty),
      .o_step          (inv_step),
      .o_set           (inv_set),
      .o_first         (inv_first),
      .o_end           (inv_end),
      .o_hit_valid     (inv_hit_valid),
      .o_hit_set       (inv_hit_set)
  );

  function automatic logic in_range(input page_idx_t page, input page_idx_t first,
                                    input logic [WIN_PAGES_W-1:0] last);
    return (page >= first) && (WIN_PAGES_W'(page) < last);
  endfunction

  // Find the valid ways of a set that fall in the range, and drop them in the next cycle
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      inv_hit_r[w] <= line_valid_r[inv_set][w] &&
          in_range(page_idx_t'({tag_r[inv_set][w], inv_set} >> PAGE_SHIFT), inv_first, inv_end);
    end
  end

  // Tag state updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
      word_valid_r <= '0;
      word_dirty_r <= '0;
      pin_r <= '0;
    end else begin
      if (ex_go && ex_write) begin
        word_valid_r[ex_set][ex_way][ex_word] <= 1'b1;
        word_dirty_r[ex_set][ex_way][ex_word] <= 1'b1;
      end
      if (inst_capture && inst_evict) begin
        word_dirty_r[inst_set][inst_way] <= '0;
      end
      if (inst_write) begin
        line_valid_r[inst_set][inst_way] <= 1'b1;
        pin_r[inst_set][inst_way] <= 1'b1;
        if (mshr_fetched[inst_mshr]) begin
          word_valid_r[inst_set][inst_way] <= '1;
        end else if (!inst_present) begin
          word_valid_r[inst_set][inst_way] <= '0;
        end
        if (!inst_present) begin
          word_dirty_r[inst_set][inst_way] <= '0;
        end
      end
      if (lk_do_miss && lk_hit) begin
        pin_r[lk_set][lk_way] <= 1'b1;
      end
      if (rp_release && mshr_pinned[rp_mshr_r]) begin
        pin_r[rp_set][rp_way_r] <= 1'b0;
      end
      if (inv_hit_valid) begin
        for (int w = 0; w < WAYS; w++) begin
          if (inv_hit_r[w]) begin
            line_valid_r[inv_hit_set][w] <= 1'b0;
            word_valid_r[inv_hit_set][w] <= '0;
            word_dirty_r[inv_hit_set][w] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (inst_write) begin
      tag_r[inst_set][inst_way] <= mshr_mline[inst_mshr][MLINE_W-1:SET_W];
    end
  end

  // Waiter lists, popped as the head waiter leaves for execute
  ume_meta_waitlist #(
      .LISTS  (MSHRS),
      .ENTRIES(WAITERS),
      .WIDTH  ($bits(waiter_t))
  ) u_wait (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free_any (wait_free_any),
      .i_push     (lk_do_merge || lk_do_miss),
      .i_push_list(lk_do_merge ? lk_mshr_idx : mshr_free_idx),
      .i_push_data({lk_epoch, lk_entry}),
      .i_link_sel (lk_mshr_vec),
      .i_peek_list(rp_pick),
      .o_peek_data(rp_head),
      .i_pop      (rp_go),
      .i_pop_list (rp_mshr_r),
      .o_count    (mshr_count)
  );

  // Errors from fills and from the write-back buffer share one report port
  logic fill_err_pending_r;
  err_evt_t fill_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_err_pending_r <= 1'b0;
    end else if (fill_fatal) begin
      fill_err_pending_r <= 1'b1;
    end else if (!wb_err_valid) begin
      fill_err_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_fatal) begin
      fill_err_r.cause <= CAUSE_DN_FATAL;
      fill_err_r.level <= '0;
      fill_err_r.addr  <= {fill_fatal_line, {LINE_OFS_W{1'b0}}};
    end
  end

  assign o_err_valid = wb_err_valid || fill_err_pending_r;
  assign o_err = wb_err_valid ? wb_err : fill_err_r;

  // Statistics
  logic stat_hit_r;
  logic stat_miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_hit_r  <= 1'b0;
      stat_miss_r <= 1'b0;
    end else begin
      stat_hit_r  <= lk_do_hit;
      stat_miss_r <= lk_do_merge || lk_do_miss;
    end
  end

  assign o_stat_hit  = stat_hit_r;
  assign o_stat_miss = stat_miss_r;

  logic unused_walk;

  assign unused_walk = ^{unused_wb_walk_valid, unused_wb_walk, unused_wb_index};

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_valid && !i_dn_ready |=> o_dn_valid && $stable(
      o_dn
  ))
  else $error("mac_cache: downstream request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_valid |-> $onehot0(
      lk_hit_vec
  ) && $onehot0(
      lk_mshr_vec
  ))
  else $error("mac_cache: line cached or tracked twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_valid |-> lk_set_sel == (SETS'(1) << lk_set))
  else $error("mac_cache: queued set select differs from the set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en && ram_we |-> !(rp_go && !rp_err_r) && !lk_do_hit)
  else $error("mac_cache: data RAM read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_fatal && wb_err_valid |=> fill_err_pending_r)
  else $error("mac_cache: fill error report lost");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ex_go |-> held_r[ex_epoch_r] != '0)
  else $error("mac_cache: request answered in an epoch that holds none");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r[0] <= HELD_W'(HELD_MAX)) && (held_r[1] <= HELD_W'(HELD_MAX)))
  else $error("mac_cache: more requests held than the queue, waiters and execute stage take");

  // Mark a drop whose sweep has started, for the checks below
  logic inv_swept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_inv_done) begin
      inv_swept_r <= 1'b0;
    end else if (inv_step) begin
      inv_swept_r <= 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_swept_r && ex_go && ex_write |-> !in_range(
      page_idx_t'(ex_entry.req.line >> LINE_IN_PAGE_W), inv_first, inv_end
  ))
  else $error("mac_cache: tag written into the drop range behind the sweep");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_swept_r && inst_write |-> !in_range(
      page_idx_t'(mshr_mline[inst_mshr] >> PAGE_SHIFT), inv_first, inv_end
  ))
  else $error("mac_cache: line of the drop range installed behind the sweep");


endmodule
