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

    // Write-backs still owed
    output logic o_owed,

    // Edge pages of initialization
    input  logic      i_edge_valid,
    output logic      o_edge_ready,
    input  ctr_edge_t i_edge,
    output logic      o_edge_done,
    output logic      o_edge_fail,

    // Statistics and errors
    output logic     o_stat_hit,
    output logic     o_stat_miss,
    output logic     o_stat_ovf_limit,
    output logic     o_stat_ovf_full,
    output logic     o_stat_rebase,
    output logic     o_stat_uneven,
    output logic     o_changed,
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned TAGB_W = CTR_IDX_W - SET_W;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned COUNT_W = $clog2(WAITERS + 1);
  localparam int unsigned RECS = BUSY_PAGES + 1;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W+WAY_W-1:0] ram_addr_t;

  // A tracker request, or the rewrite of an edge page, which carries its key ID
  // in the request and its major in the edge register
  typedef struct packed {
    logic edge_page;
    ctr_req_t req;
  } op_t;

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

  // Only the metadata base and the window size are used here
  logic unused_cfg;

  assign unused_cfg = ^{i_cfg.win_base, i_cfg.arb_data_weight, i_cfg.arb_meta_weight,
                        i_cfg.arb_meta_credits};

  // Tag array in flops
  logic [SETS-1:0][WAYS-1:0][TAGB_W-1:0] tag_r;
  logic [SETS-1:0][WAYS-1:0] valid_r;
  logic [SETS-1:0][WAYS-1:0] dirty_r;
  logic [SETS-1:0][WAYS-1:0] pin_r;

  // MSHR view
  logic [MSHRS-1:0] mshr_valid;
  ctr_idx_t [MSHRS-1:0] mshr_line;
  logic [MSHRS-1:0][WAY_W-1:0] mshr_way;
  logic [MSHRS-1:0] mshr_replay;
  logic [MSHRS-1:0] mshr_error;
  logic [MSHRS-1:0] mshr_retry;
  logic [MSHRS-1:0][COUNT_W-1:0] mshr_count;
  logic mshr_free_any;
  logic [MSHR_W-1:0] mshr_free_idx;

  // Shared pipeline state, declared ahead of use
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
  set_t inst_set;
  way_t inst_way;
  logic inst_evict;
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

  // Edge page register, one request at a time
  typedef enum logic [1:0] {
    EDGE_IDLE,
    EDGE_QUEUE,
    EDGE_WAIT
  } edge_state_e;

  edge_state_e edge_state_r;
  ctr_edge_t edge_r;
  logic edge_done;
  logic edge_fail;

  // Lookup stage: tag compare and decision in one cycle
  logic lk_valid;
  logic lk_edge;
  op_t lk_op;
  ctr_idx_t lk_index;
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

  // Input queue of two, so the ready is a register. An edge page enters it in a
  // cycle in which the tracker port is held, so the lookup reads the queue head
  // straight from its register.
  logic inq_full;
  logic edge_push;
  op_t inq_op;

  assign edge_push = (edge_state_r == EDGE_QUEUE) && !inq_full && live;

  always_comb begin
    inq_op.edge_page = edge_push;
    inq_op.req = i_req;
    if (edge_push) begin
      inq_op.req.tag = '0;
      inq_op.req.op = CTR_OP_READ;
      inq_op.req.page = edge_r.page;
      inq_op.req.line = '0;
      inq_op.req.key_id = edge_r.key_id;
    end
  end

  ume_meta_queue #(
      .WIDTH($bits(op_t))
  ) u_inq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push ((i_req_valid && o_req_ready) || edge_push),
      .i_data (inq_op),
      .o_full (inq_full),
      .i_pop  (lk_go),
      .o_valid(lk_valid),
      .o_data (lk_op)
  );

  assign o_req_ready = !inq_full && live && (edge_state_r != EDGE_QUEUE);
  assign lk_edge = lk_op.edge_page;

  assign lk_index = ctr_index(lk_op.req.page);
  assign lk_set = lk_index[SET_W-1:0];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      lk_hit_vec[w] = valid_r[lk_set][w] && (tag_r[lk_set][w] == lk_index[CTR_IDX_W-1:SET_W]);
    end
    lk_hit = |lk_hit_vec;
    lk_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (lk_hit_vec[w]) lk_way = WAY_W'(w);
    end
    for (int m = 0; m < MSHRS; m++) begin
      lk_mshr_vec[m] = mshr_valid[m] && (mshr_line[m] == lk_index);
    end
    lk_mshr_hit = |lk_mshr_vec;
    lk_mshr_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (lk_mshr_vec[m]) lk_mshr_idx = MSHR_W'(m);
    end
  end

  // A request behind an open MSHR joins its list, so its line answers in arrival order.
  // An edge page waits for a fill that failed without retries to drain, and then
  // fetches the line again with retries.
  always_comb begin
    lk_go = 1'b0;
    if (lk_valid && !inst_busy) begin
      if (lk_mshr_hit) begin
        lk_go = wait_free_any && !(lk_edge && mshr_error[lk_mshr_idx] && !mshr_retry[lk_mshr_idx]);
      end else if (lk_hit) begin
        lk_go = !rp_valid_r && !wr_pending && ex_free;
      end else begin
        lk_go = wait_free_any && mshr_free_any;
      end
    end
    lk_do_merge = lk_go && lk_mshr_hit;
    lk_do_hit   = lk_go && !lk_mshr_hit && lk_hit;
    lk_do_miss  = lk_go && !lk_mshr_hit && !lk_hit;
  end

  // Edge page requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_state_r <= EDGE_IDLE;
    end else begin
      case (edge_state_r)
        EDGE_IDLE: begin
          if (i_edge_valid && o_edge_ready) begin
            edge_state_r <= EDGE_QUEUE;
          end
        end
        EDGE_QUEUE: begin
          if (edge_push) begin
            edge_state_r <= EDGE_WAIT;
          end
        end
        EDGE_WAIT: begin
          if (edge_done) begin
            edge_state_r <= EDGE_IDLE;
          end
        end
        default: edge_state_r <= EDGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_edge_valid && o_edge_ready) begin
      edge_r <= i_edge;
    end
  end

  assign o_edge_ready = live && (edge_state_r == EDGE_IDLE);
  assign o_edge_done = edge_done;
  assign o_edge_fail = edge_fail;

  // Replay register: waiters of a filled or failed MSHR, oldest first
  op_t rp_op_r;
  logic rp_err_r;
  logic [MSHR_W-1:0] rp_mshr_r;
  way_t rp_way_r;
  set_t rp_set;
  logic rp_load;
  logic [MSHR_W-1:0] rp_pick;
  logic rp_pick_any;
  logic [MSHR_W-1:0] rp_ptr_r;
  op_t rp_head;

  // Start after the MSHR replayed last. Both pages of a line wait on one MSHR, and
  // a fixed order let newer fills in lower MSHRs hold back an older line's second
  // waiter, and its pin, for as long as misses kept coming.
  always_comb begin
    rp_pick_any = 1'b0;
    rp_pick = '0;
    for (int k = MSHRS - 1; k >= 0; k--) begin
      logic [MSHR_W-1:0] m;
      m = rp_ptr_r + MSHR_W'(k);
      if (mshr_replay[m] && mshr_count[m] != '0) begin
        rp_pick_any = 1'b1;
        rp_pick = m;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rp_ptr_r <= '0;
    end else if (rp_load) begin
      rp_ptr_r <= rp_pick + 1'b1;
    end
  end

  assign rp_load = !rp_valid_r && rp_pick_any && !inst_busy;
  assign rp_go   = rp_valid_r && !inst_busy && ex_free && (rp_err_r || !wr_pending);
  assign rp_set  = rp_op_r.req.page[SET_W:1];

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
      rp_op_r <= rp_head;
      rp_err_r <= mshr_error[rp_pick];
      rp_mshr_r <= rp_pick;
      rp_way_r <= mshr_way[rp_pick];
    end
  end

  // Release an MSHR when its last waiter leaves, unless one joins in the same cycle
  logic rp_release;

  assign rp_release = rp_go && (mshr_count[rp_mshr_r] == '0)
                      && !(lk_do_merge && lk_mshr_idx == rp_mshr_r);

  // Data RAM, one line per set and way
  logic ram_en;
  logic ram_we;
  ram_addr_t ram_addr;
  line_t ram_wdata;
  line_t ram_rdata;
  ram_addr_t wr_addr;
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
      ram_en   = inst_evict;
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

  // Execute: read stage, then key check, busy check, step and answer
  op_t ex_op;
  page_idx_t ex_page;
  logic [TRK_TAG_W-1:0] ex_tag;
  logic ex_err;
  set_t ex_set;
  way_t ex_way;
  logic ex_inc;
  logic ex_overflow;
  logic ex_rec_hit;
  logic ex_turn;
  logic [RECS-1:0] rec_busy;
  page_idx_t [RECS-1:0] rec_busy_page;

  ume_meta_exec #(
      .COUNTER(1'b1),
      .SETS   (SETS),
      .WAYS   (WAYS)
  ) u_exec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rp_req        (rp_op_r),
      .i_rp_go         (rp_go),
      .i_rp_err        (rp_err_r),
      .i_rp_set        (rp_set),
      .i_rp_way        (rp_way_r),
      .i_lk_hit        (lk_do_hit),
      .i_lk_req        (lk_op),
      .i_lk_set        (lk_set),
      .i_lk_way        (lk_way),
      .i_ram_rdata     (ram_rdata),
      .i_installed     (inst_write),
      .o_wr_pending    (wr_pending),
      .o_wr_addr       (wr_addr),
      .o_wr_data       (wr_data),
      .i_rec_hit       (ex_rec_hit),
      .i_rec_turn      (ex_turn),
      .o_free          (ex_free),
      .o_valid         (ex_valid),
      .o_go            (ex_go),
      .o_inc           (ex_inc),
      .o_overflow      (ex_overflow),
      .o_err           (ex_err),
      .o_req           (ex_op),
      .o_set           (ex_set),
      .o_way           (ex_way),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp           (o_rsp),
      .o_reenc_valid   (o_reenc_valid),
      .i_reenc_ready   (i_reenc_ready),
      .o_reenc         (o_reenc),
      .o_hwm_valid     (o_hwm_valid),
      .o_hwm_major     (o_hwm_major),
      .i_edge_major    (edge_r.major),
      .o_edge_done     (edge_done),
      .o_edge_fail     (edge_fail),
      .o_stat_ovf_limit(o_stat_ovf_limit),
      .o_stat_ovf_full (o_stat_ovf_full),
      .o_stat_rebase   (o_stat_rebase),
      .o_stat_uneven   (o_stat_uneven)
  );

  assign ex_page = ex_op.req.page;
  assign ex_tag  = ex_op.req.tag;

  logic unused_ex_op;
  assign unused_ex_op = ^{ex_op.req.op, ex_op.req.line, ex_op.req.key_id};

  // A counter line lies inside a region when each of its pages in the window does
  function automatic logic line_inside(input ctr_idx_t index, input page_idx_t first,
                                       input logic [WIN_PAGES_W-1:0] last,
                                       input logic [WIN_PAGES_W-1:0] win_pages);
    logic [WIN_PAGES_W-1:0] even;
    logic [WIN_PAGES_W-1:0] odd;
    even = {1'b0, index, 1'b0};
    odd  = {1'b0, index, 1'b1};
    return (even >= WIN_PAGES_W'(first)) && (even < last) && ((odd < last) || (odd >= win_pages));
  endfunction

  // Busy records: a request to a busy page, or one that is not the oldest owed retry,
  // is answered busy and queued, and the queue head is served once re-encryption is done.
  // A failed fill answers busy too while a record is open, so that no owed retry is lost.
  // An overflow never waits for a record, because owed retries behind it would never
  // arrive. When the page records run out it takes the spill record, which then holds
  // every page without a record of its own until its queue drains. Records are kept
  // per page, so the other page of a line is served while one is re-encrypted, and an
  // edge rewrite passes them by.
  ume_ctr_busy #(
      .PAGES(BUSY_PAGES)
  ) u_busy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_page       (ex_page),
      .i_tag        (ex_tag),
      .o_hit        (ex_rec_hit),
      .o_turn       (ex_turn),
      .i_go         (ex_go && !ex_op.edge_page),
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
  logic inst_read_gnt;
  line_t fill_data;
  logic fetch_valid;
  logic fetch_ready;
  dn_req_t fetch;
  logic verify_valid;
  logic verify_ready;
  walk_req_t verify;
  logic [WB_ENTRIES-1:0] wb_entry_valid;
  ctr_idx_t [WB_ENTRIES-1:0] wb_entry_index;
  logic fill_fatal;
  line_addr_t fill_fatal_line;

  ume_ctr_fill #(
      .MSHRS     (MSHRS),
      .WAYS      (WAYS),
      .WB_ENTRIES(WB_ENTRIES)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta_base     (i_cfg.meta_base),
      .i_alloc         (lk_do_miss),
      .i_alloc_line    (lk_index),
      .i_alloc_retry   (lk_edge),
      .o_free_any      (mshr_free_any),
      .o_free_idx      (mshr_free_idx),
      .i_merge_retry   (lk_do_merge && lk_edge),
      .i_merge_idx     (lk_mshr_idx),
      .o_valid         (mshr_valid),
      .o_line          (mshr_line),
      .o_way           (mshr_way),
      .o_replay        (mshr_replay),
      .o_error         (mshr_error),
      .o_retry         (mshr_retry),
      .o_install_any   (install_any),
      .o_install_pick  (install_pick),
      .i_install_skip  (inst_skip),
      .i_inst_read     (inst_read && !inst_evict_only),
      .i_inst_mshr     (inst_mshr),
      .o_inst_read_gnt (inst_read_gnt),
      .o_fill_data     (fill_data),
      .i_installed     (inst_write),
      .i_installed_way (inst_way),
      .i_release       (rp_release),
      .i_release_idx   (rp_mshr_r),
      .i_wb_valid      (wb_entry_valid),
      .i_wb_line       (wb_entry_index),
      .o_fetch_valid   (fetch_valid),
      .i_fetch_ready   (fetch_ready),
      .o_fetch         (fetch),
      .i_dn_rsp_valid  (i_dn_rsp_valid),
      .i_dn_rsp        (i_dn_rsp),
      .o_verify_valid  (verify_valid),
      .i_verify_ready  (verify_ready),
      .o_verify        (verify),
      .i_walk_rsp_valid(i_walk_rsp_valid),
      .i_walk_rsp      (i_walk_rsp),
      .o_fatal         (fill_fatal),
      .o_fatal_line    (fill_fatal_line)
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
  logic wb_err_valid;
  err_evt_t wb_err;
  ctr_idx_t inst_victim_index;
  line_addr_t inst_victim_addr;

  ume_meta_wbuf #(
      .ENTRIES    (WB_ENTRIES),
      .UPDATE_WALK(1'b1)
  ) u_wbuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (wb_alloc),
      .o_alloc_ready     (wb_alloc_ready),
      .i_alloc_line_addr (inst_victim_addr),
      .i_alloc_index     (inst_victim_index),
      .i_alloc_data      (ram_rdata),
      .i_alloc_word_valid('1),
      .o_entry_valid     (wb_entry_valid),
      .o_entry_line_addr (unused_wb_line_addr),
      .o_entry_index     (wb_entry_index),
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
      .o_err_valid       (wb_err_valid),
      .o_err             (wb_err)
  );

  // Report owed write-backs and update walks
  assign o_owed = !wb_empty;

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
  logic unused_inst_present;

  ume_meta_install #(
      .COUNTER(1'b1),
      .SETS   (SETS),
      .WAYS   (WAYS),
      .MSHRS  (MSHRS),
      .RECS   (RECS)
  ) u_install (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_live          (live),
      .i_meta_base     (i_cfg.meta_base),
      .i_tag           (tag_r),
      .i_valid         (valid_r),
      .i_dirty         (dirty_r),
      .i_word_valid    ('0),
      .i_pin           (pin_r),
      .i_rec_busy      (rec_busy),
      .i_rec_busy_page (rec_busy_page),
      .i_install_any   (install_any),
      .i_install_pick  (install_pick),
      .i_mshr_item     (mshr_line),
      .i_mshr_fetched  ('1),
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
      .i_flush_valid   (i_flush_valid),
      .o_flush_ready   (o_flush_ready),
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
      .o_present       (unused_inst_present),
      .o_evict_only    (inst_evict_only),
      .o_mshr          (inst_mshr),
      .o_data          (inst_data),
      .o_victim_item   (inst_victim_index),
      .o_victim_addr   (inst_victim_addr),
      .o_wb_alloc      (wb_alloc)
  );

  // Invalidate: drop the lines inside a page range, one set per cycle, no write-back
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
      .i_stall         (inst_active),
      .i_wb_empty      (wb_empty),
      .o_step          (inv_step),
      .o_set           (inv_set),
      .o_first         (inv_first),
      .o_end           (inv_end),
      .o_hit_valid     (inv_hit_valid),
      .o_hit_set       (inv_hit_set)
  );

  // Find the valid ways of a set that lie inside the region, and drop them in the
  // next cycle. A line that holds an edge page stays.
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      inv_hit_r[w] <= valid_r[inv_set][w]
          && line_inside({tag_r[inv_set][w], inv_set}, inv_first, inv_end, i_cfg.win_pages);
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
        dirty_r[ex_set][ex_way] <= 1'b1;
      end
      if (inst_capture && inst_evict) begin
        dirty_r[inst_set][inst_way] <= 1'b0;
      end
      if (inst_write) begin
        valid_r[inst_set][inst_way] <= 1'b1;
        dirty_r[inst_set][inst_way] <= 1'b0;
        pin_r[inst_set][inst_way]   <= 1'b1;
      end
      if (rp_release && !rp_err_r) begin
        pin_r[rp_set][rp_way_r] <= 1'b0;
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
    if (inst_write) begin
      tag_r[inst_set][inst_way] <= mshr_line[inst_mshr][CTR_IDX_W-1:SET_W];
    end
  end

  // Waiter lists, popped as a waiter moves to the replay register
  ume_meta_waitlist #(
      .LISTS  (MSHRS),
      .ENTRIES(WAITERS),
      .WIDTH  ($bits(op_t))
  ) u_wait (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_free_any (wait_free_any),
      .i_push     (lk_do_merge || lk_do_miss),
      .i_push_list(lk_do_merge ? lk_mshr_idx : mshr_free_idx),
      .i_push_data(lk_op),
      .i_link_sel (lk_mshr_vec),
      .i_peek_list(rp_pick),
      .o_peek_data(rp_head),
      .i_pop      (rp_load),
      .i_pop_list (rp_pick),
      .o_count    (mshr_count)
  );

  // Statistics of tracker lookups and metadata changes
  logic stat_hit_r;
  logic stat_miss_r;
  logic changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_hit_r <= 1'b0;
      stat_miss_r <= 1'b0;
      changed_r <= 1'b0;
    end else begin
      stat_hit_r <= lk_do_hit && !lk_edge;
      stat_miss_r <= (lk_do_merge || lk_do_miss) && !lk_edge;
      changed_r <= ex_go && ex_inc;
    end
  end

  assign o_stat_hit = stat_hit_r;
  assign o_stat_miss = stat_miss_r;
  assign o_changed = changed_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_valid && !i_dn_ready |=> o_dn_valid && $stable(
      o_dn
  ))
  else $error("ctr_cache: downstream request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk
  ))
  else $error("ctr_cache: walk request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_valid |-> $onehot0(
      lk_hit_vec
  ) && $onehot0(
      lk_mshr_vec
  ))
  else $error("ctr_cache: counter line cached or tracked twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en && ram_we |-> !(rp_go && !rp_err_r) && !lk_do_hit)
  else $error("ctr_cache: data RAM read and write in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) MSHRS == 2 ** MSHR_W)
  else $error("ctr_cache: the replay pick needs a power-of-two MSHR count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_done |-> edge_state_r == EDGE_WAIT)
  else $error("ctr_cache: edge answer with no edge request open");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_fatal && wb_err_valid |=> fill_err_pending_r)
  else $error("ctr_cache: fill error lost beside a write-back error");

endmodule
