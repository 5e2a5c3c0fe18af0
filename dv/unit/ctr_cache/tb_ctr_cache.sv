// Counter cache testbench

module tb_ctr_env #(
    parameter string NAME = "ctr",
    parameter int unsigned SETS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned MSHRS = 4,
    parameter int unsigned WAITERS = 8,
    parameter int unsigned WB_ENTRIES = 2,
    parameter int unsigned BUSY_PAGES = 2,
    parameter int unsigned NUM_PAGES = 16,
    parameter int unsigned PAGE_SPAN = 64,
    parameter int unsigned NUM_REQS = 2000,
    parameter int unsigned MINOR_LOW = 0,
    parameter int unsigned MINOR_HIGH = 100,
    parameter int unsigned INC_PCT = 50,
    parameter int unsigned KEY_ERR_PCT = 5,
    parameter int unsigned STALL_PCT = 30,
    parameter int unsigned DRAM_LAT = 20,
    parameter int unsigned WALK_LAT = 30,
    parameter int unsigned REENC_LAT = 40,
    parameter int unsigned RD_ERR_PCT = 0,
    parameter int unsigned WR_ERR_PCT = 0,
    parameter int unsigned TAMPER_PAGES = 0,
    parameter bit FATAL_PAGE = 1'b0,
    parameter bit INVALIDATE = 1'b0,
    parameter bit RESET_MID = 1'b0,
    parameter int unsigned MIN_RACES = 0,
    parameter bit ONE_SET = 1'b0,
    parameter bit STREAM = 1'b0
);
  import ume_pkg::*;

  localparam int unsigned TAGS = 2 ** TRK_TAG_W;
  localparam logic [PAGE_ADDR_W-1:0] META_BASE = 28'h004_0000;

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
  logic changed;
  page_idx_t inv_first;
  logic [WIN_PAGES_W-1:0] inv_pages;
  logic stat_hit, stat_miss, stat_overflow, err_valid;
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
      .o_stat_hit       (stat_hit),
      .o_stat_miss      (stat_miss),
      .o_stat_overflow  (stat_overflow),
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

  // Reference state: the counter block every page must hold
  page_idx_t pages[NUM_PAGES];
  ctr_block_t model[page_idx_t];
  int ovf_count[page_idx_t];
  int done_count[page_idx_t];
  longint done_time[page_idx_t];
  // A failed fill answers every request that joined it, up to the next fetch of the page
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  longint err_until[page_idx_t];
  logic [TRK_TAG_W-1:0] owed[page_idx_t][$];
  bit tampered[page_idx_t];
  bit lost[page_idx_t];
  reenc_req_t reenc_expect[$];
  reenc_req_t reenc_seen[$];

  // DRAM and tree as the walker sees them
  ctr_block_t tree[page_idx_t];
  int wr_inflight[line_addr_t];
  int upd_inflight[page_idx_t];
  int wr_fail_run[line_addr_t];
  int fills_unverified[page_idx_t];
  int write_backs[page_idx_t];
  int fatal_expected = 0;
  int fatal_seen = 0;
  line_addr_t fatal_line;

  function automatic line_addr_t block_line(input page_idx_t page);
    logic [ADDR_W-1:0] addr;
    addr = ctr_block_addr(META_BASE, page);
    return addr[ADDR_W-1:LINE_OFS_W];
  endfunction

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

  // Pick the next request: the oldest retry that may go, else a new one. A retry that
  // was answered busy again waits until every other owed retry has had a turn.
  bit direct_pending = 1'b0;
  ctr_op_e direct_op;
  page_idx_t direct_page;
  int direct_tag;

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
          next.line = LINE_IN_PAGE_W'($urandom_range(LINES_PER_PAGE - 1));
          next.key_id = model[direct_page].key_id;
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
        page = pages[$urandom_range(NUM_PAGES-1)];
        next.tag = TRK_TAG_W'(t);
        next.op = chance(inc_pct) ? CTR_OP_INC : CTR_OP_READ;
        next.page = page;
        next.line = LINE_IN_PAGE_W'($urandom_range(LINES_PER_PAGE - 1));
        next.key_id = chance(KEY_ERR_PCT) ? model[page].key_id ^ KEY_ID_W'($urandom_range(1, 63)) :
            model[page].key_id;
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
      if (upd_inflight[req.page] != 0 || wr_inflight[block_line(req.page)] != 0) races++;
      #0.1 req_valid = 1'b0;
    end
  end

  // Response checker written from the counter cache rules
  always @(negedge clk) rsp_ready <= !chance(STALL_PCT);

  task automatic check_response(input ctr_rsp_t seen);
    pending_t entry;
    page_idx_t page;
    ctr_block_t block;
    bit was_busy;
    entry = by_tag[seen.tag];
    page  = entry.req.page;
    block = model[page];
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
        if (BUSY_PAGES >= NUM_PAGES) begin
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
      if (err_until[page] <= entry.accepted) begin
        fail($sformatf("tag %0d page %0h answered error without a failed fill", seen.tag, page));
      end
      return;
    end

    if (entry.req.key_id != block.key_id) begin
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
    if (entry.req.op != CTR_OP_READ) increments++;
    if (entry.req.op == CTR_OP_READ) begin
      if (seen.major !== block.major || seen.major_old !== block.major
          || seen.minor_old !== block.minor[entry.req.line]
          || seen.minor_new !== block.minor[entry.req.line] || seen.overflow !== 1'b0) begin
        fail($sformatf(
             "tag %0d read page %0h line %0d: expected %0h/%0d seen %0h/%0d/%0d",
             seen.tag,
             page,
             entry.req.line,
             block.major,
             block.minor[entry.req.line],
             seen.major,
             seen.minor_old,
             seen.minor_new
             ));
      end
    end else if (block.minor[entry.req.line] == '1) begin
      reenc_req_t want;
      want.page = page;
      want.old_block = block;
      want.new_major = block.major + 1'b1;
      reenc_expect.push_back(want);
      if (seen.major !== want.new_major || seen.major_old !== block.major
          || seen.minor_old !== 7'd127 || seen.minor_new !== 7'd0 || seen.overflow !== 1'b1) begin
        fail($sformatf("tag %0d overflow page %0h: bad answer", seen.tag, page));
      end
      block.major = want.new_major;
      block.minor = '0;
      model[page] = block;
      ovf_count[page]++;
      overflows++;
    end else begin
      if (seen.major !== block.major || seen.major_old !== block.major
          || seen.minor_old !== block.minor[entry.req.line]
          || seen.minor_new !== block.minor[entry.req.line] + 1'b1 || seen.overflow !== 1'b0) begin
        fail($sformatf(
             "tag %0d increment page %0h line %0d: expected %0h/%0d seen %0h/%0d/%0d",
             seen.tag,
             page,
             entry.req.line,
             block.major,
             block.minor[entry.req.line],
             seen.major,
             seen.minor_old,
             seen.minor_new
             ));
      end
      block.minor[entry.req.line] = block.minor[entry.req.line] + 1'b1;
      model[page] = block;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) check_response(rsp);
    if (rst_n && stat_hit) hits++;
    if (rst_n && stat_miss) misses++;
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
      .fail_write_valid(FATAL_PAGE),
      .fail_write_line (block_line(pages[0])),
      .dn_valid        (dn_valid),
      .dn_ready        (dn_ready),
      .dn              (dn),
      .dn_rsp_valid    (dn_rsp_valid),
      .dn_rsp          (dn_rsp)
  );

  function automatic page_idx_t line_page(input line_addr_t line_addr);
    return page_idx_t'((ADDR_W'({line_addr, 6'd0}) - ctr_block_addr(META_BASE, '0)) >> LINE_OFS_W);
  endfunction

  // Check each request as it is taken
  always @(posedge clk) begin
    if (rst_n && dn_valid && dn_ready) begin
      page_idx_t page;
      page = line_page(dn.line_addr);
      if (dn.cls == DN_META_WR) begin
        write_backs[page]++;
        wr_inflight[dn.line_addr]++;
        if (dn.strb !== '1) fail("write-back without full strobes");
      end else if (dn.cls == DN_META_RD) begin
        if (wr_inflight[dn.line_addr] != 0)
          fail($sformatf("page %0h fetched before its write-back was acknowledged", page));
        if (upd_inflight[page] != 0)
          fail($sformatf("page %0h fetched before its update walk answered", page));
        if (err_until[page] == NEVER) err_until[page] = $time;
      end else begin
        fail("data class on the counter cache port");
      end
    end
  end

  // Follow failed writes and fills as they are answered
  always @(u_dram.taken) begin
    line_addr_t line_addr;
    page_idx_t page;
    line_addr = u_dram.done_req.line_addr;
    page = line_page(line_addr);
    if (u_dram.done_req.cls == DN_META_WR) begin
      wr_inflight[line_addr]--;
      if (u_dram.done_bad) begin
        wr_fail_run[line_addr]++;
        if (wr_fail_run[line_addr] == DN_RETRIES + 1) begin
          fatal_expected++;
          fatal_line = line_addr;
          wr_fail_run[line_addr] = 0;
          lost[page] = 1'b1;
        end
      end else begin
        wr_fail_run[line_addr] = 0;
      end
    end else if (u_dram.done_bad) begin
      err_until[page] = NEVER;
    end
  end

  always @(u_dram.finished) begin
    if (u_dram.done_req.cls == DN_META_RD && !u_dram.done_bad)
      fills_unverified[line_page(u_dram.done_req.line_addr)]++;
  end

  // Walker model: a verify passes when the block matches the tree
  typedef struct {
    walk_req_t req;
    longint due;
  } walk_job_t;

  walk_job_t walk_jobs[$];

  always @(negedge clk) walk_ready <= !chance(STALL_PCT);

  always @(posedge clk) begin
    if (rst_n && walk_valid && walk_ready) begin
      walk_job_t job;
      job.req = walk;
      job.due = $time + 2 * $urandom_range(1, WALK_LAT);
      if ($isunknown(walk.op) || $isunknown(walk.page) || $isunknown(walk.tag)) begin
        fail("walk request with unknown fields");
      end else if (walk.op == WALK_UPDATE) begin
        if (upd_inflight[walk.page] != 0)
          fail($sformatf("two update walks of page %0h", walk.page));
        upd_inflight[walk.page]++;
      end else if (walk.op == WALK_VERIFY) begin
        if (upd_inflight[walk.page] != 0)
          fail($sformatf("page %0h verified during its update walk", walk.page));

        // Require a fetched block behind every verify walk
        if (!fills_unverified.exists(walk.page) || fills_unverified[walk.page] == 0)
          fail($sformatf("page %0h verified with no fill waiting", walk.page));
        else fills_unverified[walk.page]--;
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
        if (walk_jobs[i].due <= $time && (pick < 0 || $urandom_range(1))) pick = i;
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
          tree[job.req.page] = job.req.block;
          upd_inflight[job.req.page]--;
        end else if (tampered[job.req.page] || lost[job.req.page]) begin
          walk_rsp.fail = 1'b1;
          walk_rsp.level = 3'd1;
          err_until[job.req.page] = NEVER;
        end else if (job.req.block !== tree[job.req.page]) begin
          walk_rsp.fail  = 1'b1;
          walk_rsp.level = 3'd1;
          fail($sformatf("page %0h fetched stale: the walker would report tampering", job.req.page
               ));
        end
        walk_rsp_valid = 1'b1;
      end
    end
  end

  // Re-encryption model: takes the old block, answers done later
  always @(negedge clk) reenc_ready <= !chance(STALL_PCT);

  typedef struct {
    page_idx_t page;
    longint due;
  } done_job_t;

  done_job_t done_jobs[$];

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
      if (done_jobs.size() != 0 && done_jobs[0].due <= $time) begin
        reenc_done = 1'b1;
        reenc_done_page = done_jobs[0].page;
        void'(done_jobs.pop_front());
      end
    end
  end

  // No port may take a transfer during reset
  always @(posedge clk) begin
    if (!rst_n && (req_ready || flush_ready || inv_ready || walk_rsp_ready))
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

  task automatic flush_and_check(input string phase);
    int guard;
    @(negedge clk);
    flush_valid = 1'b1;
    do @(posedge clk); while (!flush_ready);
    @(negedge clk);
    flush_valid = 1'b0;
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
    foreach (pages[i]) begin
      page_idx_t page;
      page = pages[i];
      if (lost[page]) continue;
      if (u_dram.dram[block_line(page)] !== line_t'(model[page])) begin
        fail($sformatf("%s: page %0h in DRAM differs from the model", phase, page));
      end
      if (tree[page] !== model[page]) begin
        fail($sformatf("%s: page %0h in the tree differs from the model", phase, page));
      end
    end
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
  task automatic send(input page_idx_t page, input ctr_op_e op, input bit wait_answer);
    int tag;
    direct_page = page;
    direct_op = op;
    direct_pending = 1'b1;
    while (direct_pending) @(posedge clk);
    tag = direct_tag;
    if (wait_answer) while (tag_busy[tag]) @(posedge clk);
  endtask

  function automatic int written_back(input int first, input int count);
    int total;
    total = 0;
    for (int i = first; i < first + count; i++) if (write_backs[pages[i]] != 0) total++;
    return total;
  endfunction

  // Wait until a number of the given pages have been written back
  task automatic expect_write_backs(input int first, input int count, input int want,
                                    input string what);
    int guard;
    guard = 0;
    while (written_back(first, count) < want && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (written_back(first, count) < want) begin
      fail($sformatf("%s: %0d of %0d dirty blocks written back, %0d expected", what,
                     written_back(first, count), count, want));
    end
  endtask

  // Send to the set under test, then miss once in the next set, so that installs
  // in other sets come between those of the set under test
  localparam int unsigned SET_PAGES = 2 * WAYS + 1;
  int filler = 0;

  task automatic send_set(input int index, input ctr_op_e op);
    send(pages[index], op, 1'b1);
    send(pages[SET_PAGES+filler], CTR_OP_READ, 1'b1);
    filler = (filler + 1) % (NUM_PAGES - SET_PAGES);
  endtask

  // Dirty blocks of one set leave as newer blocks come in, oldest first
  task automatic one_set_pressure();
    write_backs.delete();
    send_set(0, CTR_OP_INC);
    for (int k = 1; k <= WAYS; k++) send_set(k, CTR_OP_READ);
    expect_write_backs(0, 1, 1, "one dirty block");
    $display("%s: dirty page %0h written back after %0d newer blocks", NAME, pages[0], WAYS);

    for (int k = 0; k < WAYS; k++) send_set(WAYS + 1 + k, CTR_OP_INC);
    for (int k = 0; k < WAYS; k++) begin
      send_set(k, CTR_OP_READ);
      expect_write_backs(WAYS + 1, WAYS, k + 1, $sformatf("%0d newer blocks", k + 1));
    end
    $display("%s: %0d of %0d dirty blocks written back under pressure", NAME,
             written_back(WAYS + 1, WAYS), WAYS);
  endtask

  // Increment every page in order, after the one the stream must push out
  task automatic page_stream(input int victim);
    int late;
    write_backs.delete();
    send(pages[victim], CTR_OP_INC, 1'b1);
    for (int i = 0; i < NUM_PAGES; i++) begin
      if (i != victim) send(pages[i], CTR_OP_INC, 1'b0);
    end
    drain("stream");
    repeat (200) @(posedge clk);
    late = 0;
    for (int i = 0; i < NUM_PAGES - SETS * WAYS; i++) begin
      if (write_backs[pages[i]] == 0) begin
        late++;
        if (i == victim || late <= 4)
          fail($sformatf("page %0h never written back though its set saw %0d newer blocks",
                         pages[i], (NUM_PAGES - 1 - i) / SETS));
      end
    end
    if (late > 4) fail($sformatf("%0d more pages never written back", late - 4));
    $display("%s: stream over %0d pages, %0d of the oldest %0d written back", NAME, NUM_PAGES,
             NUM_PAGES - SETS * WAYS - late, NUM_PAGES - SETS * WAYS);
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

  initial begin
    cfg = '0;
    cfg.meta_base = META_BASE;
    flush_valid = 1'b0;
    inv_valid = 1'b0;
    inv_first = '0;
    inv_pages = '0;
    rst_n = 1'b0;

    // Seed pages, DRAM and tree with one consistent image
    for (int i = 0; i < NUM_PAGES; i++) begin
      page_idx_t  page;
      ctr_block_t block;
      if (STREAM) page = page_idx_t'(i);
      else if (ONE_SET) page = page_idx_t'((i < SET_PAGES) ? i * SETS + 1 : (i - SET_PAGES) * SETS + 2);
      else do page = page_idx_t'($urandom_range(PAGE_SPAN - 1)); while (model.exists(page));
      pages[i] = page;
      block.major = {23'd0, $urandom};
      block.key_id = KEY_ID_W'($urandom);
      block.reserved = '0;
      for (int l = 0; l < LINES_PER_PAGE; l++)
      block.minor[l] = MINOR_W'($urandom_range(MINOR_LOW, MINOR_HIGH));
      model[page] = block;
      tree[page] = block;
      u_dram.dram[block_line(page)] = block;
      ovf_count[page] = 0;
      done_count[page] = 0;
      done_time[page] = -1;
      err_until[page] = -1;
      tampered[page] = (i >= 1 && i <= TAMPER_PAGES);
      lost[page] = 1'b0;
      upd_inflight[page] = 0;
      wr_inflight[block_line(page)] = 0;
      wr_fail_run[block_line(page)] = 0;
      owed[page] = {};
      page_order[page] = {};
    end
    foreach (tag_busy[t]) begin
      tag_busy[t]  = 1'b0;
      tag_retry[t] = 1'b0;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: reset released, %0d pages over %0d sets", NAME, NUM_PAGES, SETS);

    if (ONE_SET) one_set_pressure();
    if (STREAM) page_stream(37);
    run_traffic("traffic");
    flush_and_check("first flush");

    // Drop half of the pages, give them a new image as initialization would, and run again
    if (INVALIDATE) begin
      int guard;
      @(negedge clk);
      inv_first = '0;
      inv_pages = WIN_PAGES_W'(PAGE_SPAN / 2);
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
      foreach (pages[i]) begin
        if (pages[i] < PAGE_SPAN / 2) begin
          ctr_block_t block;
          block = model[pages[i]];
          block.major = block.major + 55'd1000;
          block.key_id = block.key_id + 1'b1;
          block.minor = '0;
          model[pages[i]] = block;
          tree[pages[i]] = block;
          u_dram.dram[block_line(pages[i])] = block;
        end
      end
      $display("%s: invalidated pages below %0h", NAME, PAGE_SPAN / 2);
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
      foreach (pages[i]) begin
        page_order[pages[i]] = {};
        owed[pages[i]] = {};
      end
      hits = 0;
      misses = 0;
      accepted = 0;
      answered = 0;
      req.tag = '0;
      req.op = CTR_OP_READ;
      req.page = pages[0];
      req.line = '0;
      req.key_id = model[pages[0]].key_id;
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
      fail($sformatf("only %0d requests met their block's write-back or update walk", races));
    repeat (20) @(posedge clk);
    if (hits + misses != accepted)
      fail($sformatf("statistics count %0d, accepted %0d", hits + misses, accepted));
    if (fatal_seen != fatal_expected)
      fail($sformatf("fatal events %0d, expected %0d", fatal_seen, fatal_expected));
    if (reenc_seen.size() != reenc_expect.size()) begin
      fail($sformatf(
           "re-encryption requests %0d, overflows %0d", reenc_seen.size(), reenc_expect.size()));
    end else begin
      foreach (reenc_seen[i]) begin
        bit found;
        found = 1'b0;
        foreach (reenc_expect[j]) if (reenc_expect[j] == reenc_seen[i]) found = 1'b1;
        if (!found)
          fail($sformatf("re-encryption request for page %0h has a wrong block", reenc_seen[i].page
               ));
      end
    end
    $display(
        "%s: %0d answered, %0d hits, %0d misses, %0d busy (%0d spilled), %0d key mismatches, %0d errors, %0d overflows, %0d fatal, %0d refetch races",
        NAME, answered, hits, misses, busy_answers, spill_answers, key_answers, error_answers,
        overflows, fatal_seen, races);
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
      .NUM_PAGES(48),
      .PAGE_SPAN(4096),
      .NUM_REQS(3000)
  ) env ();
endmodule

// Tiny cache: evictions, refetch races, full MSHRs and waiter lists
module tb_ctr_evict;
  tb_ctr_env #(
      .NAME("ctr_evict"),
      .NUM_PAGES(24),
      .PAGE_SPAN(64),
      .NUM_REQS(4000),
      .DRAM_LAT(40),
      .WALK_LAT(60)
  ) env ();
endmodule

// Minors near the top: overflow, busy pages and owed retries, a record for every page
module tb_ctr_overflow;
  tb_ctr_env #(
      .NAME("ctr_overflow"),
      .BUSY_PAGES(6),
      .NUM_PAGES(6),
      .PAGE_SPAN(32),
      .NUM_REQS(3000),
      .MINOR_LOW(118),
      .MINOR_HIGH(127),
      .INC_PCT(60),
      .REENC_LAT(60)
  ) env ();
endmodule

// Overflow with two page records, so the spill record takes the rest
module tb_ctr_spill;
  tb_ctr_env #(
      .NAME("ctr_spill"),
      .BUSY_PAGES(2),
      .NUM_PAGES(8),
      .PAGE_SPAN(32),
      .NUM_REQS(3000),
      .MINOR_LOW(120),
      .MINOR_HIGH(127),
      .INC_PCT(60),
      .REENC_LAT(80)
  ) env ();
endmodule

// Slow update walks and fast write-backs, so refetches meet their own eviction
module tb_ctr_race;
  tb_ctr_env #(
      .NAME("ctr_race"),
      .SETS(2),
      .NUM_PAGES(6),
      .PAGE_SPAN(16),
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
      .NUM_PAGES(16),
      .PAGE_SPAN(64),
      .NUM_REQS(1500),
      .RESET_MID(1'b1)
  ) env ();
endmodule

// Downstream errors, retries, a page whose write-back always fails, failed verifies
module tb_ctr_errors;
  tb_ctr_env #(
      .NAME("ctr_errors"),
      .NUM_PAGES(20),
      .PAGE_SPAN(64),
      .NUM_REQS(3000),
      .RD_ERR_PCT(10),
      .WR_ERR_PCT(25),
      .TAMPER_PAGES(2),
      .FATAL_PAGE(1'b1)
  ) env ();
endmodule

// Key mismatches, then invalidate a range and reuse it with new blocks
module tb_ctr_keys_inv;
  tb_ctr_env #(
      .NAME("ctr_keys_inv"),
      .NUM_PAGES(20),
      .PAGE_SPAN(64),
      .NUM_REQS(2000),
      .KEY_ERR_PCT(30),
      .INVALIDATE(1'b1)
  ) env ();
endmodule

// Dirty blocks of one set under pressure from newer blocks
module tb_ctr_lru;
  tb_ctr_env #(
      .NAME("ctr_lru"),
      .SETS(8),
      .WAYS(8),
      .NUM_PAGES(33),
      .NUM_REQS(1500),
      .ONE_SET(1'b1)
  ) env ();
endmodule

// Default geometry, every page of a 4 MiB window incremented in order
module tb_ctr_stream;
  tb_ctr_env #(
      .NAME("ctr_stream"),
      .SETS(64),
      .WAYS(8),
      .MSHRS(16),
      .WAITERS(32),
      .WB_ENTRIES(4),
      .NUM_PAGES(1024),
      .NUM_REQS(1000),
      .STREAM(1'b1)
  ) env ();
endmodule
