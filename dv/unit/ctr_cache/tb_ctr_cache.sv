// Counter cache testbench

module tb_ctr_env #(
    parameter string NAME = "ctr",
    parameter int unsigned SETS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned MSHRS = 4,
    parameter int unsigned WAITERS = 8,
    parameter int unsigned WB_ENTRIES = 2,
    parameter int unsigned BUSY_PAGES = 2,
    parameter int unsigned NUM_LINES = 8,
    parameter int unsigned LINE_SPAN = 32,
    parameter int unsigned NUM_REQS = 2000,
    parameter int unsigned BASE_LOW = 0,
    parameter int unsigned BASE_HIGH = 100,
    parameter int unsigned WRITTEN_PCT = 50,
    parameter int unsigned EXT_MAX = 8,
    parameter int unsigned SWEEP_PCT = 0,
    parameter int unsigned INC_PCT = 50,
    parameter int unsigned KEY_ERR_PCT = 5,
    parameter int unsigned STALL_PCT = 30,
    parameter int unsigned DRAM_LAT = 20,
    parameter int unsigned WALK_LAT = 30,
    parameter int unsigned REENC_LAT = 40,
    parameter int unsigned RD_ERR_PCT = 0,
    parameter int unsigned WR_ERR_PCT = 0,
    parameter int unsigned TAMPER_LINES = 0,
    parameter bit FATAL_LINE = 1'b0,
    parameter bit INVALIDATE = 1'b0,
    parameter bit RESET_MID = 1'b0,
    parameter int unsigned MIN_RACES = 0,
    parameter bit ONE_SET = 1'b0,
    parameter bit STREAM = 1'b0,
    parameter bit PAGES = 1'b0,
    parameter bit FORMAT = 1'b0,
    parameter bit EDGE = 1'b0,
    parameter int unsigned SPLIT = 0,
    parameter bit SWEEP_FILL = 1'b0,
    parameter bit OPEN_CLEAR = 1'b0,
    parameter bit POWERUP = 1'b0
);
  import ume_pkg::*;

  localparam int unsigned TAGS = 2 ** TRK_TAG_W;
  localparam logic [PAGE_ADDR_W-1:0] META_BASE = 28'h004_0000;
  localparam int unsigned MINOR_MAX = 127;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  cfg_t cfg;
  logic req_valid, req_ready, rsp_valid, rsp_ready;
  ctr_req_t req;
  ctr_rsp_t rsp;
  logic walk_valid, walk_ready, walk_rsp_valid, walk_rsp_ready;
  walk_req_t walk;
  walk_rsp_t walk_rsp;
  logic dn_valid, dn_ready, dn_rsp_valid;
  dn_req_t dn;
  dn_rsp_t dn_rsp;
  logic reenc_valid, reenc_ready, reenc_done;
  reenc_req_t reenc;
  page_idx_t reenc_done_page;
  logic hwm_valid;
  major_t hwm_major;
  logic flush_valid, flush_ready, flush_done;
  logic inv_valid, inv_ready, inv_done;
  logic edge_valid, edge_ready, edge_done, edge_fail;
  ctr_edge_t edge_req;
  logic changed;
  page_idx_t inv_first;
  logic [WIN_PAGES_W-1:0] inv_pages;
  logic stat_hit, stat_miss, err_valid;
  logic stat_ovf_limit, stat_ovf_full, stat_rebase, stat_uneven;
  err_evt_t err;

  ume_ctr_cache #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .MSHRS     (MSHRS),
      .WAITERS   (WAITERS),
      .WB_ENTRIES(WB_ENTRIES),
      .BUSY_PAGES(BUSY_PAGES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req            (req),
      .o_rsp_valid      (rsp_valid),
      .i_rsp_ready      (rsp_ready),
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
      .i_flush_valid    (flush_valid),
      .o_flush_ready    (flush_ready),
      .o_flush_done     (flush_done),
      .i_inv_valid      (inv_valid),
      .o_inv_ready      (inv_ready),
      .i_inv_first_page (inv_first),
      .i_inv_pages      (inv_pages),
      .o_inv_done       (inv_done),
      .i_edge_valid     (edge_valid),
      .o_edge_ready     (edge_ready),
      .i_edge           (edge_req),
      .o_edge_done      (edge_done),
      .o_edge_fail      (edge_fail),
      .o_stat_hit       (stat_hit),
      .o_stat_miss      (stat_miss),
      .o_stat_ovf_limit (stat_ovf_limit),
      .o_stat_ovf_full  (stat_ovf_full),
      .o_stat_rebase    (stat_rebase),
      .o_stat_uneven    (stat_uneven),
      .o_changed        (changed),
      .o_err_valid      (err_valid),
      .o_err            (err)
  );

  function automatic bit chance(input int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("%s: %s", NAME, what);
  endtask

  // Counter line model, written from the specification's counter line and
  // counter update rules
  typedef struct {
    int minor;
    bit limit;
    bit full;
    bit rebase;
    bit uneven;
  } step_t;

  function automatic int m_entry(input ctr_line_t c, input bit p, input int i);
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      if (c.ext[j].high != 0 && c.ext[j].page == p && c.ext[j].line == i) return j;
    end
    return -1;
  endfunction

  function automatic int m_delta(input ctr_line_t c, input bit p, input int i);
    int j;
    j = m_entry(c, p, i);
    return (j < 0 ? 0 : 2 * int'(c.ext[j].high)) + int'(c.entry[p].written[i]);
  endfunction

  function automatic int m_minor(input ctr_line_t c, input bit p, input int i);
    return int'(c.entry[p].base) + m_delta(c, p, i);
  endfunction

  function automatic int m_used(input ctr_line_t c);
    int n;
    n = 0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].high != 0) n++;
    return n;
  endfunction

  function automatic bit m_uneven(input ctr_line_t c, input bit p);
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].high != 0 && c.ext[j].page == p) return 1'b1;
    return 1'b0;
  endfunction

  // One write to line i of page p: overflow, step, then rebase
  function automatic ctr_line_t m_step(input ctr_line_t c, input bit p, input int i,
                                       output step_t r);
    ctr_line_t n;
    int delta;
    int j;
    bit was_uneven;
    bit all_one;
    n = c;
    r.minor = m_minor(c, p, i);
    delta = m_delta(c, p, i);
    r.limit = (r.minor == MINOR_MAX);
    r.full = !r.limit && (delta % 2 == 1) && (m_entry(c, p, i) < 0) && (m_used(c) == CTR_EXT_ENTRIES);
    r.rebase = 1'b0;
    r.uneven = 1'b0;
    if (r.limit || r.full) begin
      n.entry[p].major = c.entry[p].major + 1'b1;
      n.entry[p].base = '0;
      n.entry[p].written = '0;
      for (int k = 0; k < CTR_EXT_ENTRIES; k++) begin
        if (n.ext[k].high != 0 && n.ext[k].page == p) n.ext[k] = '0;
      end
      return n;
    end
    was_uneven = m_uneven(c, p);
    if (!n.entry[p].written[i]) begin
      n.entry[p].written[i] = 1'b1;
    end else begin
      n.entry[p].written[i] = 1'b0;
      j = m_entry(n, p, i);
      if (j < 0) begin
        for (int k = CTR_EXT_ENTRIES - 1; k >= 0; k--) if (n.ext[k].high == 0) j = k;
        n.ext[j].page = p;
        n.ext[j].line = LINE_IN_PAGE_W'(i);
      end
      n.ext[j].high = n.ext[j].high + 1'b1;
    end
    all_one = 1'b1;
    for (int k = 0; k < LINES_PER_PAGE; k++) if (m_delta(n, p, k) < 1) all_one = 1'b0;
    if (all_one) begin
      ctr_line_t s;
      r.rebase = 1'b1;
      s = n;
      s.entry[p].base = n.entry[p].base + 1'b1;
      for (int k = 0; k < LINES_PER_PAGE; k++) begin
        if (n.entry[p].written[k]) begin
          s.entry[p].written[k] = 1'b0;
        end else begin
          j = m_entry(n, p, k);
          s.entry[p].written[k] = 1'b1;
          s.ext[j].high = n.ext[j].high - 1'b1;
          if (s.ext[j].high == 0) s.ext[j] = '0;
        end
      end
      n = s;
    end
    r.uneven = !was_uneven && m_uneven(n, p);
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      for (int q = 0; q < 2; q++) begin
        if ((q != p || k != i) && m_minor(n, q, k) != m_minor(c, q, k)) begin
          errors++;
          $error("%s: model step moved the minor of page %0d line %0d", NAME, q, k);
        end
      end
    end
    return n;
  endfunction

  // Rewrite of an edge page by initialization
  function automatic ctr_line_t m_edge(input ctr_line_t c, input bit p, input key_id_t key,
                                       input major_t major);
    ctr_line_t n;
    n = c;
    n.entry[p].major = major;
    n.entry[p].key_id = key;
    n.entry[p].base = '0;
    n.entry[p].written = '0;
    for (int k = 0; k < CTR_EXT_ENTRIES; k++) begin
      if (n.ext[k].high != 0 && n.ext[k].page == p) n.ext[k] = '0;
    end
    return n;
  endfunction

  // A random line in a state that writes can reach: every used entry names a line
  // at delta two or more, and each page has a line at delta zero
  function automatic ctr_line_t random_line(input bit outside, input int base_low,
                                            input int base_high, input int written_pct,
                                            input int ext_max);
    ctr_line_t c;
    int zero_line[2];
    int want;
    c = '0;
    for (int p = 0; p < 2; p++) begin
      if (p == 1 && outside) continue;
      c.entry[p].major = {23'd0, $urandom};
      c.entry[p].key_id = KEY_ID_W'($urandom);
      c.entry[p].base = MINOR_W'($urandom_range(base_low, base_high));
      zero_line[p] = $urandom_range(LINES_PER_PAGE - 1);
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        c.entry[p].written[i] = (i != zero_line[p]) && (c.entry[p].base < MINOR_MAX)
            && chance(written_pct);
      end
    end
    want = $urandom_range(ext_max);
    for (int k = 0; k < want * 4 && m_used(c) < want; k++) begin
      int j, p, i, room;
      j = $urandom_range(CTR_EXT_ENTRIES - 1);
      p = outside ? 0 : $urandom_range(1);
      i = $urandom_range(LINES_PER_PAGE - 1);
      room = (MINOR_MAX - int'(c.entry[p].base) - int'(c.entry[p].written[i])) / 2;
      if (c.ext[j].high != 0 || i == zero_line[p] || m_entry(c, p, i) >= 0 || room < 1) continue;
      c.ext[j].page = p[0];
      c.ext[j].line = LINE_IN_PAGE_W'(i);
      c.ext[j].high = ctr_high_t'($urandom_range(1, (room > 63) ? 63 : room));
    end
    return c;
  endfunction

  // Reference state: the counter line every line index must hold
  ctr_idx_t lines[NUM_LINES];
  ctr_line_t model[ctr_idx_t];
  logic [WIN_PAGES_W-1:0] win_pages;
  int ovf_count[page_idx_t];
  int done_count[page_idx_t];
  longint done_time[page_idx_t];
  // A failed fill answers every request that joined it, up to the next fetch of the line
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  longint err_until[ctr_idx_t];
  logic [TRK_TAG_W-1:0] owed[page_idx_t][$];
  bit tampered[ctr_idx_t];
  bit lost[ctr_idx_t];
  reenc_req_t reenc_expect[$];
  reenc_req_t reenc_seen[$];

  // DRAM and tree as the walker sees them
  ctr_line_t tree[ctr_idx_t];
  int wr_inflight[line_addr_t];
  int upd_inflight[ctr_idx_t];
  int wr_fail_run[line_addr_t];
  int fills_unverified[ctr_idx_t];
  int write_backs[ctr_idx_t];
  int fetches[ctr_idx_t];
  int fatal_expected = 0;
  int fatal_seen = 0;
  line_addr_t fatal_line;

  function automatic line_addr_t ctr_line(input ctr_idx_t index);
    logic [ADDR_W-1:0] addr;
    addr = ctr_line_addr(META_BASE, index);
    return addr[ADDR_W-1:LINE_OFS_W];
  endfunction

  function automatic page_idx_t page_of(input ctr_idx_t index, input bit p);
    return {index, p};
  endfunction

  function automatic bit in_window(input page_idx_t page);
    return WIN_PAGES_W'(page) < win_pages;
  endfunction

  // Give a line one consistent image in the model, the tree and DRAM
  task automatic load_line(input ctr_idx_t index, input ctr_line_t c);
    model[index] = c;
    tree[index] = c;
    u_dram.dram[ctr_line(index)] = line_t'(c);
    err_until[index] = -1;
    lost[index] = 1'b0;
    if (!tampered.exists(index)) tampered[index] = 1'b0;
    if (!upd_inflight.exists(index)) upd_inflight[index] = 0;
    if (!wr_inflight.exists(ctr_line(index))) wr_inflight[ctr_line(index)] = 0;
    if (!wr_fail_run.exists(ctr_line(index))) wr_fail_run[ctr_line(index)] = 0;
    for (int p = 0; p < 2; p++) begin
      page_idx_t page;
      page = page_of(index, p[0]);
      if (!ovf_count.exists(page)) begin
        ovf_count[page] = 0;
        done_count[page] = 0;
        done_time[page] = -1;
        owed[page] = {};
        page_order[page] = {};
      end
    end
  endtask

  function automatic bit owes(input page_idx_t page, input logic [TRK_TAG_W-1:0] tag);
    for (int i = 0; i < owed[page].size(); i++) if (owed[page][i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit busy_now(input page_idx_t page);
    return ovf_count[page] > done_count[page];
  endfunction

  // Tracker model: tags, per-page arrival order and retries
  typedef struct {
    ctr_req_t req;
    longint accepted;
    longint seq;
    int round;
  } pending_t;

  pending_t by_tag[TAGS];
  bit tag_busy[TAGS];
  bit tag_retry[TAGS];
  logic [TRK_TAG_W-1:0] page_order[page_idx_t][$];
  int sweep[page_idx_t];
  longint seq_next = 0;
  int issued = 0;
  int answered = 0;
  int accepted = 0;
  int hits = 0;
  int misses = 0;
  int overflows = 0;
  int busy_answers = 0;
  int spill_answers = 0;
  int key_answers = 0;
  int error_answers = 0;
  bit traffic_on = 1'b0;
  int inc_pct = INC_PCT;
  int races = 0;

  // Statistics: expected from the model, seen on the pulses
  int want_limit = 0;
  int want_full = 0;
  int want_rebase = 0;
  int want_uneven = 0;
  int seen_limit = 0;
  int seen_full = 0;
  int seen_rebase = 0;
  int seen_uneven = 0;

  // Last answer of each tag, for directed checks
  ctr_rsp_t last_rsp[TAGS];

  // Pick the next request: the oldest retry that may go, else a new one. A retry that
  // was answered busy again waits until every other owed retry has had a turn.
  bit direct_pending = 1'b0;
  ctr_op_e direct_op;
  page_idx_t direct_page;
  int direct_line;
  int direct_tag;

  function automatic page_idx_t random_page();
    page_idx_t page;
    page = page_of(lines[$urandom_range(NUM_LINES-1)], $urandom_range(1));
    if (!in_window(page)) page[0] = 1'b0;
    return page;
  endfunction

  function automatic int random_line_of(input page_idx_t page, input ctr_op_e op);
    if (op == CTR_OP_INC && chance(SWEEP_PCT)) begin
      sweep[page] = (sweep[page] + 1) % LINES_PER_PAGE;
      return sweep[page];
    end
    return $urandom_range(LINES_PER_PAGE - 1);
  endfunction

  function automatic bit next_request(output ctr_req_t next);
    longint best_seq;
    int best_round;
    int best;
    if (direct_pending) begin
      for (int t = 0; t < TAGS; t++) begin
        if (!tag_busy[t]) begin
          next.tag = TRK_TAG_W'(t);
          next.op = direct_op;
          next.page = direct_page;
          next.line = (direct_line < 0) ? LINE_IN_PAGE_W'($urandom_range(LINES_PER_PAGE - 1)) :
              LINE_IN_PAGE_W'(direct_line);
          next.key_id = model[direct_page>>1].entry[direct_page[0]].key_id;
          tag_busy[t] = 1'b1;
          by_tag[t].seq = seq_next++;
          by_tag[t].round = 0;
          direct_tag = t;
          direct_pending = 1'b0;
          return 1'b1;
        end
      end
      return 1'b0;
    end
    best = -1;
    best_seq = 0;
    best_round = 0;
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy[t] && tag_retry[t] && !busy_now(
              by_tag[t].req.page
          ) && (best < 0 || by_tag[t].round < best_round ||
                (by_tag[t].round == best_round && by_tag[t].seq < best_seq))) begin
        best = t;
        best_seq = by_tag[t].seq;
        best_round = by_tag[t].round;
      end
    end
    if (best >= 0) begin
      next = by_tag[best].req;
      tag_retry[best] = 1'b0;
      return 1'b1;
    end
    if (!traffic_on || issued >= NUM_REQS) return 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (!tag_busy[t]) begin
        page_idx_t page;
        key_id_t key;
        page = random_page();
        key = model[page>>1].entry[page[0]].key_id;
        next.tag = TRK_TAG_W'(t);
        next.op = chance(inc_pct) ? CTR_OP_INC : CTR_OP_READ;
        next.page = page;
        next.line = LINE_IN_PAGE_W'(random_line_of(page, next.op));
        next.key_id = chance(KEY_ERR_PCT) ? key ^ KEY_ID_W'($urandom_range(1, 63)) : key;
        tag_busy[t] = 1'b1;
        by_tag[t].seq = seq_next++;
        by_tag[t].round = 0;
        issued++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    req_valid = 1'b0;
    req = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      if (!req_valid && !chance(STALL_PCT)) begin
        ctr_req_t next;
        if (next_request(next)) begin
          req = next;
          req_valid = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      by_tag[req.tag].req <= req;
      by_tag[req.tag].accepted <= $time;
      page_order[req.page].push_back(req.tag);
      accepted++;
      if (upd_inflight[req.page>>1] != 0 || wr_inflight[ctr_line(req.page>>1)] != 0) races++;
      #0.1 req_valid = 1'b0;
    end
  end

  // Response checker written from the counter cache rules
  always @(negedge clk) rsp_ready <= !chance(STALL_PCT);

  task automatic check_response(input ctr_rsp_t seen);
    pending_t entry;
    page_idx_t page;
    ctr_idx_t index;
    bit sel;
    int line;
    ctr_line_t ctr;
    bit was_busy;
    entry = by_tag[seen.tag];
    page  = entry.req.page;
    index = page >> 1;
    sel = page[0];
    line = entry.req.line;
    ctr = model[index];
    last_rsp[seen.tag] = seen;
    if (!tag_busy[seen.tag]) begin
      fail($sformatf("answer for idle tag %0d", seen.tag));
      return;
    end
    if (page_order[page].size() == 0 || page_order[page][0] != seen.tag) begin
      fail($sformatf("page %0h answered out of arrival order (tag %0d)", page, seen.tag));
      return;
    end
    void'(page_order[page].pop_front());
    answered++;
    was_busy = busy_now(page) || done_time[page] >= entry.accepted;

    if (seen.status == CTR_ST_BUSY) begin
      busy_answers++;
      // With fewer retry records than pages, the spill record may hold a page that owes nothing
      if (!was_busy && !(owed[page].size() != 0 && owed[page][0] != seen.tag)) begin
        spill_answers++;
        if (BUSY_PAGES >= 2 * NUM_LINES) begin
          fail($sformatf("tag %0d page %0h answered busy while not busy", seen.tag, page));
        end
      end
      if (!owes(page, seen.tag)) owed[page].push_back(seen.tag);
      tag_retry[seen.tag] = 1'b1;
      by_tag[seen.tag].round++;
      return;
    end

    // Served: the page must be free and this must be the oldest owed retry
    if (busy_now(page)) begin
      fail($sformatf("tag %0d page %0h served while under re-encryption", seen.tag, page));
    end
    if (owed[page].size() != 0) begin
      if (owed[page][0] != seen.tag) begin
        fail($sformatf(
             "tag %0d page %0h served ahead of owed retry %0d", seen.tag, page, owed[page][0]));
      end
      void'(owed[page].pop_front());
    end
    tag_busy[seen.tag] = 1'b0;

    if (seen.status == CTR_ST_ERROR) begin
      error_answers++;
      if (err_until[index] <= entry.accepted) begin
        fail($sformatf("tag %0d page %0h answered error without a failed fill", seen.tag, page));
      end
      return;
    end

    if (entry.req.key_id != ctr.entry[sel].key_id) begin
      key_answers++;
      if (seen.status != CTR_ST_KEY_MISMATCH) begin
        fail($sformatf(
             "tag %0d page %0h: key mismatch expected, status %0d", seen.tag, page, seen.status));
      end
      return;
    end
    if (seen.status != CTR_ST_OK) begin
      fail($sformatf("tag %0d page %0h: OK expected, status %0d", seen.tag, page, seen.status));
      return;
    end
    if (entry.req.op == CTR_OP_READ) begin
      int minor;
      minor = m_minor(ctr, sel, line);
      if (seen.major !== ctr.entry[sel].major || seen.major_old !== ctr.entry[sel].major
          || seen.minor_old !== MINOR_W'(minor) || seen.minor_new !== MINOR_W'(minor)
          || seen.overflow !== 1'b0) begin
        fail($sformatf(
             "tag %0d read page %0h line %0d: expected %0h/%0d seen %0h/%0d/%0d",
             seen.tag,
             page,
             line,
             ctr.entry[sel].major,
             minor,
             seen.major,
             seen.minor_old,
             seen.minor_new
             ));
      end
    end else begin
      step_t r;
      ctr_line_t next;
      increments++;
      next = m_step(ctr, sel, line, r);
      want_limit += r.limit;
      want_full += r.full;
      want_rebase += r.rebase;
      want_uneven += r.uneven;
      if (r.limit || r.full) begin
        reenc_req_t want;
        want.page = page;
        want.key_id = ctr.entry[sel].key_id;
        want.old_major = ctr.entry[sel].major;
        for (int i = 0; i < LINES_PER_PAGE; i++) want.old_minor[i] = MINOR_W'(m_minor(ctr, sel, i));
        want.new_major = ctr.entry[sel].major + 1'b1;
        reenc_expect.push_back(want);
        if (seen.major !== want.new_major || seen.major_old !== want.old_major
            || seen.minor_old !== MINOR_W'(r.minor) || seen.minor_new !== 7'd0
            || seen.overflow !== 1'b1) begin
          fail($sformatf("tag %0d overflow page %0h line %0d (%s): bad answer %0h/%0d/%0d/%0d",
                         seen.tag, page, line, r.limit ? "limit" : "full", seen.major,
                         seen.minor_old, seen.minor_new, seen.overflow));
        end
        ovf_count[page]++;
        overflows++;
      end else begin
        if (seen.major !== ctr.entry[sel].major || seen.major_old !== ctr.entry[sel].major
            || seen.minor_old !== MINOR_W'(r.minor) || seen.minor_new !== MINOR_W'(r.minor + 1)
            || seen.overflow !== 1'b0) begin
          fail($sformatf(
               "tag %0d increment page %0h line %0d: expected %0h/%0d seen %0h/%0d/%0d",
               seen.tag,
               page,
               line,
               ctr.entry[sel].major,
               r.minor,
               seen.major,
               seen.minor_old,
               seen.minor_new
               ));
        end
      end
      model[index] = next;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) check_response(rsp);
    if (rst_n && stat_hit) hits++;
    if (rst_n && stat_miss) misses++;
    if (rst_n && stat_ovf_limit) seen_limit++;
    if (rst_n && stat_ovf_full) seen_full++;
    if (rst_n && stat_rebase) seen_rebase++;
    if (rst_n && stat_uneven) seen_uneven++;
    if (rst_n && (stat_ovf_limit + stat_ovf_full + stat_rebase + stat_uneven > 1 &&
                  (stat_ovf_limit || stat_ovf_full)))
      fail("an overflow pulse together with another step pulse");
  end

  // DRAM with latency, read errors and write errors
  localparam logic NO_FAIL[2] = '{1'b0, 1'b0};
  localparam line_addr_t NO_LINE[2] = '{'0, '0};

  tb_meta_dram #(
      .STALL_PCT (STALL_PCT),
      .DRAM_LAT  (DRAM_LAT),
      .RD_ERR_PCT(RD_ERR_PCT),
      .WR_ERR_PCT(WR_ERR_PCT),
      .ERR_BEAT  (1)
  ) u_dram (
      .clk             (clk),
      .rst_n           (rst_n),
      .fail_read_valid (NO_FAIL),
      .fail_read_line  (NO_LINE),
      .fail_write_valid(FATAL_LINE),
      .fail_write_line (ctr_line(lines[0])),
      .dn_valid        (dn_valid),
      .dn_ready        (dn_ready),
      .dn              (dn),
      .dn_rsp_valid    (dn_rsp_valid),
      .dn_rsp          (dn_rsp)
  );

  function automatic ctr_idx_t line_index(input line_addr_t line_addr);
    return ctr_idx_t'((ADDR_W'({line_addr, 6'd0}) - ctr_line_addr(META_BASE, '0)) >> LINE_OFS_W);
  endfunction

  // Check each request as it is taken
  always @(posedge clk) begin
    if (rst_n && dn_valid && dn_ready) begin
      ctr_idx_t index;
      index = line_index(dn.line_addr);
      if (dn.cls == DN_META_WR) begin
        write_backs[index]++;
        wr_inflight[dn.line_addr]++;
        if (dn.strb !== '1) fail("write-back without full strobes");
      end else if (dn.cls == DN_META_RD) begin
        fetches[index]++;
        if (wr_inflight[dn.line_addr] != 0)
          fail($sformatf("line %0h fetched before its write-back was acknowledged", index));
        if (upd_inflight[index] != 0)
          fail($sformatf("line %0h fetched before its update walk answered", index));
        if (err_until[index] == NEVER) err_until[index] = $time;
      end else begin
        fail("data class on the counter cache port");
      end
    end
  end

  // Follow failed writes and fills as they are answered
  always @(u_dram.taken) begin
    line_addr_t line_addr;
    ctr_idx_t index;
    line_addr = u_dram.done_req.line_addr;
    index = line_index(line_addr);
    if (u_dram.done_req.cls == DN_META_WR) begin
      wr_inflight[line_addr]--;
      if (u_dram.done_bad) begin
        wr_fail_run[line_addr]++;
        if (wr_fail_run[line_addr] == DN_RETRIES + 1) begin
          fatal_expected++;
          fatal_line = line_addr;
          wr_fail_run[line_addr] = 0;
          lost[index] = 1'b1;
        end
      end else begin
        wr_fail_run[line_addr] = 0;
      end
    end else if (u_dram.done_bad) begin
      err_until[index] = NEVER;
    end
  end

  always @(u_dram.finished) begin
    if (u_dram.done_req.cls == DN_META_RD && !u_dram.done_bad)
      fills_unverified[line_index(u_dram.done_req.line_addr)]++;
  end

  // Walker model: a verify passes when the line matches the tree
  typedef struct {
    walk_req_t req;
    longint due;
  } walk_job_t;

  walk_job_t walk_jobs[$];

  // A verify walk of one line can be held until a set time
  int hold_verify = -1;
  longint hold_until = 0;

  function automatic bit walk_held(input walk_req_t req);
    return req.op == WALK_VERIFY && int'(req.index) == hold_verify && $time < hold_until;
  endfunction

  always @(negedge clk) walk_ready <= !chance(STALL_PCT);

  always @(posedge clk) begin
    if (rst_n && walk_valid && walk_ready) begin
      walk_job_t job;
      job.req = walk;
      job.due = $time + 2 * $urandom_range(1, WALK_LAT);
      if ($isunknown(walk.op) || $isunknown(walk.index) || $isunknown(walk.tag)) begin
        fail("walk request with unknown fields");
      end else if (walk.op == WALK_UPDATE) begin
        if (upd_inflight[walk.index] != 0)
          fail($sformatf("two update walks of line %0h", walk.index));
        upd_inflight[walk.index]++;
      end else if (walk.op == WALK_VERIFY) begin
        if (upd_inflight[walk.index] != 0)
          fail($sformatf("line %0h verified during its update walk", walk.index));

        // Require a fetched line behind every verify walk
        if (!fills_unverified.exists(walk.index) || fills_unverified[walk.index] == 0)
          fail($sformatf("line %0h verified with no fill waiting", walk.index));
        else fills_unverified[walk.index]--;
      end else begin
        fail($sformatf("walk request with op %0d", walk.op));
      end
      walk_jobs.push_back(job);
    end
  end

  initial begin
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    forever begin
      int pick;
      @(negedge clk);
      walk_rsp_valid = 1'b0;
      pick = -1;
      foreach (walk_jobs[i]) begin
        if (walk_jobs[i].due <= $time && !walk_held(walk_jobs[i].req)
            && (pick < 0 || $urandom_range(1)))
          pick = i;
      end
      if (pick < 0) continue;
      begin
        walk_job_t job;
        job = walk_jobs[pick];
        walk_jobs.delete(pick);
        walk_rsp.tag = job.req.tag;
        walk_rsp.op = job.req.op;
        walk_rsp.level = '0;
        walk_rsp.fail = 1'b0;
        if (job.req.op == WALK_UPDATE) begin
          tree[job.req.index] = job.req.block;
          upd_inflight[job.req.index]--;
        end else if (tampered[job.req.index] || lost[job.req.index]) begin
          walk_rsp.fail = 1'b1;
          walk_rsp.level = 3'd1;
          err_until[job.req.index] = NEVER;
        end else if (job.req.block !== tree[job.req.index]) begin
          walk_rsp.fail  = 1'b1;
          walk_rsp.level = 3'd1;
          fail($sformatf("line %0h fetched stale: the walker would report tampering",
                         job.req.index));
        end
        walk_rsp_valid = 1'b1;
      end
    end
  end

  // Re-encryption model: takes the old page, answers done later unless held
  always @(negedge clk) reenc_ready <= !chance(STALL_PCT);

  typedef struct {
    page_idx_t page;
    longint due;
  } done_job_t;

  done_job_t done_jobs[$];
  bit reenc_hold = 1'b0;

  always @(posedge clk) begin
    if (rst_n && reenc_valid && reenc_ready) begin
      done_job_t job;
      reenc_seen.push_back(reenc);
      job.page = reenc.page;
      job.due  = $time + 2 * $urandom_range(1, REENC_LAT);
      done_jobs.push_back(job);
    end
    if (rst_n && reenc_done) begin
      done_count[reenc_done_page]++;
      done_time[reenc_done_page] = $time;
    end
  end

  initial begin
    reenc_done = 1'b0;
    reenc_done_page = '0;
    forever begin
      @(negedge clk);
      reenc_done = 1'b0;
      if (!reenc_hold && done_jobs.size() != 0 && done_jobs[0].due <= $time) begin
        reenc_done = 1'b1;
        reenc_done_page = done_jobs[0].page;
        void'(done_jobs.pop_front());
      end
    end
  end

  // No port may take a transfer during reset
  always @(posedge clk) begin
    if (!rst_n && (req_ready || flush_ready || inv_ready || walk_rsp_ready || edge_ready))
      fail("ready during reset");
  end

  // Models drop their open work while the DUT is in reset
  always @(negedge rst_n) begin
    walk_jobs.delete();
    done_jobs.delete();
    fills_unverified.delete();
  end

  // High-water mark and errors
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      fatal_seen++;
      if (err.cause != CAUSE_DN_FATAL || err.addr[ADDR_W-1:LINE_OFS_W] != fatal_line) begin
        fail($sformatf("unexpected error event cause %0d addr %0h", err.cause, err.addr));
      end
    end
  end

  // Edge answers: one per accepted request
  bit edge_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && edge_valid && edge_ready) begin
      if (edge_open) fail("edge request taken while one is open");
      edge_open <= 1'b1;
    end
    if (rst_n && edge_done) begin
      if (!edge_open) fail("edge answer with no request open");
      edge_open <= 1'b0;
    end
    if (rst_n && edge_fail && !edge_done) fail("edge failure without its done pulse");
  end

  // Count metadata changes against answered increments until the first reset in a run
  int unsigned increments = 0;
  int unsigned change_pulses = 0;
  bit reset_in_run = 1'b0;

  always @(posedge clk) begin
    if (rst_n && changed) change_pulses++;
    if (!rst_n && change_pulses + increments != 0) reset_in_run = 1'b1;
  end

  // Wait for every tag to settle
  task automatic drain(input string phase);
    int guard;
    guard = 0;
    while (guard < 200000) begin
      bit idle;
      idle = 1'b1;
      foreach (tag_busy[t]) if (tag_busy[t]) idle = 1'b0;
      if (idle && !req_valid) break;
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) fail($sformatf("%s: requests never settled", phase));
  endtask

  task automatic check_stats(input string phase);
    if (seen_limit != want_limit || seen_full != want_full || seen_rebase != want_rebase
        || seen_uneven != want_uneven) begin
      fail($sformatf("%s: step pulses limit %0d full %0d rebase %0d uneven %0d, model %0d %0d %0d %0d",
                     phase, seen_limit, seen_full, seen_rebase, seen_uneven, want_limit,
                     want_full, want_rebase, want_uneven));
    end
  endtask

  task automatic flush_and_check(input string phase, input bit quiet = 1'b0);
    int guard;
    @(negedge clk);
    start_flush();
    guard = 0;
    while (!flush_done && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (!flush_done) fail($sformatf("%s: flush never finished", phase));
    if (!reset_in_run && change_pulses != increments) begin
      fail($sformatf("%s: %0d change pulses for %0d increments", phase, change_pulses, increments));
    end
    repeat (4) @(posedge clk);
    foreach (model[index]) begin
      if (lost[index]) continue;
      if (u_dram.dram[ctr_line(index)] !== line_t'(model[index])) begin
        fail($sformatf("%s: line %0h in DRAM differs from the model", phase, index));
      end
      if (tree[index] !== model[index]) begin
        fail($sformatf("%s: line %0h in the tree differs from the model", phase, index));
      end
    end
    check_stats(phase);
    if (!quiet)
      $display("%s: %s flushed and checked at %0t, %0d increments", NAME, phase, $time, increments);
  endtask

  task automatic dump_state();
    foreach (tag_busy[t]) begin
      if (tag_busy[t]) begin
        $display("  tag %0d page %0h op %0d waiting, retry %0d", t, by_tag[t].req.page,
                 by_tag[t].req.op, tag_retry[t]);
      end
    end
    $display("  %0d downstream and %0d walk jobs open", u_dram.dn_jobs.size(), walk_jobs.size());
  endtask

  // Send one request of the test's own choice, and wait for its answer if asked
  task automatic send_line(input page_idx_t page, input int line, input ctr_op_e op,
                           input bit wait_answer, output int tag);
    direct_page = page;
    direct_op = op;
    direct_line = line;
    direct_pending = 1'b1;
    while (direct_pending) @(posedge clk);
    tag = direct_tag;
    if (wait_answer) while (tag_busy[tag]) @(posedge clk);
  endtask

  task automatic send(input page_idx_t page, input ctr_op_e op, input bit wait_answer);
    int tag;
    send_line(page, -1, op, wait_answer, tag);
  endtask

  function automatic int written_back(input int first, input int count);
    int total;
    total = 0;
    for (int i = first; i < first + count; i++) if (write_backs[lines[i]] != 0) total++;
    return total;
  endfunction

  // Wait until a number of the given lines have been written back
  task automatic expect_write_backs(input int first, input int count, input int want,
                                    input string what);
    int guard;
    guard = 0;
    while (written_back(first, count) < want && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (written_back(first, count) < want) begin
      fail($sformatf("%s: %0d of %0d dirty lines written back, %0d expected", what,
                     written_back(first, count), count, want));
    end
  endtask

  // Send to the set under test, then miss once in the next set, so that installs
  // in other sets come between those of the set under test
  localparam int unsigned SET_LINES = 2 * WAYS + 1;
  int filler = 0;

  task automatic send_set(input int index, input ctr_op_e op);
    send(page_of(lines[index], 1'b0), op, 1'b1);
    send(page_of(lines[SET_LINES+filler], 1'b0), CTR_OP_READ, 1'b1);
    filler = (filler + 1) % (NUM_LINES - SET_LINES);
  endtask

  // Dirty lines of one set leave as newer lines come in, oldest first
  task automatic one_set_pressure();
    write_backs.delete();
    send_set(0, CTR_OP_INC);
    for (int k = 1; k <= WAYS; k++) send_set(k, CTR_OP_READ);
    expect_write_backs(0, 1, 1, "one dirty line");
    $display("%s: dirty line %0h written back after %0d newer lines", NAME, lines[0], WAYS);

    for (int k = 0; k < WAYS; k++) send_set(WAYS + 1 + k, CTR_OP_INC);
    for (int k = 0; k < WAYS; k++) begin
      send_set(k, CTR_OP_READ);
      expect_write_backs(WAYS + 1, WAYS, k + 1, $sformatf("%0d newer lines", k + 1));
    end
    $display("%s: %0d of %0d dirty lines written back under pressure", NAME,
             written_back(WAYS + 1, WAYS), WAYS);
  endtask

  // Increment every page in order, after the line the stream must push out
  task automatic page_stream(input int victim);
    int late;
    write_backs.delete();
    send(page_of(lines[victim], 1'b0), CTR_OP_INC, 1'b1);
    for (int i = 0; i < NUM_LINES; i++) begin
      for (int p = 0; p < 2; p++) begin
        if (i != victim && in_window(page_of(lines[i], p[0])))
          send(page_of(lines[i], p[0]), CTR_OP_INC, 1'b0);
      end
    end
    drain("stream");
    repeat (200) @(posedge clk);
    late = 0;
    for (int i = 0; i < NUM_LINES - SETS * WAYS; i++) begin
      if (write_backs[lines[i]] == 0) begin
        late++;
        if (i == victim || late <= 4)
          fail($sformatf("line %0h never written back though its set saw %0d newer lines",
                         lines[i], (NUM_LINES - 1 - i) / SETS));
      end
    end
    if (late > 4) fail($sformatf("%0d more lines never written back", late - 4));
    $display("%s: stream over %0d lines, %0d of the oldest %0d written back", NAME, NUM_LINES,
             NUM_LINES - SETS * WAYS - late, NUM_LINES - SETS * WAYS);
  endtask

  task automatic run_traffic(input string phase);
    int last_answered;
    int stuck;
    traffic_on = 1'b1;
    last_answered = -1;
    stuck = 0;
    while (issued < NUM_REQS) begin
      repeat (500) @(posedge clk);
      stuck = (answered == last_answered) ? stuck + 1 : 0;
      last_answered = answered;
      if (stuck == 20) begin
        fail($sformatf("%s: no answer for 10000 cycles", phase));
        dump_state();
        $finish;
      end
      $display("%s: %s issued %0d answered %0d (busy %0d, key %0d, error %0d, overflow %0d)", NAME,
               phase, issued, answered, busy_answers, key_answers, error_answers, overflows);
    end
    traffic_on = 1'b0;
    drain(phase);
  endtask

  function automatic bit any_busy();
    foreach (ovf_count[page]) if (busy_now(page)) return 1'b1;
    return 1'b0;
  endfunction

  // Invalidate a page range and wait for it to finish. Initialization waits for
  // re-encryption to end first, and so does this.
  task automatic invalidate(input page_idx_t first, input int count);
    int guard;
    guard = 0;
    while (any_busy() && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    @(negedge clk);
    inv_first = first;
    inv_pages = WIN_PAGES_W'(count);
    inv_valid = 1'b1;
    do @(posedge clk); while (!inv_ready);
    @(negedge clk);
    inv_valid = 1'b0;
    guard = 0;
    while (!inv_done && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    if (!inv_done) fail("invalidate never finished");
  endtask

  // A line lies inside a region when each of its pages in the window does
  function automatic bit line_inside(input ctr_idx_t index, input int first, input int count);
    int even;
    even = 2 * int'(index);
    return even >= first && even < first + count
        && (even + 1 < first + count || even + 1 >= int'(win_pages));
  endfunction

  // Give every line inside the region a new image, as initialization would
  task automatic reimage_inside(input int first, input int count);
    foreach (model[index]) begin
      if (line_inside(index, first, count)) begin
        ctr_line_t c;
        c = model[index];
        for (int p = 0; p < 2; p++) begin
          if (!in_window(page_of(index, p[0]))) continue;
          c.entry[p].major = c.entry[p].major + 55'd1000;
          c.entry[p].key_id = c.entry[p].key_id + 1'b1;
          c.entry[p].base = '0;
          c.entry[p].written = '0;
        end
        c.ext = '0;
        load_line(index, c);
      end
    end
  endtask

  // Rewrite one edge page and check the answer
  task automatic edge_send(input page_idx_t page, input key_id_t key, input major_t major,
                           input bit want_fail, input string what);
    int guard;
    bit failed;
    @(negedge clk);
    edge_req.page = page;
    edge_req.key_id = key;
    edge_req.major = major;
    edge_valid = 1'b1;
    do @(posedge clk); while (!edge_ready);
    @(negedge clk);
    edge_valid = 1'b0;
    guard = 0;
    while (!edge_done && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    failed = edge_fail;
    if (!edge_done) begin
      fail($sformatf("%s: edge page %0h never answered", what, page));
      return;
    end
    if (failed != want_fail) begin
      fail($sformatf("%s: edge page %0h answered %s", what, page, failed ? "failed" : "done"));
    end
    if (!failed) begin
      model[page>>1] = m_edge(model[page>>1], page[0], key, major);
      increments++;
    end
    $display("%s: %s, edge page %0h %s at %0t", NAME, what, page, failed ? "failed" : "rewritten",
             $time);
  endtask

  // Read every line of a page and check it against the model
  task automatic read_page(input page_idx_t page);
    int tag;
    for (int i = 0; i < LINES_PER_PAGE; i++) send_line(page, i, CTR_OP_READ, 1'b0, tag);
    drain("read page");
  endtask

  // Write one line and wait for its answer
  task automatic write_line(input page_idx_t page, input int line);
    int tag;
    send_line(page, line, CTR_OP_INC, 1'b1, tag);
  endtask

  // Per-page busy: one page of a line is re-encrypted while the other is served
  task automatic pages_phase();
    ctr_idx_t index;
    ctr_line_t c;
    page_idx_t busy_page;
    page_idx_t free_page;
    int tags[$];
    int tag;
    int busy_before;
    index = lines[0];
    c = model[index];
    c.entry[0].base = 7'd127;
    c.entry[0].written = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].page == 1'b0) c.ext[j] = '0;
    load_line(index, c);
    busy_page = page_of(index, 1'b0);
    free_page = page_of(index, 1'b1);

    // Overflow the first page and hold its re-encryption
    reenc_hold = 1'b1;
    send(free_page, CTR_OP_READ, 1'b1);
    write_line(busy_page, 9);
    if (!busy_now(busy_page)) fail("pages: no overflow of the first page");

    // The other page is served, reads and writes back to back, while the first is busy
    busy_before = busy_answers;
    for (int k = 0; k < 24; k++) begin
      send_line(free_page, (k % 3 == 0) ? 5 : $urandom_range(LINES_PER_PAGE - 1),
                (k % 2 == 0) ? CTR_OP_INC : CTR_OP_READ, 1'b0, tag);
      tags.push_back(tag);
    end
    foreach (tags[k]) while (tag_busy[tags[k]]) @(posedge clk);
    if (busy_answers != busy_before) fail("pages: the other page was answered busy");
    for (int k = 0; k < 4; k++) send_line(busy_page, k, CTR_OP_READ, 1'b0, tag);
    repeat (100) @(posedge clk);
    if (busy_answers < busy_before + 4) fail("pages: the re-encrypted page was not answered busy");
    send(free_page, CTR_OP_INC, 1'b1);
    if (busy_answers < busy_before + 4) fail("pages: write to the other page waited for the busy one");
    $display("%s: pages, other page served with page %0h busy, %0d busy answers", NAME,
             busy_page, busy_answers - busy_before);

    // Release the re-encryption, and the owed retries are served
    reenc_hold = 1'b0;
    drain("pages");
    read_page(busy_page);
    flush_and_check("pages");
  endtask

  // Drop a line from the cache and give it a new image
  task automatic reload_line(input ctr_idx_t index, input ctr_line_t c);
    invalidate(page_of(index, 1'b0), 2);
    load_line(index, c);
  endtask

  // Rebase and both overflow causes, one request at a time and back to back
  task automatic format_phase();
    ctr_idx_t index;
    ctr_line_t c;
    page_idx_t page0;
    page_idx_t page1;
    int tag;
    int tags[$];
    int rebase_before;
    int full_before;
    int limit_before;
    int uneven_before;
    int hot;

    // Start from a line with every field zero but the majors and keys
    index = lines[1];
    c = '0;
    for (int p = 0; p < 2; p++) begin
      c.entry[p].major = {23'd0, $urandom};
      c.entry[p].key_id = KEY_ID_W'($urandom);
    end
    load_line(index, c);
    page0 = page_of(index, 1'b0);
    page1 = page_of(index, 1'b1);

    // A whole-page pass rebases once, at its last write
    rebase_before = want_rebase;
    for (int i = 0; i < LINES_PER_PAGE; i++) write_line(page0, i);
    if (want_rebase != rebase_before + 1 || model[index].entry[0].base != 7'd1)
      fail("format: a whole-page pass did not rebase once");

    // A hot line takes an entry at its second write
    uneven_before = want_uneven;
    for (int k = 0; k < 3; k++) write_line(page1, 7);
    if (want_uneven != uneven_before + 1) fail("format: hot line did not make the page uneven");

    // The example of the specification on page 0
    for (int k = 0; k < 3; k++) write_line(page0, 3);
    for (int i = 0; i < LINES_PER_PAGE; i++) if (i != 3) write_line(page0, i);
    if (model[index].entry[0].base != 7'd2 || m_minor(model[index], 1'b0, 3) != 4)
      fail("format: example pass ended in the wrong state");
    $display("%s: format, passes and hot lines done, %0d rebases", NAME, want_rebase);

    // Fill the extension from both pages, then a fifteenth line overflows its page
    hot = 20;
    while (m_used(model[index]) < CTR_EXT_ENTRIES) begin
      page_idx_t page;
      page = (hot % 2 == 0) ? page0 : page1;
      write_line(page, hot);
      write_line(page, hot);
      hot++;
    end
    full_before = want_full;
    write_line(page1, 50);
    write_line(page1, 50);
    if (want_full != full_before + 1) fail("format: fifteenth line did not overflow by entries full");
    if (!m_uneven(model[index], 1'b0)) fail("format: the other page lost its entries");
    drain("format full");
    while (busy_now(page1)) @(posedge clk);

    // Run a line into the minor limit from a high base
    c = model[index];
    c.entry[1].base = 7'd120;
    c.entry[1].written = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].page == 1'b1) c.ext[j] = '0;
    flush_and_check("format before limit");
    reload_line(index, c);
    limit_before = want_limit;
    for (int k = 0; k < 8; k++) write_line(page1, 33);
    if (want_limit != limit_before + 1) fail("format: line at minor 127 did not overflow by limit");
    while (busy_now(page1)) @(posedge clk);

    // Write one line of a flat page until its minor limit
    c = model[lines[2]];
    c.entry[0].base = '0;
    c.entry[0].written = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].page == 1'b0) c.ext[j] = '0;
    flush_and_check("format before hot line");
    reload_line(lines[2], c);
    limit_before = want_limit;
    for (int k = 0; k < 128; k++) write_line(page_of(lines[2], 1'b0), 17);
    if (want_limit != limit_before + 1 || last_rsp[direct_tag].minor_old != 7'd127)
      fail("format: hot line did not overflow at its 128th write");
    while (busy_now(page_of(lines[2], 1'b0))) @(posedge clk);

    // Back to back writes of one line and of both pages, from a hit and from a miss
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        flush_and_check("format before misses");
        invalidate('0, int'(win_pages));
      end
      tags = {};
      for (int k = 0; k < 12; k++) begin
        send_line((k % 3 == 2) ? page1 : page0, (k % 3 == 2) ? 7 : 3, CTR_OP_INC, 1'b0, tag);
        tags.push_back(tag);
      end
      for (int k = 0; k < LINES_PER_PAGE; k++) begin
        send_line(page1, k, CTR_OP_INC, 1'b0, tag);
      end
      drain("format back to back");
      while (busy_now(page0) || busy_now(page1)) @(posedge clk);
    end
    $display("%s: format, limit %0d full %0d rebase %0d uneven %0d", NAME, want_limit, want_full,
             want_rebase, want_uneven);
    flush_and_check("format");
  endtask

  // Edge pages: cached, missed, retried, failed, beside a busy page, then an
  // invalidate that keeps edge lines
  task automatic edge_phase();
    ctr_idx_t index;
    page_idx_t page;
    int tag;
    int hits_before;
    int misses_before;
    int first;
    int count;

    // Cached line, with entries on both pages
    index = lines[0];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    read_page(page_of(index, 1'b1));
    write_line(page_of(index, 1'b0), 4);
    edge_send(page_of(index, 1'b0), 6'h15, 55'h12_3456, 1'b0, "cached line");
    read_page(page_of(index, 1'b0));
    read_page(page_of(index, 1'b1));
    for (int k = 0; k < 4; k++) write_line(page_of(index, 1'b0), k);

    // Missed line, with the other page read while the fetch is out
    index = lines[1];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    fetches[index] = 0;
    fork
      edge_send(page_of(index, 1'b1), 6'h2a, 55'h22_0000, 1'b0, "missed line");
      begin
        repeat (2) @(posedge clk);
        for (int k = 0; k < 6; k++) send_line(page_of(index, 1'b0), k, CTR_OP_READ, 1'b0, tag);
      end
    join
    drain("edge missed");
    if (fetches[index] != 1) fail($sformatf("edge: missed line fetched %0d times", fetches[index]));
    read_page(page_of(index, 1'b1));

    // Downstream errors on the fetch, retried until it succeeds
    index = lines[2];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    fetches[index] = 0;
    u_dram.fail_reads[ctr_line(index)] = DN_RETRIES;
    edge_send(page_of(index, 1'b0), 6'h01, 55'h30_0001, 1'b0, "fetch retried");
    if (fetches[index] != DN_RETRIES + 1)
      fail($sformatf("edge: retried fetch took %0d attempts", fetches[index]));
    read_page(page_of(index, 1'b0));

    // Retries spent: downstream-fatal, and the edge fails
    index = lines[3];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    fetches[index] = 0;
    u_dram.fail_reads[ctr_line(index)] = DN_RETRIES + 1;
    fatal_expected++;
    fatal_line = ctr_line(index);
    edge_send(page_of(index, 1'b1), 6'h02, 55'h30_0002, 1'b1, "retries spent");
    repeat (4) @(posedge clk);
    if (fetches[index] != DN_RETRIES + 1)
      fail($sformatf("edge: spent fetch took %0d attempts", fetches[index]));
    if (fatal_seen != fatal_expected) fail("edge: spent retries logged no downstream-fatal error");
    read_page(page_of(index, 1'b1));

    // Failed check at the walker
    index = lines[4];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    tampered[index] = 1'b1;
    edge_send(page_of(index, 1'b0), 6'h03, 55'h30_0003, 1'b1, "failed check");
    tampered[index] = 1'b0;
    repeat (4) @(posedge clk);
    if (fatal_seen != fatal_expected) fail("edge: failed check logged a downstream error");

    // A tracker fill that fails without retries, then the edge fetches again
    index = lines[5];
    load_line(index, random_line(1'b0, 0, 60, 50, 10));
    fetches[index] = 0;
    u_dram.fail_reads[ctr_line(index)] = 1;
    send_line(page_of(index, 1'b1), 0, CTR_OP_READ, 1'b0, tag);
    do @(u_dram.finished); while (u_dram.done_req.line_addr != ctr_line(index));
    edge_send(page_of(index, 1'b0), 6'h04, 55'h30_0004, 1'b0, "after a failed fill");
    drain("edge after failed fill");
    if (last_rsp[tag].status != CTR_ST_ERROR) fail("edge: the failed tracker fill was not an error");
    if (fetches[index] != 2) fail($sformatf("edge: line fetched %0d times", fetches[index]));
    read_page(page_of(index, 1'b0));

    // The other page under re-encryption
    index = lines[6];
    begin
      ctr_line_t c;
      c = random_line(1'b0, 0, 60, 50, 10);
      c.entry[1].base = 7'd127;
      c.entry[1].written = '0;
      for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].page == 1'b1) c.ext[j] = '0;
      load_line(index, c);
    end
    reenc_hold = 1'b1;
    write_line(page_of(index, 1'b1), 2);
    if (!busy_now(page_of(index, 1'b1))) fail("edge: no overflow of the other page");
    edge_send(page_of(index, 1'b0), 6'h05, 55'h30_0005, 1'b0, "other page busy");
    read_page(page_of(index, 1'b0));
    reenc_hold = 1'b0;
    drain("edge busy");
    while (busy_now(page_of(index, 1'b1))) @(posedge clk);
    flush_and_check("edge requests");

    // Invalidate from an odd page to an odd end: both end lines are edge lines and stay
    first = 2 * int'(lines[0]) + 1;
    count = 2 * int'(lines[3]) + 1 - first;
    for (int i = 0; i < 4; i++) write_line(page_of(lines[i], (i == 0) ? 1'b0 : 1'b1), 11);
    write_line(page_of(lines[3], 1'b1), 12);
    hits_before = hits;
    misses_before = misses;
    invalidate(page_idx_t'(first), count);
    reimage_inside(first, count);
    send(page_of(lines[0], 1'b0), CTR_OP_READ, 1'b1);
    send(page_of(lines[3], 1'b1), CTR_OP_READ, 1'b1);
    if (hits != hits_before + 2) fail("edge: an edge line was dropped by the invalidate");
    send(page_of(lines[1], 1'b1), CTR_OP_READ, 1'b1);
    send(page_of(lines[2], 1'b0), CTR_OP_READ, 1'b1);
    if (misses != misses_before + 2) fail("edge: a line inside the region stayed cached");
    edge_send(page_of(lines[0], 1'b1), 6'h06, 55'h40_0000, 1'b0, "low edge after invalidate");
    edge_send(page_of(lines[3], 1'b0), 6'h06, 55'h40_0000, 1'b0, "high edge after invalidate");
    for (int i = 0; i < 4; i++) read_page(page_of(lines[i], 1'b0));
    flush_and_check("edge invalidate");

    // A region that ends at an odd window end takes the last line whole
    index = lines[NUM_LINES-1];
    first = 2 * int'(lines[NUM_LINES-2]) + 1;
    count = int'(win_pages) - first;
    write_line(page_of(index, 1'b0), 1);
    write_line(page_of(lines[NUM_LINES-2], 1'b0), 1);
    hits_before = hits;
    misses_before = misses;
    invalidate(page_idx_t'(first), count);
    reimage_inside(first, count);
    send(page_of(lines[NUM_LINES-2], 1'b0), CTR_OP_READ, 1'b1);
    send(page_of(index, 1'b0), CTR_OP_READ, 1'b1);
    if (hits != hits_before + 1 || misses != misses_before + 1)
      fail("edge: window-end invalidate kept or dropped the wrong line");
    flush_and_check("edge window end");
  endtask

  // Split execute stage: directed timings between a fill, its waiters and lookups.
  // The probes below only count which pipeline meetings a sweep reached.
  int probe_tag = -1;
  int cov_merge = 0;
  int cov_join_release = 0;
  int cov_hit_behind = 0;
  int cov_hit_after = 0;
  int cov_hit_pending = 0;

  always @(posedge clk) begin
    if (rst_n && probe_tag >= 0 && dut.lk_go && !dut.lk_edge && int'(dut.lk_op.req.tag) == probe_tag) begin
      if (dut.lk_do_merge) cov_merge++;
      if (dut.lk_do_merge && dut.rp_go && dut.lk_mshr_idx == dut.rp_mshr_r) cov_join_release++;
      if (dut.lk_do_hit && dut.ex_valid) cov_hit_behind++;
      if (dut.lk_do_hit && !dut.ex_valid) cov_hit_after++;
      if (dut.lk_do_hit && dut.install_any) cov_hit_pending++;
    end
  end

  // Times of the probed answer and of the probed line's first write-back request
  longint probe_answer_time = -1;
  longint probe_wb_time = -1;
  int probe_line = -1;

  always @(posedge clk) begin
    if (rst_n && probe_tag >= 0 && rsp_valid && rsp_ready && int'(rsp.tag) == probe_tag)
      probe_answer_time = $time;
    if (rst_n && probe_line >= 0 && dn_valid && dn_ready && dn.cls == DN_META_WR
        && int'(line_index(dn.line_addr)) == probe_line && probe_wb_time < 0)
      probe_wb_time = $time;
  end

  // Send a request and return once the unit has taken it
  task automatic send_taken(input page_idx_t page, input int line, input ctr_op_e op,
                            output int tag);
    send_line(page, line, op, 1'b0, tag);
    wait (!req_valid);
  endtask

  // Give a line a fresh image with room for every write of a sweep
  task automatic fresh_line(input ctr_idx_t index);
    reload_line(index, random_line(1'b0, 0, 60, 50, 0));
    fetches[index] = 0;
    write_backs[index] = 0;
  endtask

  // Read a missed line twice, the second read D cycles after the first
  task automatic split_join();
    ctr_idx_t index;
    page_idx_t page;
    int tag;
    int answers_before;
    index = ctr_idx_t'(8);
    page = page_of(index, 1'b0);

    // Sweep again while a meeting is still missing, because the memory latency is random
    for (int round = 0; round < 8 && (round == 0 || cov_merge == 0 || cov_hit_behind == 0); round++) begin
      for (int delay = 0; delay <= 80; delay++) begin
        fresh_line(index);
        answers_before = answered;
        send_taken(page, delay % LINES_PER_PAGE, CTR_OP_READ, tag);
        repeat (delay) @(posedge clk);
        send_taken(page, delay % LINES_PER_PAGE, CTR_OP_READ, tag);
        probe_tag = tag;
        drain("split join");
        probe_tag = -1;
        if (answered != answers_before + 2)
          fail($sformatf("split join, delay %0d: %0d answers for 2 reads", delay, answered - answers_before));
        if (fetches[index] != 1)
          fail($sformatf("split join, delay %0d: line %0h fetched %0d times", delay, index,
                         fetches[index]));
      end
    end
    $display("%s: split join, second read joined %0d times (%0d as the last waiter left), hit behind the first %0d times, after it %0d times",
             NAME, cov_merge, cov_join_release, cov_hit_behind, cov_hit_after);
    if (cov_merge == 0) fail("split join: the second read never joined the open MSHR");
    if (cov_hit_behind == 0) fail("split join: the second read never hit behind the first in the execute stage");
    flush_and_check("split join");
  endtask

  // Two misses on one line, G cycles apart, alone or D cycles behind a hit
  task automatic split_two_misses();
    ctr_idx_t index;
    ctr_idx_t cached;
    int tag;
    int answers_before;
    int runs;
    index = ctr_idx_t'(9);
    cached = ctr_idx_t'(8);
    runs = 0;
    for (int lead = 0; lead < 3; lead++) begin
      for (int delay = 0; delay <= ((lead == 0) ? 0 : 8); delay++) begin
        for (int gap = 0; gap <= 8; gap++) begin
          send_line(page_of(cached, 1'b0), 0, CTR_OP_READ, 1'b1, tag);
          fresh_line(index);
          answers_before = answered;
          if (lead != 0) begin
            send_taken(page_of(cached, 1'b0), (delay + gap) % LINES_PER_PAGE,
                       (lead == 1) ? CTR_OP_READ : CTR_OP_INC, tag);
            repeat (delay) @(posedge clk);
          end
          send_taken(page_of(index, 1'b0), gap, CTR_OP_READ, tag);
          repeat (gap) @(posedge clk);
          send_taken(page_of(index, 1'b1), gap, CTR_OP_READ, tag);
          probe_tag = tag;
          drain("split two misses");
          probe_tag = -1;
          runs++;
          if (answered != answers_before + 2 + (lead != 0))
            fail($sformatf("split two misses, lead %0d delay %0d gap %0d: %0d answers", lead,
                           delay, gap, answered - answers_before));
          if (fetches[index] != 1)
            fail($sformatf("split two misses, lead %0d delay %0d gap %0d: line %0h fetched %0d times",
                           lead, delay, gap, index, fetches[index]));
        end
      end
    end
    $display("%s: split two misses, %0d runs, second miss joined %0d times", NAME, runs, cov_merge);
    flush_and_check("split two misses");
  endtask

  // A fill that evicts a dirty line, and a read of that line D cycles later
  task automatic split_hit_fill();
    ctr_idx_t index;
    ctr_idx_t other;
    ctr_idx_t incoming;
    int tag;
    int answers_before;
    int kept;
    int evicted;
    int guard;
    index = ctr_idx_t'(8);
    other = ctr_idx_t'(8 + SETS);
    incoming = ctr_idx_t'(8 + 2 * SETS);
    kept = 0;
    evicted = 0;
    for (int delay = 0; delay <= 80; delay++) begin
      int line;
      line = delay % LINES_PER_PAGE;

      // Make the line dirty and least recently used in its set
      write_line(page_of(index, 1'b0), line);
      send_line(page_of(other, 1'b0), 0, CTR_OP_READ, 1'b1, tag);
      fetches[index] = 0;
      write_backs[index] = 0;
      answers_before = answered;
      probe_line = int'(index);
      probe_answer_time = -1;
      probe_wb_time = -1;

      // Miss on a third line of the set, then read the dirty line
      send_taken(page_of(incoming, 1'b0), 0, CTR_OP_READ, tag);
      repeat (delay) @(posedge clk);
      send_taken(page_of(index, 1'b0), line, CTR_OP_READ, tag);
      probe_tag = tag;
      drain("split hit fill");
      probe_tag = -1;
      guard = 0;
      while (wr_inflight[ctr_line(index)] != 0 && guard < 10000) begin
        @(posedge clk);
        guard++;
      end
      if (answered != answers_before + 2)
        fail($sformatf("split hit fill, delay %0d: %0d answers for 2 reads", delay, answered - answers_before));

      probe_line = -1;

      // A read answered ahead of the write-back hit the line, and one answered after it
      // must fetch the line again. The victim choice may lag a hit by a cycle, so a
      // line read just ahead of the eviction can still leave.
      if (write_backs[index] > 1)
        fail($sformatf("split hit fill, delay %0d: line %0h written back %0d times", delay, index,
                       write_backs[index]));
      if (write_backs[index] != 0 && u_dram.dram[ctr_line(index)] !== line_t'(model[index]))
        fail($sformatf("split hit fill, delay %0d: line %0h written back without its increment",
                       delay, index));
      if (write_backs[index] == 0 || probe_answer_time < probe_wb_time) begin
        kept++;
        if (fetches[index] != 0)
          fail($sformatf("split hit fill, delay %0d: line %0h fetched though the read came first",
                         delay, index));
      end else begin
        evicted++;
        if (fetches[index] != 1)
          fail($sformatf("split hit fill, delay %0d: evicted line %0h fetched %0d times", delay,
                         index, fetches[index]));
      end
    end
    $display("%s: split hit fill, line kept %0d times and evicted %0d times, read hit with the fill pending %0d times, behind an operation %0d times",
             NAME, kept, evicted, cov_hit_pending, cov_hit_behind);
    if (kept == 0 || evicted == 0) fail("split hit fill: the sweep did not reach both outcomes");
    if (cov_hit_pending == 0) fail("split hit fill: the read never hit while the fill was pending");
    flush_and_check("split hit fill");
  endtask

  // Drop and flush sweeps against the install of a fill in the same set. The fill's
  // verify answer is held and released at a set time, and the sweep starts OFFSET
  // cycles from that release. The cache has two sets because an install can only
  // start before a drop steps its first set, so only the first two sets it steps can
  // meet the choice of a victim, and only with two sets does the drop end ahead of
  // the write-back of such a victim.
  localparam int SWEEP_HOLD = 16;
  localparam int OFFSET_MIN = -12;
  localparam int OFFSET_MAX = 12;

  int probe_set = -1;
  bit meet_drop = 1'b0;
  bit meet_flush = 1'b0;
  bit drop_closed = 1'b0;
  int drop_first = 0;
  int drop_count = 0;

  // Mark a run in which the installer held the fill's set while a sweep still had it ahead
  always @(posedge clk) begin
    if (rst_n && probe_set >= 0 && dut.u_install.o_active
        && !dut.inst_evict_only && int'(dut.inst_set) == probe_set) begin
      if (dut.u_inv_sweep.active_r && dut.u_inv_sweep.sweep_r && int'(dut.inv_set) <= probe_set)
        meet_drop = 1'b1;
      if (dut.u_install.u_flush.flush_active_r && dut.u_install.u_flush.flush_sweep_r
          && int'(dut.u_install.u_flush.flush_set_r) <= probe_set)
        meet_flush = 1'b1;
    end
  end

  // A line of a finished drop is never written back until it is written again
  always @(posedge clk) begin
    if (rst_n && drop_closed && dn_valid && dn_ready && dn.cls == DN_META_WR
        && line_inside(line_index(dn.line_addr), drop_first, drop_count))
      fail($sformatf("line %0h written back after the drop of its region finished",
                     line_index(dn.line_addr)));
  end

  // Wait until the held verify walk of a line has been taken
  task automatic wait_held_walk(input ctr_idx_t index);
    int guard;
    bit found;
    guard = 0;
    do begin
      @(posedge clk);
      found = 1'b0;
      foreach (walk_jobs[i]) begin
        if (walk_jobs[i].req.op == WALK_VERIFY && walk_jobs[i].req.index == index) found = 1'b1;
      end
      guard++;
    end while (!found && guard < 2000);
    if (!found) fail($sformatf("sweep fill: no verify walk of line %0h", index));
  endtask

  task automatic start_drop(input int first, input int count);
    inv_first = page_idx_t'(first);
    inv_pages = WIN_PAGES_W'(count);
    inv_valid = 1'b1;
    do @(posedge clk); while (!inv_ready);
    @(negedge clk);
    inv_valid = 1'b0;
  endtask

  task automatic start_flush();
    flush_valid = 1'b1;
    do @(posedge clk); while (!flush_ready);
    @(negedge clk);
    flush_valid = 1'b0;
  endtask

  task automatic sweep_fill();
    int runs;
    int dropped;
    int evicted;
    int drop_meets;
    int flush_meets;
    int base;
    runs = 0;
    dropped = 0;
    evicted = 0;
    drop_meets = 0;
    flush_meets = 0;

    // One region line, one kept line and one incoming line in each set
    base = 2 * SETS;
    drop_first = 2 * base;
    drop_count = 2 * SETS;
    for (int set = 0; set < SETS; set++) begin
      for (int drop = 1; drop >= 0; drop--) begin
        for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) begin
          ctr_idx_t victim;
          ctr_idx_t keeper;
          ctr_idx_t incoming;
          string run;
          int errors_before;
          int tag;
          int guard;
          int count;
          int fetched[ctr_idx_t];
          victim = ctr_idx_t'(base + set);
          keeper = ctr_idx_t'(base + SETS + set);
          incoming = ctr_idx_t'(base + 2 * SETS + set);
          run = $sformatf("sweep fill, %s, set %0d, offset %0d", drop ? "drop" : "flush", set,
                          offset);
          errors_before = errors;

          // Start from an empty cache, then dirty every region line and the kept line,
          // so that the region line is the least recently used one of the set
          flush_and_check(run, 1'b1);
          invalidate('0, int'(win_pages));
          for (int s = 0; s < SETS; s++) write_line(page_of(ctr_idx_t'(base + s), 1'b0), 3);
          write_line(page_of(keeper, 1'b0), 5);
          write_backs.delete();
          foreach (model[index]) fetched[index] = fetches.exists(index) ? fetches[index] : 0;

          // Miss on the incoming line and hold its verify answer
          hold_verify = int'(incoming);
          hold_until = NEVER;
          send_taken(page_of(incoming, 1'b0), 9, CTR_OP_READ, tag);
          wait_held_walk(incoming);
          probe_set = set;
          meet_drop = 1'b0;
          meet_flush = 1'b0;

          // Release the answer, and start the sweep OFFSET cycles from it
          @(negedge clk);
          hold_until = $time + 2 * SWEEP_HOLD;
          repeat (SWEEP_HOLD + offset) @(negedge clk);
          if (drop) begin
            start_drop(drop_first, drop_count);
            guard = 0;
            while (!inv_done && guard < 10000) begin
              @(posedge clk);
              guard++;
            end
            if (!inv_done) fail($sformatf("%s: the drop never finished", run));
            drop_closed = 1'b1;
            for (int s = 0; s < SETS; s++) begin
              if (wr_inflight[ctr_line(ctr_idx_t'(base + s))] != 0)
                fail($sformatf("%s: write-back of line %0h still open as the drop finished", run,
                               base + s));
            end
            reimage_inside(drop_first, drop_count);
          end else begin
            start_flush();
            guard = 0;
            while (!flush_done && guard < 10000) begin
              @(posedge clk);
              guard++;
            end
            if (!flush_done) fail($sformatf("%s: the flush never finished", run));
          end
          drain(run);
          hold_verify = -1;
          probe_set = -1;
          runs++;
          drop_meets += meet_drop;
          flush_meets += meet_flush;

          // Check the write-backs: a dropped line at most once and a flushed one exactly once
          for (int s = 0; s < SETS; s++) begin
            ctr_idx_t index;
            index = ctr_idx_t'(base + s);
            count = write_backs.exists(index) ? write_backs[index] : 0;
            if (drop && index == victim && count > 1)
              fail($sformatf("%s: dropped line %0h written back %0d times", run, index, count));
            if (drop && index != victim && count != 0)
              fail($sformatf("%s: dropped line %0h written back", run, index));
            if (!drop && count != 1)
              fail($sformatf("%s: dirty line %0h written back %0d times by the flush", run, index,
                             count));
          end
          if (drop) begin
            if (write_backs.exists(victim) && write_backs[victim] != 0) evicted++;
            else dropped++;
          end
          count = write_backs.exists(keeper) ? write_backs[keeper] : 0;
          if (count != int'(!drop))
            fail($sformatf("%s: kept line %0h written back %0d times", run, keeper, count));
          if (write_backs.exists(incoming) && write_backs[incoming] != 0)
            fail($sformatf("%s: clean incoming line %0h written back", run, incoming));

          // Read every line. The kept and incoming lines stay cached, and a dropped line
          // and the fill's victim are fetched again.
          send_line(page_of(keeper, 1'b0), 5, CTR_OP_READ, 1'b1, tag);
          send_line(page_of(incoming, 1'b0), 9, CTR_OP_READ, 1'b1, tag);
          if (fetches[keeper] != fetched[keeper])
            fail($sformatf("%s: kept line %0h left the cache", run, keeper));
          if (fetches[incoming] != fetched[incoming] + 1)
            fail($sformatf("%s: incoming line %0h fetched %0d times", run, incoming,
                           fetches[incoming] - fetched[incoming]));
          for (int s = 0; s < SETS; s++) begin
            send_line(page_of(ctr_idx_t'(base + s), 1'b0), 3, CTR_OP_READ, 1'b1, tag);
          end
          for (int s = 0; s < SETS; s++) begin
            ctr_idx_t index;
            index = ctr_idx_t'(base + s);
            if ((drop || index == victim) && fetches[index] != fetched[index] + 1)
              fail($sformatf("%s: line %0h fetched %0d times after it left the cache", run, index,
                             fetches[index] - fetched[index]));
            if (!drop && index != victim && fetches[index] != fetched[index])
              fail($sformatf("%s: flushed line %0h left the cache", run, index));
          end
          drop_closed = 1'b0;
          if (errors != errors_before) $display("%s: %s failed", NAME, run);
        end
      end
      $display("%s: sweep fill, set %0d done at %0t, %0d runs", NAME, set, $time, runs);
    end
    $display("%s: sweep fill, region line evicted ahead of the drop %0d times and dropped %0d times, installer met by the drop %0d times and by the flush %0d times",
             NAME, evicted, dropped, drop_meets, flush_meets);
    if (evicted == 0 || dropped == 0) fail("sweep fill: the drop did not reach both outcomes");
    if (drop_meets == 0) fail("sweep fill: the drop never reached the fill's set during its install");
    if (flush_meets == 0) fail("sweep fill: the flush never reached the fill's set during its install");
    flush_and_check("sweep fill");
  endtask

  // Load a line whose page p overflows at its next write
  task automatic load_full_page(input ctr_idx_t index, input bit p);
    ctr_line_t c;
    c = model[index];
    c.entry[p].base = 7'd127;
    c.entry[p].written = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) if (c.ext[j].page == p) c.ext[j] = '0;
    load_line(index, c);
  endtask

  // Count overflows that open a busy record while the drop sweep clears records
  localparam int OPEN_DELAY = 6;
  int open_meets = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_busy.open && dut.inv_step) open_meets++;
  end

  // Wait for the answer to a tag, busy or not
  task automatic wait_answer(input int tag, input string what);
    int guard;
    guard = 0;
    while (tag_busy[tag] && !tag_retry[tag] && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (tag_busy[tag] && !tag_retry[tag]) fail($sformatf("%s: tag %0d never answered", what, tag));
  endtask

  // A page outside a drop overflows early in the sweep and takes the free record that
  // still names a region page from an earlier overflow. It must answer busy until its
  // re-encryption ends.
  task automatic open_clear();
    page_idx_t region_page;
    page_idx_t outside_page;
    int tag;
    int guard;
    int errors_before;
    region_page = page_of(lines[1], 1'b0);
    outside_page = page_of(lines[0], 1'b0);
    load_full_page(lines[0], 1'b0);
    load_full_page(lines[1], 1'b0);

    // Cache the outside line, so that its write hits during the sweep
    send(outside_page, CTR_OP_READ, 1'b1);

    // Overflow the region page and let its re-encryption end, which frees its record
    write_line(region_page, 9);
    if (!busy_now(region_page)) fail("open clear: no overflow of the region page");
    guard = 0;
    while (busy_now(region_page) && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    if (dut.u_busy.valid_r[0] || dut.u_busy.page_r[0] != region_page)
      fail("open clear: the free record does not name the region page");
    $display("%s: open clear, page %0h re-encrypted, its record free at %0t", NAME, region_page,
             $time);

    // Drop the region, and overflow the outside page early in the sweep with its
    // re-encryption held
    reenc_hold = 1'b1;
    open_meets = 0;
    @(negedge clk);
    start_drop(int'(region_page), 2);
    repeat (OPEN_DELAY) @(posedge clk);
    write_line(outside_page, 9);
    if (!busy_now(outside_page)) fail("open clear: no overflow of the outside page");
    if (open_meets == 0) fail("open clear: the overflow missed the drop sweep");
    $display("%s: open clear, page %0h overflowed during the drop of pages %0h to %0h", NAME,
             outside_page, region_page, region_page + 1);

    // Read the outside page during the sweep and after it, and expect busy both times
    errors_before = errors;
    send_line(outside_page, 3, CTR_OP_READ, 1'b0, tag);
    wait_answer(tag, "open clear");
    if (last_rsp[tag].status != CTR_ST_BUSY)
      fail("open clear: the outside page was served during the sweep");
    guard = 0;
    while (!inv_done && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    if (!inv_done) fail("open clear: the drop never finished");
    reimage_inside(int'(region_page), 2);
    send_line(outside_page, 4, CTR_OP_READ, 1'b0, tag);
    wait_answer(tag, "open clear");
    if (last_rsp[tag].status != CTR_ST_BUSY)
      fail("open clear: the outside page was served after the sweep");
    if (errors == errors_before)
      $display("%s: open clear, page %0h answered busy through the drop", NAME, outside_page);

    // Let the re-encryption end, and the owed retries are served
    reenc_hold = 1'b0;
    drain("open clear");
    read_page(outside_page);
    read_page(region_page);
    flush_and_check("open clear");
  endtask

  // Put a line in the update stage whose step leaves a free entry that is not all
  // zeros, as a random power-up state can, and let go of it while reset is asserted
  if (POWERUP) begin : g_powerup
    ctr_line_t powerup_line;
    ctr_req_t powerup_req;

    initial begin
      powerup_line = '0;
      powerup_line.entry[1].base = 7'd1;
      powerup_line.entry[1].written = LINES_PER_PAGE'(1) << 5;
      powerup_line.ext[0].page = 1'b1;
      powerup_line.ext[0].line = LINE_IN_PAGE_W'(5);
      powerup_line.ext[0].high = '1;
      powerup_req = '0;
      powerup_req.op = CTR_OP_READ;
      powerup_req.page = page_idx_t'(1);
      powerup_req.line = LINE_IN_PAGE_W'(5);
      force dut.u_exec.g_counter.up_line_r = powerup_line;
      force dut.u_exec.g_counter.up_op_r = {1'b0, powerup_req};
      force dut.u_exec.g_counter.up_err_r = 1'b0;
      force dut.u_exec.g_counter.up_valid_r = 1'b1;
      $display("%s: update stage starts with a line whose step breaks its checks", NAME);
      repeat (2) @(posedge clk);
      release dut.u_exec.g_counter.up_line_r;
      release dut.u_exec.g_counter.up_op_r;
      release dut.u_exec.g_counter.up_err_r;
      release dut.u_exec.g_counter.up_valid_r;
      $display("%s: update stage released in reset at %0t", NAME, $time);
    end
  end

  initial begin
    int max_line;
    cfg = '0;
    cfg.meta_base = META_BASE;
    flush_valid = 1'b0;
    inv_valid = 1'b0;
    inv_first = '0;
    inv_pages = '0;
    edge_valid = 1'b0;
    edge_req = '0;
    rst_n = 1'b0;

    // Pick the lines, each one distinct
    for (int i = 0; i < NUM_LINES; i++) begin
      ctr_idx_t index;
      if (STREAM || SPLIT != 0 || SWEEP_FILL || OPEN_CLEAR) index = ctr_idx_t'(i);
      else if (ONE_SET) index = ctr_idx_t'((i < SET_LINES) ? i * SETS + 1 : (i - SET_LINES) * SETS + 2);
      else begin
        bit taken;
        do begin
          index = ctr_idx_t'($urandom_range(LINE_SPAN - 1));
          taken = 1'b0;
          for (int k = 0; k < i; k++) if (lines[k] == index) taken = 1'b1;
        end while (taken);
      end
      lines[i] = index;
    end
    if (EDGE || FORMAT || PAGES) lines.sort();

    // The window ends on the first page of the highest line, so that line's other page lies outside
    max_line = 0;
    foreach (lines[i]) if (int'(lines[i]) > max_line) max_line = int'(lines[i]);
    win_pages = WIN_PAGES_W'(2 * max_line + 1);
    cfg.win_pages = win_pages;

    // Seed lines, DRAM and tree with one consistent image
    for (int i = 0; i < NUM_LINES; i++) begin
      tampered[lines[i]] = (i >= 1 && i <= TAMPER_LINES);
      load_line(lines[i], random_line(!in_window(page_of(lines[i], 1'b1)), BASE_LOW, BASE_HIGH,
                                      WRITTEN_PCT, EXT_MAX));
      sweep[page_of(lines[i], 1'b0)] = $urandom_range(LINES_PER_PAGE - 1);
      sweep[page_of(lines[i], 1'b1)] = $urandom_range(LINES_PER_PAGE - 1);
    end
    foreach (tag_busy[t]) begin
      tag_busy[t]  = 1'b0;
      tag_retry[t] = 1'b0;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: reset released, %0d counter lines over %0d sets, window of %0d pages", NAME,
             NUM_LINES, SETS, win_pages);

    if (ONE_SET) one_set_pressure();
    if (STREAM) page_stream(37);
    if (PAGES) pages_phase();
    if (FORMAT) format_phase();
    if (EDGE) edge_phase();
    if (SPLIT == 1) split_join();
    if (SPLIT == 2) split_two_misses();
    if (SPLIT == 3) split_hit_fill();
    if (SWEEP_FILL) sweep_fill();
    if (OPEN_CLEAR) open_clear();
    run_traffic("traffic");
    flush_and_check("first flush");

    // Drop the lines inside a region from an odd page to an odd end, give them a new
    // image as initialization would, rewrite both edge pages, and run again
    if (INVALIDATE) begin
      int first;
      int count;
      first = 1;
      count = 2 * (max_line / 2) + 1 - first;
      invalidate(page_idx_t'(first), count);
      reimage_inside(first, count);
      $display("%s: invalidated pages %0h to %0h", NAME, first, first + count - 1);
      if (model.exists(0)) edge_send(page_idx_t'(first), 6'h11, 55'h50_0000, 1'b0, "low edge page");
      if (model.exists(ctr_idx_t'((first + count - 1) / 2)))
        edge_send(page_idx_t'(first + count - 1), 6'h12, 55'h50_0001, 1'b0, "high edge page");
      issued = 0;
      run_traffic("after invalidate");
      flush_and_check("second flush");
    end

    // Reset in the middle of read traffic, with a request waiting as reset ends
    if (RESET_MID) begin
      inc_pct = 0;
      issued = 0;
      traffic_on = 1'b1;
      repeat (300) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      traffic_on = 1'b0;
      $display("%s: reset asserted with %0d requests open", NAME, accepted - answered);
      repeat (4) @(negedge clk);
      foreach (tag_busy[t]) begin
        if (tag_busy[t]) answered++;
        tag_busy[t]  = 1'b0;
        tag_retry[t] = 1'b0;
      end
      foreach (page_order[page]) begin
        page_order[page] = {};
        owed[page] = {};
      end
      hits = 0;
      misses = 0;
      accepted = 0;
      answered = 0;
      req.tag = '0;
      req.op = CTR_OP_READ;
      req.page = page_of(lines[0], 1'b0);
      req.line = '0;
      req.key_id = model[lines[0]].entry[0].key_id;
      tag_busy[0] = 1'b1;
      by_tag[0].seq = seq_next++;
      by_tag[0].round = 0;
      req_valid = 1'b1;
      rst_n = 1'b1;
      $display("%s: reset released with a request waiting", NAME);
      inc_pct = INC_PCT;
      issued  = 0;
      run_traffic("after reset");
      flush_and_check("third flush");
    end

    // Final accounting
    if (races < MIN_RACES)
      fail($sformatf("only %0d requests met their line's write-back or update walk", races));
    repeat (20) @(posedge clk);
    if (hits + misses != accepted)
      fail($sformatf("statistics count %0d, accepted %0d", hits + misses, accepted));
    if (fatal_seen != fatal_expected)
      fail($sformatf("fatal events %0d, expected %0d", fatal_seen, fatal_expected));
    check_stats("end");
    if (reenc_seen.size() != reenc_expect.size()) begin
      fail($sformatf(
           "re-encryption requests %0d, overflows %0d", reenc_seen.size(), reenc_expect.size()));
    end else begin
      foreach (reenc_seen[i]) begin
        bit found;
        found = 1'b0;
        foreach (reenc_expect[j]) if (reenc_expect[j] == reenc_seen[i]) found = 1'b1;
        if (!found)
          fail($sformatf("re-encryption request for page %0h has a wrong page copy",
                         reenc_seen[i].page));
      end
    end
    $display(
        "%s: %0d answered, %0d hits, %0d misses, %0d busy (%0d spilled), %0d key mismatches, %0d errors, %0d overflows, %0d fatal, %0d refetch races",
        NAME, answered, hits, misses, busy_answers, spill_answers, key_answers, error_answers,
        overflows, fatal_seen, races);
    $display("%s: steps by cause: limit %0d, entries full %0d, rebases %0d, pages made uneven %0d",
             NAME, want_limit, want_full, want_rebase, want_uneven);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

// Default geometry, light traffic
module tb_ctr_basic;
  tb_ctr_env #(
      .NAME("ctr_basic"),
      .SETS(64),
      .WAYS(8),
      .MSHRS(16),
      .WAITERS(32),
      .WB_ENTRIES(4),
      .NUM_LINES(48),
      .LINE_SPAN(4096),
      .NUM_REQS(3000),
      .SWEEP_PCT(50)
  ) env ();
endmodule

// Tiny cache: evictions, refetch races, full MSHRs and waiter lists
module tb_ctr_evict;
  tb_ctr_env #(
      .NAME("ctr_evict"),
      .NUM_LINES(24),
      .LINE_SPAN(64),
      .NUM_REQS(4000),
      .SWEEP_PCT(30),
      .DRAM_LAT(40),
      .WALK_LAT(60)
  ) env ();
endmodule

// Bases near the top: overflow, busy pages and owed retries, a record for every page
module tb_ctr_overflow;
  tb_ctr_env #(
      .NAME("ctr_overflow"),
      .BUSY_PAGES(6),
      .NUM_LINES(3),
      .LINE_SPAN(16),
      .NUM_REQS(3000),
      .BASE_LOW(118),
      .BASE_HIGH(127),
      .WRITTEN_PCT(70),
      .SWEEP_PCT(60),
      .INC_PCT(60),
      .REENC_LAT(60)
  ) env ();
endmodule

// Overflow with two page records, so the spill record takes the rest
module tb_ctr_spill;
  tb_ctr_env #(
      .NAME("ctr_spill"),
      .BUSY_PAGES(2),
      .NUM_LINES(4),
      .LINE_SPAN(16),
      .NUM_REQS(3000),
      .BASE_LOW(120),
      .BASE_HIGH(127),
      .INC_PCT(60),
      .REENC_LAT(80)
  ) env ();
endmodule

// Slow update walks and fast write-backs, so refetches meet their own eviction
module tb_ctr_race;
  tb_ctr_env #(
      .NAME("ctr_race"),
      .SETS(2),
      .NUM_LINES(6),
      .LINE_SPAN(16),
      .NUM_REQS(2000),
      .DRAM_LAT(3),
      .WALK_LAT(200),
      .MIN_RACES(20)
  ) env ();
endmodule

// Reset in the middle of traffic, then traffic again
module tb_ctr_reset;
  tb_ctr_env #(
      .NAME("ctr_reset"),
      .NUM_LINES(16),
      .LINE_SPAN(64),
      .NUM_REQS(1500),
      .RESET_MID(1'b1)
  ) env ();
endmodule

// Downstream errors, retries, a line whose write-back always fails, failed verifies
module tb_ctr_errors;
  tb_ctr_env #(
      .NAME("ctr_errors"),
      .NUM_LINES(20),
      .LINE_SPAN(64),
      .NUM_REQS(3000),
      .RD_ERR_PCT(10),
      .WR_ERR_PCT(25),
      .TAMPER_LINES(2),
      .FATAL_LINE(1'b1)
  ) env ();
endmodule

// Key mismatches, then invalidate a region with edge lines and reuse it with new lines
module tb_ctr_keys_inv;
  tb_ctr_env #(
      .NAME("ctr_keys_inv"),
      .NUM_LINES(20),
      .LINE_SPAN(64),
      .NUM_REQS(2000),
      .KEY_ERR_PCT(30),
      .INVALIDATE(1'b1)
  ) env ();
endmodule

// Dirty lines of one set under pressure from newer lines
module tb_ctr_lru;
  tb_ctr_env #(
      .NAME("ctr_lru"),
      .SETS(8),
      .WAYS(8),
      .NUM_LINES(33),
      .NUM_REQS(1500),
      .ONE_SET(1'b1)
  ) env ();
endmodule

// Default geometry, every page of an 8 MiB window incremented in order
module tb_ctr_stream;
  tb_ctr_env #(
      .NAME("ctr_stream"),
      .SETS(64),
      .WAYS(8),
      .MSHRS(16),
      .WAITERS(32),
      .WB_ENTRIES(4),
      .NUM_LINES(1024),
      .NUM_REQS(1000),
      .STREAM(1'b1)
  ) env ();
endmodule

// One page of a line under re-encryption while the other is read and written
module tb_ctr_pages;
  tb_ctr_env #(
      .NAME("ctr_pages"),
      .PAGES(1'b1),
      .BUSY_PAGES(4),
      .NUM_LINES(4),
      .LINE_SPAN(16),
      .NUM_REQS(1500),
      .STALL_PCT(10),
      .REENC_LAT(200)
  ) env ();
endmodule

// Rebases, pages made uneven and both overflow causes, with their statistics
module tb_ctr_format;
  tb_ctr_env #(
      .NAME("ctr_format"),
      .FORMAT(1'b1),
      .SETS(8),
      .WAYS(2),
      .BUSY_PAGES(4),
      .NUM_LINES(6),
      .LINE_SPAN(64),
      .NUM_REQS(3000),
      .BASE_LOW(118),
      .BASE_HIGH(125),
      .WRITTEN_PCT(5),
      .EXT_MAX(3),
      .SWEEP_PCT(96),
      .INC_PCT(80),
      .STALL_PCT(10)
  ) env ();
endmodule

// Edge pages of initialization and an invalidate that keeps edge lines
module tb_ctr_edge;
  tb_ctr_env #(
      .NAME("ctr_edge"),
      .SETS(8),
      .WAYS(2),
      .MSHRS(4),
      .BUSY_PAGES(4),
      .NUM_LINES(10),
      .LINE_SPAN(16),
      .NUM_REQS(1500),
      .EDGE(1'b1)
  ) env ();
endmodule

// Split execute stage: a lookup meets the last waiter of an MSHR
module tb_ctr_split_join;
  tb_ctr_env #(
      .NAME("ctr_split_join"),
      .SPLIT(1),
      .SETS(8),
      .WAYS(2),
      .MSHRS(4),
      .NUM_LINES(32),
      .NUM_REQS(300),
      .STALL_PCT(0),
      .DRAM_LAT(4),
      .WALK_LAT(4)
  ) env ();
endmodule

// Split execute stage: two misses on one line
module tb_ctr_split_two_misses;
  tb_ctr_env #(
      .NAME("ctr_split_two_misses"),
      .SPLIT(2),
      .SETS(8),
      .WAYS(2),
      .MSHRS(4),
      .NUM_LINES(32),
      .NUM_REQS(300),
      .STALL_PCT(0),
      .DRAM_LAT(4),
      .WALK_LAT(4)
  ) env ();
endmodule

// Split execute stage: a hit on a line that a fill evicts
module tb_ctr_split_hit_fill;
  tb_ctr_env #(
      .NAME("ctr_split_hit_fill"),
      .SPLIT(3),
      .SETS(8),
      .WAYS(2),
      .MSHRS(4),
      .NUM_LINES(32),
      .NUM_REQS(300),
      .STALL_PCT(0),
      .DRAM_LAT(4),
      .WALK_LAT(4)
  ) env ();
endmodule

// Drop and flush sweeps passing the set of a fill while it installs
module tb_ctr_sweep_fill;
  tb_ctr_env #(
      .NAME("ctr_sweep_fill"),
      .SWEEP_FILL(1'b1),
      .SETS(2),
      .WAYS(2),
      .MSHRS(4),
      .NUM_LINES(12),
      .NUM_REQS(300),
      .BASE_HIGH(20),
      .EXT_MAX(0),
      .STALL_PCT(0),
      .DRAM_LAT(4),
      .WALK_LAT(4)
  ) env ();
endmodule

// A page outside a drop overflows during the sweep into a record that names a region page
module tb_ctr_busy_open_clear;
  tb_ctr_env #(
      .NAME("ctr_busy_open_clear"),
      .OPEN_CLEAR(1'b1),
      .SETS(64),
      .WAYS(2),
      .MSHRS(4),
      .NUM_LINES(4),
      .NUM_REQS(600),
      .STALL_PCT(0)
  ) env ();
endmodule

// The update stage starts from power-up contents that its step checks reject
module tb_ctr_update_powerup;
  tb_ctr_env #(
      .NAME("ctr_update_powerup"),
      .POWERUP(1'b1),
      .NUM_LINES(8),
      .NUM_REQS(600)
  ) env ();
endmodule
