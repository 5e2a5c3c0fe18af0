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

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MLINE_W-1:0] mline_t;
  typedef logic [WORDS-1:0] words_t;

  typedef enum logic [2:0] {
    I_IDLE,
    I_PICK,
    I_DRAIN,
    I_READ,
    I_CAPTURE,
    I_WRITE
  } inst_state_e;

  typedef struct packed {
    logic re;
    mac_req_t req;
  } entry_t;

  function automatic line_addr_t mline_addr(input logic [PAGE_ADDR_W-1:0] base,
                                            input mline_t mline);
    return line_addr_t'(mac_line_addr(base, {mline, {WORD_W{1'b0}}}) >> LINE_OFS_W);
  endfunction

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
  logic lk_valid;
  entry_t lk_entry;
  logic lk_go;

  assign pick_re = i_re_req_valid && (!i_trk_req_valid || prefer_re_r);
  assign o_trk_req_ready = !inq_full && !pick_re && live;
  assign o_re_req_ready = !inq_full && pick_re && live;
  assign inq_push = (i_trk_req_valid && o_trk_req_ready) || (i_re_req_valid && o_re_req_ready);
  assign inq_in.re = pick_re;
  assign inq_in.req = pick_re ? i_re_req : i_trk_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_re_r <= 1'b0;
    end else if (inq_push && i_trk_req_valid && i_re_req_valid) begin
      prefer_re_r <= !pick_re;
    end
  end

  ume_meta_queue #(
      .WIDTH($bits(entry_t))
  ) u_inq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (inq_push),
      .i_data (inq_in),
      .o_full (inq_full),
      .i_pop  (lk_go),
      .o_valid(lk_valid),
      .o_data (lk_entry)
  );

  // Shared pipeline state
  logic inst_busy;
  logic wr_pending_r;
  logic ex_valid_r;
  logic ex_go;
  logic ex_free;
  logic rp_valid_r;
  logic rp_go;
  logic rp_refetch;
  inst_state_e inst_state_r;
  set_t inst_set_r;
  way_t inst_way_r;
  logic inst_evict_r;
  logic inst_present_r;
  logic inst_evict_only_r;
  logic [MSHR_W-1:0] inst_mshr_r;
  line_t inst_data_r;
  set_t inv_set;
  page_idx_t inv_first;
  logic [WIN_PAGES_W-1:0] inv_end;
  logic inv_step;
  logic inv_hit_valid;
  set_t inv_hit_set;
  logic [WAYS-1:0] inv_hit_r;

  assign inst_busy = (inst_state_r != I_IDLE) && (inst_state_r != I_PICK);
  assign ex_free   = !ex_valid_r || ex_go;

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

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      lk_hit_vec[w] = line_valid_r[lk_set][w] && (tag_r[lk_set][w] == lk_mline[MLINE_W-1:SET_W]);
    end
    lk_hit = |lk_hit_vec;
    lk_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lk_hit_vec[w]) lk_way = WAY_W'(w);
    end
    lk_word_ok = word_valid_r[lk_set][lk_way][lk_word];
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

  // Hold a re-encryption request off a fill that failed for the tracker, so it fetches again
  logic lk_hold_re;

  assign lk_hold_re = lk_entry.re && mshr_error[lk_mshr_idx] && !mshr_retry[lk_mshr_idx];

  always_comb begin
    lk_go = 1'b0;
    if (lk_valid && !inst_busy) begin
      if (lk_mshr_hit) begin
        lk_go = wait_free_any && !lk_hold_re;
      end else if (lk_serve) begin
        lk_go = !rp_valid_r && !wr_pending_r && ex_free;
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
  logic rp_err_r;
  logic [MSHR_W-1:0] rp_mshr_r;
  way_t rp_way_r;
  logic rp_load;
  logic [MSHR_W-1:0] rp_pick;
  logic rp_pick_any;
  entry_t rp_head;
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
  assign rp_go = rp_valid_r && !inst_busy && ex_free && (rp_err_r || !wr_pending_r) && !rp_refetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_valid_r <= 1'b0;
    end else if (rp_load) begin
      rp_valid_r <= 1'b1;
    end else if (rp_go || rp_refetch) begin
      rp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp_load) begin
      rp_entry_r <= rp_head;
      rp_err_r   <= mshr_error[rp_pick];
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
  logic [SET_W+WAY_W-1:0] wr_addr_r;
  line_t wr_data_r;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {lk_set, lk_way};
    ram_wdata = wr_data_r;
    if (wr_pending_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wr_addr_r;
    end else if (inst_state_r == I_WRITE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = {inst_set_r, inst_way_r};
      ram_wdata = inst_data_r;
    end else if (inst_state_r == I_READ) begin
      ram_en   = inst_evict_r || inst_present_r;
      ram_addr = {inst_set_r, inst_way_r};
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
  entry_t ex_entry_r;
  logic ex_err_r;
  set_t ex_set_r;
  way_t ex_way_r;
  logic ex_cap_valid_r;
  line_t ex_cap_r;
  logic fwd_valid_r;
  logic [SET_W+WAY_W-1:0] fwd_addr_r;
  line_t fwd_r;
  line_t ex_line;
  line_t ex_line_new;
  logic [WORD_W-1:0] ex_word;
  logic ex_write;
  mac_rsp_t ex_rsp;
  logic ex_rsp_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
    end else if (rp_go || lk_do_hit) begin
      ex_valid_r <= 1'b1;
    end else if (ex_go) begin
      ex_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp_go) begin
      ex_entry_r <= rp_entry_r;
      ex_err_r   <= rp_err_r;
      ex_set_r   <= rp_set;
      ex_way_r   <= rp_way_r;
    end else if (lk_do_hit) begin
      ex_entry_r <= lk_entry;
      ex_err_r   <= 1'b0;
      ex_set_r   <= lk_set;
      ex_way_r   <= lk_way;
    end
  end

  // The line written by the last write is newer than a read issued beside it
  always_comb begin
    if (ex_cap_valid_r) begin
      ex_line = ex_cap_r;
    end else if (fwd_valid_r && fwd_addr_r == {ex_set_r, ex_way_r}) begin
      ex_line = fwd_r;
    end else begin
      ex_line = ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_cap_valid_r <= 1'b0;
    end else begin
      ex_cap_valid_r <= ex_valid_r && !ex_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !ex_cap_valid_r) begin
      ex_cap_r <= ex_line;
    end
  end

  assign ex_word  = ex_entry_r.req.line[WORD_W-1:0];
  assign ex_write = !ex_err_r && ex_entry_r.req.write;

  always_comb begin
    ex_line_new = ex_line;
    ex_line_new[ex_word*MAC_W+:MAC_W] = mac_to_lanes(ex_entry_r.req.mac);
    ex_rsp.src = ex_entry_r.req.src;
    ex_rsp.tag = ex_entry_r.req.tag;
    ex_rsp.error = ex_err_r;
    ex_rsp.mac = (ex_err_r || ex_entry_r.req.write) ? '0 :
        lanes_to_mac(ex_line[ex_word*MAC_W+:MAC_W]);
  end

  // Answer queues, one per port
  logic [1:0] rspq_full;

  assign ex_rsp_full = rspq_full[ex_entry_r.re];
  assign ex_go = ex_valid_r && !ex_rsp_full;

  ume_meta_queue #(
      .WIDTH($bits(mac_rsp_t))
  ) u_trk_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go && !ex_entry_r.re),
      .i_data (ex_rsp),
      .o_full (rspq_full[0]),
      .i_pop  (o_trk_rsp_valid && i_trk_rsp_ready),
      .o_valid(o_trk_rsp_valid),
      .o_data (o_trk_rsp)
  );

  ume_meta_queue #(
      .WIDTH($bits(mac_rsp_t))
  ) u_re_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go && ex_entry_r.re),
      .i_data (ex_rsp),
      .o_full (rspq_full[1]),
      .i_pop  (o_re_rsp_valid && i_re_rsp_ready),
      .o_valid(o_re_rsp_valid),
      .o_data (o_re_rsp)
  );

  // Write the updated line back in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      fwd_valid_r  <= 1'b0;
    end else begin
      wr_pending_r <= ex_go && ex_write;
      if (ex_go && ex_write) begin
        fwd_valid_r <= 1'b1;
      end else if (inst_state_r == I_WRITE) begin
        fwd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_write) begin
      wr_addr_r <= {ex_set_r, ex_way_r};
      wr_data_r <= ex_line_new;
      fwd_addr_r <= {ex_set_r, ex_way_r};
      fwd_r <= ex_line_new;
    end
  end

  // MSHRs and fetches
  logic install_any;
  logic [MSHR_W-1:0] install_pick;
  logic inst_start;
  logic inst_ok;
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
      .i_install_skip((inst_state_r == I_PICK) && !inst_evict_only_r && !inst_ok),
      .i_inst_read((inst_state_r == I_READ) && !inst_evict_only_r && mshr_fetched[inst_mshr_r]),
      .i_inst_mshr(inst_mshr_r),
      .o_inst_read_gnt(inst_read_gnt),
      .o_fill_data(fill_data),
      .i_installed(inst_state_r == I_WRITE),
      .i_installed_way(inst_way_r),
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

  // Write-back buffer, which fetches and merges a partly valid line before writing it
  logic wb_alloc;
  logic wb_alloc_ready;
  page_idx_t [WB_ENTRIES-1:0] unused_wb_page;
  logic wb_empty;
  logic wb_dn_valid;
  logic wb_dn_ready;
  dn_req_t wb_dn;
  logic unused_wb_walk_valid;
  walk_req_t unused_wb_walk;
  logic wb_err_valid;
  err_evt_t wb_err;
  line_addr_t inst_victim_addr_r;

  ume_meta_wbuf #(
      .ENTRIES    (WB_ENTRIES),
      .FETCH      (1'b1),
      .UPDATE_WALK(1'b0),
      .RETRIES    (RETRIES)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (wb_alloc),
      .o_alloc_ready     (wb_alloc_ready),
      .i_alloc_line_addr (inst_victim_addr_r),
      .i_alloc_page      ('0),
      .i_alloc_data      (ram_rdata),
      .i_alloc_word_valid(word_valid_r[inst_set_r][inst_way_r]),
      .o_entry_valid     (wb_entry_valid),
      .o_entry_line_addr (wb_entry_line_addr),
      .o_entry_page      (unused_wb_page),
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

  // Installer and flush write-back own the data RAM once the pipeline drains
  logic flush_active_r;
  logic flush_sweep_r;
  set_t flush_set_r;
  logic [WAYS-1:0] flush_dirty_vec;
  logic flush_evict;
  logic [TAGB_W-1:0] inst_tag;
  logic [WAYS-1:0] inst_present_vec;
  logic inst_present;
  logic [WAYS-1:0] inst_cand;
  logic [WAYS-1:0] inst_free;
  logic inst_victim_any;
  way_t inst_victim;
  logic inst_victim_dirty;
  logic inst_drained;
  logic lru_any;
  way_t lru_way;
  logic touch_valid_r;
  set_t touch_set_r;
  way_t touch_way_r;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      flush_dirty_vec[w] = line_valid_r[flush_set_r][w] && (|word_dirty_r[flush_set_r][w]);
    end
  end

  assign flush_evict = flush_active_r && flush_sweep_r && (|flush_dirty_vec);
  assign inst_tag = mshr_mline[inst_mshr_r][MLINE_W-1:SET_W];

  // A line that is still present takes the merge in place, else a free way, else the
  // least recently used way that is not pinned
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      inst_present_vec[w] = !inst_evict_only_r && line_valid_r[inst_set_r][w]
                            && (tag_r[inst_set_r][w] == inst_tag);
      inst_free[w] = !inst_evict_only_r && !line_valid_r[inst_set_r][w];
      if (inst_evict_only_r) begin
        inst_cand[w] = line_valid_r[inst_set_r][w] && (|word_dirty_r[inst_set_r][w]);
      end else begin
        inst_cand[w] = !pin_r[inst_set_r][w];
      end
    end
    inst_present = |inst_present_vec;
    inst_victim_any = lru_any;
    inst_victim = lru_way;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inst_free[w]) begin
        inst_victim_any = 1'b1;
        inst_victim = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inst_present_vec[w]) begin
        inst_victim_any = 1'b1;
        inst_victim = WAY_W'(w);
      end
    end
    inst_victim_dirty = !inst_present && line_valid_r[inst_set_r][inst_victim]
                        && (|word_dirty_r[inst_set_r][inst_victim]);
  end

  // Age the ways on every answer and install, an answer a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_valid_r <= 1'b0;
    end else begin
      touch_valid_r <= ex_go && !ex_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_set_r <= ex_set_r;
    touch_way_r <= ex_way_r;
  end

  ume_meta_lru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_lru (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_touch    (touch_valid_r || (inst_state_r == I_WRITE)),
      .i_touch_set(touch_valid_r ? touch_set_r : inst_set_r),
      .i_touch_way(touch_valid_r ? touch_way_r : inst_way_r),
      .i_pick_set (inst_set_r),
      .i_pick_cand(inst_cand),
      .o_pick_any (lru_any),
      .o_pick_way (lru_way)
  );

  assign inst_ok = inst_victim_any && (!inst_victim_dirty || wb_alloc_ready);
  assign inst_start = (inst_state_r == I_IDLE) && !inv_step && (install_any || flush_evict);
  assign inst_drained = !ex_valid_r && !wr_pending_r && inst_ok;
  assign wb_alloc = (inst_state_r == I_CAPTURE) && inst_evict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_state_r <= I_IDLE;
    end else begin
      case (inst_state_r)
        I_IDLE: begin
          if (inst_start) begin
            inst_state_r <= I_PICK;
          end
        end

        // Hold the pipeline only with a victim in hand, because the replays that
        // would unpin one cannot run while the installer holds it
        I_PICK: begin
          inst_state_r <= inst_ok ? I_DRAIN : I_IDLE;
        end
        I_DRAIN: begin
          if (!inst_victim_any) begin
            inst_state_r <= I_IDLE;
          end else if (inst_drained) begin
            inst_state_r <= I_READ;
          end
        end
        I_READ: begin
          if (inst_evict_only_r || !mshr_fetched[inst_mshr_r] || inst_read_gnt) begin
            inst_state_r <= I_CAPTURE;
          end
        end
        I_CAPTURE: begin
          inst_state_r <= inst_evict_only_r ? I_IDLE : I_WRITE;
        end
        I_WRITE: begin
          inst_state_r <= I_IDLE;
        end
        default: inst_state_r <= I_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (inst_start) begin
      inst_evict_only_r <= !install_any;
      inst_mshr_r <= install_pick;
      inst_set_r <= install_any ? mshr_mline[install_pick][SET_W-1:0] : flush_set_r;
    end
    if (inst_state_r == I_DRAIN && inst_drained) begin
      inst_way_r <= inst_victim;
      inst_evict_r <= inst_victim_dirty || inst_evict_only_r;
      inst_present_r <= inst_present;
    end

    if (inst_state_r == I_READ) begin
      inst_victim_addr_r <=
          mline_addr(i_cfg.meta_base, {tag_r[inst_set_r][inst_way_r], inst_set_r});
    end

    // Keep local tags and take fetched ones for the rest
    if (inst_state_r == I_CAPTURE) begin
      for (int w = 0; w < WORDS; w++) begin
        if (inst_present_r && word_valid_r[inst_set_r][inst_way_r][w]) begin
          inst_data_r[w*MAC_W+:MAC_W] <= ram_rdata[w*MAC_W+:MAC_W];
        end else if (mshr_fetched[inst_mshr_r]) begin
          inst_data_r[w*MAC_W+:MAC_W] <= fill_data[w*MAC_W+:MAC_W];
        end else begin
          inst_data_r[w*MAC_W+:MAC_W] <= '0;
        end
      end
    end
  end

  // Flush: write back every dirty line, then wait for the buffer to empty
  logic flush_done_r;

  assign o_flush_ready = !flush_active_r && live;
  assign o_flush_done  = flush_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_sweep_r <= 1'b0;
      flush_set_r <= '0;
      flush_done_r <= 1'b0;
    end else begin
      flush_done_r <= 1'b0;
      if (i_flush_valid && o_flush_ready) begin
        flush_active_r <= 1'b1;
        flush_sweep_r <= 1'b1;
        flush_set_r <= '0;
      end else if (flush_active_r && flush_sweep_r) begin
        if (!(|flush_dirty_vec) && !((inst_state_r != I_IDLE) && inst_evict_only_r)) begin
          flush_set_r <= flush_set_r + 1'b1;
          if (flush_set_r == set_t'(SETS - 1)) begin
            flush_sweep_r <= 1'b0;
          end
        end
      end else if (flush_active_r && wb_empty && (inst_state_r == I_IDLE)) begin
        flush_active_r <= 1'b0;
        flush_done_r   <= 1'b1;
      end
    end
  end

  // Invalidate: drop lines of a page range, one set per cycle, no write-back
  ume_meta_inv_sweep #(
      .SETS(SETS)
  ) u_inv_sweep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_live          (live),
      .i_inv_valid     (i_inv_valid),
      .o_inv_ready     (o_inv_ready),
      .i_inv_first_page(i_inv_first_page),
      .i_inv_pages     (i_inv_pages),
      .o_inv_done      (o_inv_done),
      .i_stall         (inst_busy),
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

  // Find the ways of a set that fall in the range, and drop them in the next cycle
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      inv_hit_r[w] <= in_range(page_idx_t'({tag_r[inv_set][w], inv_set} >> PAGE_SHIFT),
                               inv_first, inv_end);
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
        word_valid_r[ex_set_r][ex_way_r][ex_word] <= 1'b1;
        word_dirty_r[ex_set_r][ex_way_r][ex_word] <= 1'b1;
      end
      if (inst_state_r == I_CAPTURE && inst_evict_r) begin
        word_dirty_r[inst_set_r][inst_way_r] <= '0;
      end
      if (inst_state_r == I_WRITE) begin
        line_valid_r[inst_set_r][inst_way_r] <= 1'b1;
        pin_r[inst_set_r][inst_way_r] <= 1'b1;
        if (mshr_fetched[inst_mshr_r]) begin
          word_valid_r[inst_set_r][inst_way_r] <= '1;
        end else if (!inst_present_r) begin
          word_valid_r[inst_set_r][inst_way_r] <= '0;
        end
        if (!inst_present_r) begin
          word_dirty_r[inst_set_r][inst_way_r] <= '0;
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
    if (inst_state_r == I_WRITE) begin
      tag_r[inst_set_r][inst_way_r] <= mshr_mline[inst_mshr_r][MLINE_W-1:SET_W];
    end
  end

  // Waiter lists, popped as the head waiter leaves for execute
  ume_meta_waitlist #(
      .LISTS  (MSHRS),
      .ENTRIES(WAITERS),
      .WIDTH  ($bits(entry_t))
  ) u_wait (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free_any (wait_free_any),
      .i_push     (lk_do_merge || lk_do_miss),
      .i_push_list(lk_do_merge ? lk_mshr_idx : mshr_free_idx),
      .i_push_data(lk_entry),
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

  assign unused_walk = ^{unused_wb_walk_valid, unused_wb_walk, unused_wb_page};

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trk_rsp_valid && !i_trk_rsp_ready |=> o_trk_rsp_valid && $stable(
      o_trk_rsp
  ))
  else $error("mac_cache: tracker answer changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_re_rsp_valid && !i_re_rsp_ready |=> o_re_rsp_valid && $stable(
      o_re_rsp
  ))
  else $error("mac_cache: re-encryption answer changed while stalled");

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en && ram_we |-> !(rp_go && !rp_err_r) && !lk_do_hit)
  else $error("mac_cache: data RAM read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_fatal && wb_err_valid |=> fill_err_pending_r)
  else $error("mac_cache: fill error report lost");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) inst_state_r == I_WRITE |-> !touch_valid_r)
  else $error("mac_cache: answer and install touch the replacement state together");

endmodule
