// Counter cache

module ume_ctr_cache
  import ume_pkg::*;
#(
    parameter int unsigned SETS = CTR_SETS,
    parameter int unsigned WAYS = CTR_WAYS,
    parameter int unsigned MSHRS = CTR_MSHRS,
    parameter int unsigned WAITERS = 32,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned BUSY_PAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Tracker requests and responses
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  ctr_req_t i_req,
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output ctr_rsp_t o_rsp,

    // Walker
    output logic      o_walk_valid,
    input  logic      i_walk_ready,
    output walk_req_t o_walk,
    input  logic      i_walk_rsp_valid,
    output logic      o_walk_rsp_ready,
    input  walk_rsp_t i_walk_rsp,

    // Downstream arbiter
    output logic    o_dn_valid,
    input  logic    i_dn_ready,
    output dn_req_t o_dn,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Re-encryption engine
    output logic       o_reenc_valid,
    input  logic       i_reenc_ready,
    output reenc_req_t o_reenc,
    input  logic       i_reenc_done,
    input  page_idx_t  i_reenc_done_page,

    // Major high-water mark
    output logic   o_hwm_valid,
    output major_t o_hwm_major,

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
    output logic     o_stat_overflow,
    output logic     o_changed,
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned TAGB_W = PAGE_IDX_W - SET_W;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned COUNT_W = $clog2(WAITERS + 1);
  localparam int unsigned RECS = BUSY_PAGES + 1;
  localparam minor_t MINOR_MAX = '1;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W+WAY_W-1:0] ram_addr_t;

  typedef enum logic [2:0] {
    I_IDLE,
    I_PICK,
    I_CHECK,
    I_DRAIN,
    I_READ,
    I_CAPTURE,
    I_WRITE
  } inst_state_e;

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

  // Tag array in flops
  logic [SETS-1:0][WAYS-1:0][TAGB_W-1:0] tag_r;
  logic [SETS-1:0][WAYS-1:0] valid_r;
  logic [SETS-1:0][WAYS-1:0] dirty_r;
  logic [SETS-1:0][WAYS-1:0] pin_r;
  logic touch_valid_r;

  // MSHR view
  logic [MSHRS-1:0] mshr_valid;
  page_idx_t [MSHRS-1:0] mshr_page;
  logic [MSHRS-1:0][WAY_W-1:0] mshr_way;
  logic [MSHRS-1:0] mshr_replay;
  logic [MSHRS-1:0] mshr_error;
  logic [MSHRS-1:0][COUNT_W-1:0] mshr_count;
  logic mshr_free_any;
  logic [MSHR_W-1:0] mshr_free_idx;

  // Shared pipeline state, declared ahead of use
  logic inst_busy;
  logic wr_pending_r;
  logic ex_valid_r;
  logic ex_go;
  logic ex_free;
  logic rp_valid_r;
  logic rp_go;
  inst_state_e inst_state_r;
  set_t inst_set_r;
  way_t inst_way_r;
  logic inst_evict_r;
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

  assign inst_busy = (inst_state_r != I_IDLE) && (inst_state_r != I_PICK) && (inst_state_r != I_CHECK);
  assign ex_free = !ex_valid_r || ex_go;

  // Lookup stage: tag compare and decision in one cycle
  logic lk_valid;
  ctr_req_t lk_req;
  set_t lk_set;
  logic [WAYS-1:0] lk_hit_vec;
  logic lk_hit;
  way_t lk_way;
  logic [MSHRS-1:0] lk_mshr_vec;
  logic lk_mshr_hit;
  logic [MSHR_W-1:0] lk_mshr_idx;
  logic lk_go;
  logic lk_do_hit;
  logic lk_do_merge;
  logic lk_do_miss;
  logic wait_free_any;

  // Input queue of two, so the ready is a register
  logic inq_full;

  ume_meta_queue #(
      .WIDTH($bits(ctr_req_t))
  ) u_inq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_req_valid && o_req_ready),
      .i_data (i_req),
      .o_full (inq_full),
      .i_pop  (lk_go),
      .o_valid(lk_valid),
      .o_data (lk_req)
  );

  assign o_req_ready = !inq_full && live;
  assign lk_set = lk_req.page[SET_W-1:0];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      lk_hit_vec[w] = valid_r[lk_set][w] && (tag_r[lk_set][w] == lk_req.page[PAGE_IDX_W-1:SET_W]);
    end
    lk_hit = |lk_hit_vec;
    lk_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lk_hit_vec[w]) lk_way = WAY_W'(w);
    end
    for (int m = 0; m < MSHRS; m++) begin
      lk_mshr_vec[m] = mshr_valid[m] && (mshr_page[m] == lk_req.page);
    end
    lk_mshr_hit = |lk_mshr_vec;
    lk_mshr_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (lk_mshr_vec[m]) lk_mshr_idx = MSHR_W'(m);
    end
  end

  // A request behind an open MSHR joins its list, so its block answers in arrival order
  always_comb begin
    lk_go = 1'b0;
    if (lk_valid && !inst_busy) begin
      if (lk_mshr_hit) begin
        lk_go = wait_free_any;
      end else if (lk_hit) begin
        lk_go = !rp_valid_r && !wr_pending_r && ex_free;
      end else begin
        lk_go = wait_free_any && mshr_free_any;
      end
    end
    lk_do_merge = lk_go && lk_mshr_hit;
    lk_do_hit   = lk_go && !lk_mshr_hit && lk_hit;
    lk_do_miss  = lk_go && !lk_mshr_hit && !lk_hit;
  end

  // Replay register: waiters of a filled or failed MSHR, oldest first
  ctr_req_t rp_req_r;
  logic rp_err_r;
  logic [MSHR_W-1:0] rp_mshr_r;
  way_t rp_way_r;
  logic rp_load;
  logic [MSHR_W-1:0] rp_pick;
  logic rp_pick_any;
  ctr_req_t rp_head;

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
  assign rp_go   = rp_valid_r && !inst_busy && ex_free && (rp_err_r || !wr_pending_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_valid_r <= 1'b0;
    end else if (rp_load) begin
      rp_valid_r <= 1'b1;
    end else if (rp_go) begin
      rp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp_load) begin
      rp_req_r <= rp_head;
      rp_req_r.page <= mshr_page[rp_pick];
      rp_err_r <= mshr_error[rp_pick];
      rp_mshr_r <= rp_pick;
      rp_way_r <= mshr_way[rp_pick];
    end
  end

  // Release an MSHR when its last waiter leaves, unless one joins in the same cycle
  logic rp_release;

  assign rp_release = rp_go && (mshr_count[rp_mshr_r] == '0)
                      && !(lk_do_merge && lk_mshr_idx == rp_mshr_r);

  // Data RAM, one block per set and way
  logic ram_en;
  logic ram_we;
  ram_addr_t ram_addr;
  line_t ram_wdata;
  line_t ram_rdata;
  ram_addr_t wr_addr_r;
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
      ram_en   = inst_evict_r;
      ram_addr = {inst_set_r, inst_way_r};
    end else if (rp_go && !rp_err_r) begin
      ram_en   = 1'b1;
      ram_addr = {rp_req_r.page[SET_W-1:0], rp_way_r};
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

  // Execute stage: key check, busy check, increment and answer
  ctr_req_t ex_req_r;
  logic ex_err_r;
  set_t ex_set_r;
  way_t ex_way_r;
  logic ex_cap_valid_r;
  ctr_block_t ex_cap_r;
  logic fwd_valid_r;
  ram_addr_t fwd_addr_r;
  ctr_block_t fwd_r;
  ctr_block_t ex_block;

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
      ex_req_r <= rp_req_r;
      ex_err_r <= rp_err_r;
      ex_set_r <= rp_req_r.page[SET_W-1:0];
      ex_way_r <= rp_way_r;
    end else if (lk_do_hit) begin
      ex_req_r <= lk_req;
      ex_err_r <= 1'b0;
      ex_set_r <= lk_set;
      ex_way_r <= lk_way;
    end
  end

  // The block written by the last increment is newer than a read issued beside it
  always_comb begin
    if (ex_cap_valid_r) begin
      ex_block = ex_cap_r;
    end else if (fwd_valid_r && fwd_addr_r == {ex_set_r, ex_way_r}) begin
      ex_block = fwd_r;
    end else begin
      ex_block = ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_cap_valid_r <= 1'b0;
    end else if (ex_go || !ex_valid_r) begin
      ex_cap_valid_r <= 1'b0;
    end else begin
      ex_cap_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !ex_cap_valid_r) begin
      ex_cap_r <= ex_block;
    end
  end

  // Busy pages and the retries they still owe
  logic ex_rec_hit;
  logic ex_turn;
  logic [RECS-1:0] rec_busy;
  page_idx_t [RECS-1:0] rec_busy_page;

  // Decide the answer
  minor_t ex_minor_old;
  logic ex_key_ok;
  logic ex_busy;
  logic ex_inc;
  logic ex_overflow;
  logic ex_ovf_stall;
  ctr_status_e ex_status;
  ctr_block_t ex_block_new;
  logic ex_rsp_full;

  assign ex_minor_old = ex_block.minor[ex_req_r.line];
  assign ex_key_ok = (ex_block.key_id == ex_req_r.key_id);
  assign ex_busy = ex_rec_hit && !ex_turn;
  assign ex_inc = !ex_err_r && !ex_busy && ex_key_ok && (ex_req_r.op == CTR_OP_INC);
  assign ex_overflow = ex_inc && (ex_minor_old == MINOR_MAX);
  assign ex_ovf_stall = ex_overflow && o_reenc_valid;
  assign ex_go = ex_valid_r && !ex_rsp_full && !ex_ovf_stall;

  always_comb begin
    if (ex_busy) begin
      ex_status = CTR_ST_BUSY;
    end else if (ex_err_r) begin
      ex_status = CTR_ST_ERROR;
    end else if (!ex_key_ok) begin
      ex_status = CTR_ST_KEY_MISMATCH;
    end else begin
      ex_status = CTR_ST_OK;
    end
  end

  always_comb begin
    ex_block_new = ex_block;
    if (ex_overflow) begin
      ex_block_new.major = ex_block.major + 1'b1;
      ex_block_new.minor = '0;
    end else begin
      ex_block_new.minor[ex_req_r.line] = ex_minor_old + 1'b1;
    end
  end

  // Answer queue of two
  ctr_rsp_t ex_rsp;

  always_comb begin
    ex_rsp.tag = ex_req_r.tag;
    ex_rsp.status = ex_status;
    ex_rsp.major = ex_overflow ? ex_block_new.major : ex_block.major;
    ex_rsp.minor_old = ex_minor_old;
    ex_rsp.minor_new = ex_inc ? ex_block_new.minor[ex_req_r.line] : ex_minor_old;
    ex_rsp.overflow = ex_overflow;
    if (ex_status != CTR_ST_OK) begin
      ex_rsp.major = '0;
      ex_rsp.minor_old = '0;
      ex_rsp.minor_new = '0;
    end
  end

  ume_meta_queue #(
      .WIDTH($bits(ctr_rsp_t))
  ) u_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go),
      .i_data (ex_rsp),
      .o_full (ex_rsp_full),
      .i_pop  (o_rsp_valid && i_rsp_ready),
      .o_valid(o_rsp_valid),
      .o_data (o_rsp)
  );

  // Write the incremented block back in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      fwd_valid_r  <= 1'b0;
    end else begin
      wr_pending_r <= ex_go && ex_inc;
      if (ex_go && ex_inc) begin
        fwd_valid_r <= 1'b1;
      end else if (inst_state_r == I_WRITE) begin
        fwd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_inc) begin
      wr_addr_r <= {ex_set_r, ex_way_r};
      wr_data_r <= ex_block_new;
      fwd_addr_r <= {ex_set_r, ex_way_r};
      fwd_r <= ex_block_new;
    end
  end

  // Hand the old block to re-encryption
  logic reenc_valid_r;
  reenc_req_t reenc_r;
  logic hwm_valid_r;
  major_t hwm_major_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reenc_valid_r <= 1'b0;
      hwm_valid_r   <= 1'b0;
    end else begin
      if (reenc_valid_r && i_reenc_ready) begin
        reenc_valid_r <= 1'b0;
      end
      if (ex_go && ex_overflow) begin
        reenc_valid_r <= 1'b1;
      end
      hwm_valid_r <= ex_go && ex_overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_overflow) begin
      reenc_r.page <= ex_req_r.page;
      reenc_r.old_block <= ex_block;
      reenc_r.new_major <= ex_block_new.major;
      hwm_major_r <= ex_block_new.major;
    end
  end

  assign o_reenc_valid = reenc_valid_r;
  assign o_reenc = reenc_r;
  assign o_hwm_valid = hwm_valid_r;
  assign o_hwm_major = hwm_major_r;

  function automatic logic in_range(input page_idx_t page, input page_idx_t first,
                                    input logic [WIN_PAGES_W-1:0] last);
    return (page >= first) && (WIN_PAGES_W'(page) < last);
  endfunction

  // Busy records: a request to a busy page, or one that is not the oldest owed retry,
  // is answered busy and queued, and the queue head is served once re-encryption is done.
  // A failed fill answers busy too while a record is open, so that no owed retry is lost.
  // An overflow never waits for a record, because owed retries behind it would never
  // arrive. When the page records run out it takes the spill record, which then holds
  // every page without a record of its own until its queue drains.
  ume_ctr_busy #(
      .PAGES(BUSY_PAGES)
  ) u_busy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_page       (ex_req_r.page),
      .i_tag        (ex_req_r.tag),
      .o_hit        (ex_rec_hit),
      .o_turn       (ex_turn),
      .i_go         (ex_go),
      .i_overflow   (ex_overflow),
      .i_done       (i_reenc_done),
      .i_done_page  (i_reenc_done_page),
      .i_clear      (inv_step),
      .i_clear_first(inv_first),
      .i_clear_end  (inv_end),
      .o_busy       (rec_busy),
      .o_busy_page  (rec_busy_page)
  );

  // MSHRs, fetches and verify walks
  logic install_any;
  logic [MSHR_W-1:0] install_pick;
  logic inst_start;
  logic inst_ok;
  logic inst_ok_r;
  logic inst_read_gnt;
  line_t fill_data;
  logic fetch_valid;
  logic fetch_ready;
  dn_req_t fetch;
  logic verify_valid;
  logic verify_ready;
  walk_req_t verify;
  logic [WB_ENTRIES-1:0] wb_entry_valid;
  page_idx_t [WB_ENTRIES-1:0] wb_entry_page;

  ume_ctr_fill #(
      .MSHRS     (MSHRS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta_base     (i_cfg.meta_base),
      .i_alloc         (lk_do_miss),
      .i_alloc_page    (lk_req.page),
      .o_free_any      (mshr_free_any),
      .o_free_idx      (mshr_free_idx),
      .o_valid         (mshr_valid),
      .o_page          (mshr_page),
      .o_way           (mshr_way),
      .o_replay        (mshr_replay),
      .o_error         (mshr_error),
      .o_install_any   (install_any),
      .o_install_pick  (install_pick),
      .i_install_skip  ((inst_state_r == I_CHECK) && !inst_evict_only_r && !inst_ok_r),
      .i_inst_read     ((inst_state_r == I_READ) && !inst_evict_only_r),
      .i_inst_mshr     (inst_mshr_r),
      .o_inst_read_gnt (inst_read_gnt),
      .o_fill_data     (fill_data),
      .i_installed     (inst_state_r == I_WRITE),
      .i_installed_way (inst_way_r),
      .i_release       (rp_release),
      .i_release_idx   (rp_mshr_r),
      .i_wb_valid      (wb_entry_valid),
      .i_wb_page       (wb_entry_page),
      .o_fetch_valid   (fetch_valid),
      .i_fetch_ready   (fetch_ready),
      .o_fetch         (fetch),
      .i_dn_rsp_valid  (i_dn_rsp_valid),
      .i_dn_rsp        (i_dn_rsp),
      .o_verify_valid  (verify_valid),
      .i_verify_ready  (verify_ready),
      .o_verify        (verify),
      .i_walk_rsp_valid(i_walk_rsp_valid),
      .i_walk_rsp      (i_walk_rsp)
  );

  // Write-back buffer
  logic wb_alloc;
  logic wb_alloc_ready;
  line_addr_t [WB_ENTRIES-1:0] unused_wb_line_addr;
  logic wb_empty;
  logic wb_dn_valid;
  logic wb_dn_ready;
  dn_req_t wb_dn;
  logic wb_walk_valid;
  logic wb_walk_ready;
  walk_req_t wb_walk;
  page_idx_t inst_victim_page_r;
  line_addr_t inst_victim_addr_r;

  ume_meta_wbuf #(
      .ENTRIES    (WB_ENTRIES),
      .FETCH      (1'b0),
      .UPDATE_WALK(1'b1)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (wb_alloc),
      .o_alloc_ready     (wb_alloc_ready),
      .i_alloc_line_addr (inst_victim_addr_r),
      .i_alloc_page      (inst_victim_page_r),
      .i_alloc_data      (ram_rdata),
      .i_alloc_word_valid('1),
      .o_entry_valid     (wb_entry_valid),
      .o_entry_line_addr (unused_wb_line_addr),
      .o_entry_page      (wb_entry_page),
      .o_empty           (wb_empty),
      .o_dn_valid        (wb_dn_valid),
      .i_dn_ready        (wb_dn_ready),
      .o_dn              (wb_dn),
      .i_dn_rsp_valid    (i_dn_rsp_valid),
      .i_dn_rsp          (i_dn_rsp),
      .o_walk_valid      (wb_walk_valid),
      .i_walk_ready      (wb_walk_ready),
      .o_walk            (wb_walk),
      .i_walk_rsp_valid  (i_walk_rsp_valid),
      .i_walk_rsp        (i_walk_rsp),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err)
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

  // Walker port: update walks first, the choice holds until taken
  logic walk_sel_wb;
  logic walk_lock_r;
  logic walk_lock_wb_r;

  assign walk_sel_wb = walk_lock_r ? walk_lock_wb_r : wb_walk_valid;
  assign o_walk_valid = walk_sel_wb ? wb_walk_valid : verify_valid;
  assign o_walk = walk_sel_wb ? wb_walk : verify;
  assign wb_walk_ready = walk_sel_wb && i_walk_ready;
  assign verify_ready = verify_valid && !walk_sel_wb && i_walk_ready;
  assign o_walk_rsp_ready = live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_lock_r <= 1'b0;
      walk_lock_wb_r <= 1'b0;
    end else begin
      walk_lock_r <= o_walk_valid && !i_walk_ready;
      walk_lock_wb_r <= walk_sel_wb;
    end
  end

  // Installer and flush write-back: they own the data RAM once the pipeline drains
  logic flush_active_r;
  logic flush_sweep_r;
  set_t flush_set_r;
  logic [WAYS-1:0] flush_dirty_vec;
  logic flush_evict;
  logic [WAYS-1:0] inst_cand;
  logic [WAYS-1:0] inst_free;
  logic inst_victim_any;
  way_t inst_victim;
  logic inst_victim_dirty;
  logic lru_any;
  way_t lru_way;
  set_t touch_set_r;
  way_t touch_way_r;

  assign flush_dirty_vec = valid_r[flush_set_r] & dirty_r[flush_set_r];
  assign flush_evict = flush_active_r && flush_sweep_r && (|flush_dirty_vec);
  assign inst_ok = inst_victim_any && (!inst_victim_dirty || wb_alloc_ready);
  assign inst_start = (inst_state_r == I_IDLE) && !inv_step && (install_any || flush_evict);

  // Pick the victim: a free way, else the least recently used way that is
  // neither pinned for replay nor busy under re-encryption
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      page_idx_t way_page;
      way_page = {tag_r[inst_set_r][w], inst_set_r};
      inst_free[w] = !valid_r[inst_set_r][w];
      inst_cand[w] = !pin_r[inst_set_r][w];
      for (int r = 0; r < RECS; r++) begin
        if (rec_busy[r] && rec_busy_page[r] == way_page) begin
          inst_cand[w] = 1'b0;
        end
      end
      if (inst_evict_only_r) begin
        inst_cand[w] = valid_r[inst_set_r][w] && dirty_r[inst_set_r][w];
        inst_free[w] = 1'b0;
      end
    end
    inst_victim_any = lru_any;
    inst_victim = lru_way;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inst_free[w]) begin
        inst_victim_any = 1'b1;
        inst_victim = WAY_W'(w);
      end
    end
    inst_victim_dirty = valid_r[inst_set_r][inst_victim] && dirty_r[inst_set_r][inst_victim];
  end

  // Age the ways on every answer and install. An answer touches its way a cycle late,
  // which can only make a victim choice slightly stale, never wrong.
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

  logic inst_drained;
  logic inst_victim_any_r;
  way_t inst_victim_r;
  logic inst_victim_dirty_r;

  // Register the victim choice and use it a cycle later. The drain waits for the last
  // execute write, so the registered choice is current when the installer leaves it.
  always_ff @(posedge i_clk) begin
    inst_ok_r <= inst_ok;
    inst_victim_any_r <= inst_victim_any;
    inst_victim_r <= inst_victim;
    inst_victim_dirty_r <= inst_victim_dirty;
  end
  logic inst_capture_done;

  assign inst_drained = !ex_valid_r && !wr_pending_r && inst_ok_r;
  assign wb_alloc = (inst_state_r == I_CAPTURE) && inst_evict_r;
  assign inst_capture_done = (inst_state_r == I_CAPTURE);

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
          inst_state_r <= I_CHECK;
        end
        I_CHECK: begin
          inst_state_r <= inst_ok_r ? I_DRAIN : I_IDLE;
        end
        I_DRAIN: begin
          if (!inst_victim_any_r) begin
            inst_state_r <= I_IDLE;
          end else if (inst_drained) begin
            inst_state_r <= I_READ;
          end
        end
        I_READ: begin
          if (inst_evict_only_r || inst_read_gnt) begin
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
      inst_set_r <= install_any ? mshr_page[install_pick][SET_W-1:0] : flush_set_r;
    end
    if (inst_state_r == I_DRAIN && inst_drained) begin
      inst_way_r   <= inst_victim_r;
      inst_evict_r <= inst_victim_dirty_r;
    end
    if (inst_state_r == I_READ) begin
      inst_victim_page_r <= {tag_r[inst_set_r][inst_way_r], inst_set_r};
      inst_victim_addr_r <= line_addr_t'(ctr_block_addr(
          i_cfg.meta_base, {tag_r[inst_set_r][inst_way_r], inst_set_r}
      ) >> LINE_OFS_W);
    end
    if (inst_state_r == I_CAPTURE) begin
      inst_data_r <= fill_data;
    end
  end

  // Flush: write back every dirty block, then wait for the buffer to empty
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

  // Invalidate: drop blocks of a page range, one set per cycle, no write-back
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

  // Find the ways of a set that fall in the range, and drop them in the next cycle
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      inv_hit_r[w] <= in_range({tag_r[inv_set][w], inv_set}, inv_first, inv_end);
    end
  end

  // Tag state updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dirty_r <= '0;
      pin_r   <= '0;
    end else begin
      if (ex_go && ex_inc) begin
        dirty_r[ex_set_r][ex_way_r] <= 1'b1;
      end
      if (inst_capture_done && inst_evict_r) begin
        dirty_r[inst_set_r][inst_way_r] <= 1'b0;
      end
      if (inst_state_r == I_WRITE) begin
        valid_r[inst_set_r][inst_way_r] <= 1'b1;
        dirty_r[inst_set_r][inst_way_r] <= 1'b0;
        pin_r[inst_set_r][inst_way_r]   <= 1'b1;
      end
      if (rp_release && !rp_err_r) begin
        pin_r[rp_req_r.page[SET_W-1:0]][rp_way_r] <= 1'b0;
      end
      if (inv_hit_valid) begin
        for (int w = 0; w < WAYS; w++) begin
          if (inv_hit_r[w]) begin
            valid_r[inv_hit_set][w] <= 1'b0;
            dirty_r[inv_hit_set][w] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (inst_state_r == I_WRITE) begin
      tag_r[inst_set_r][inst_way_r] <= mshr_page[inst_mshr_r][PAGE_IDX_W-1:SET_W];
    end
  end

  // Waiter lists, popped as a waiter moves to the replay register
  ume_meta_waitlist #(
      .LISTS  (MSHRS),
      .ENTRIES(WAITERS),
      .WIDTH  ($bits(ctr_req_t))
  ) u_wait (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free_any (wait_free_any),
      .i_push     (lk_do_merge || lk_do_miss),
      .i_push_list(lk_do_merge ? lk_mshr_idx : mshr_free_idx),
      .i_push_data(lk_req),
      .i_link_sel (lk_mshr_vec),
      .i_peek_list(rp_pick),
      .o_peek_data(rp_head),
      .i_pop      (rp_load),
      .i_pop_list (rp_pick),
      .o_count    (mshr_count)
  );

  // Statistics and metadata changes
  logic stat_hit_r;
  logic stat_miss_r;
  logic stat_overflow_r;
  logic changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_hit_r <= 1'b0;
      stat_miss_r <= 1'b0;
      stat_overflow_r <= 1'b0;
      changed_r <= 1'b0;
    end else begin
      stat_hit_r <= lk_do_hit;
      stat_miss_r <= lk_do_merge || lk_do_miss;
      stat_overflow_r <= ex_go && ex_overflow;
      changed_r <= ex_go && ex_inc;
    end
  end

  assign o_stat_hit = stat_hit_r;
  assign o_stat_miss = stat_miss_r;
  assign o_stat_overflow = stat_overflow_r;
  assign o_changed = changed_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ))
  else $error("ctr_cache: response changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_valid && !i_dn_ready |=> o_dn_valid && $stable(
      o_dn
  ))
  else $error("ctr_cache: downstream request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk
  ))
  else $error("ctr_cache: walk request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reenc_valid && !i_reenc_ready |=> o_reenc_valid && $stable(
      o_reenc
  ))
  else $error("ctr_cache: re-encryption request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_valid |-> $onehot0(
      lk_hit_vec
  ) && $onehot0(
      lk_mshr_vec
  ))
  else $error("ctr_cache: page cached or tracked twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en && ram_we |-> !(rp_go && !rp_err_r) && !lk_do_hit)
  else $error("ctr_cache: data RAM read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) inst_state_r == I_WRITE |-> !touch_valid_r)
  else $error("ctr_cache: answer and install touch the replacement state together");

endmodule
