// MAC cache testbench

module tb_mac_env #(
    parameter string NAME = "mac",
    parameter int unsigned SETS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned MSHRS = 4,
    parameter int unsigned WAITERS = 8,
    parameter int unsigned WB_ENTRIES = 2,
    parameter int unsigned NUM_LINES = 24,
    parameter int unsigned NUM_REQS = 3000,
    parameter int unsigned WRITE_PCT = 50,
    parameter int unsigned RE_PCT = 30,
    parameter int unsigned STALL_PCT = 30,
    parameter int unsigned DRAM_LAT = 20,
    parameter int unsigned RD_ERR_PCT = 0,
    parameter int unsigned WR_ERR_PCT = 0,
    parameter bit FATAL_LINE = 1'b0,
    parameter bit INVALIDATE = 1'b0,
    parameter bit RESET_MID = 1'b0,
    parameter bit STREAM = 1'b0,
    parameter bit SWEEP_FILL = 1'b0,
    parameter int unsigned ERR_BEAT = 0,
    parameter bit FILL_ERROR_WRITE = 1'b0,
    parameter bit FILL_ERROR_RETRY = 1'b0
);
  import ume_pkg::*;

  localparam int unsigned TAGS = 2 ** TRK_TAG_W;
  localparam int unsigned MLINE_W = WIN_LINE_W - 3;
  localparam logic [PAGE_ADDR_W-1:0] META_BASE = 28'h004_0000;

  typedef logic [MLINE_W-1:0] mline_t;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  cfg_t cfg;
  logic [1:0] req_valid, req_ready, rsp_valid, rsp_ready;
  mac_req_t [1:0] req;
  mac_rsp_t [1:0] rsp;
  logic dn_valid, dn_ready, dn_rsp_valid;
  dn_req_t dn;
  dn_rsp_t dn_rsp;
  logic flush_valid, flush_ready, flush_done;
  logic inv_valid, inv_ready, inv_done;
  page_idx_t inv_first;
  logic [WIN_PAGES_W-1:0] inv_pages;
  logic stat_hit, stat_miss, err_valid;
  err_evt_t err;

  ume_mac_cache #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .MSHRS     (MSHRS),
      .WAITERS   (WAITERS),
      .WB_ENTRIES(WB_ENTRIES)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_trk_req_valid (req_valid[0]),
      .o_trk_req_ready (req_ready[0]),
      .i_trk_req       (req[0]),
      .o_trk_rsp_valid (rsp_valid[0]),
      .i_trk_rsp_ready (rsp_ready[0]),
      .o_trk_rsp       (rsp[0]),
      .i_re_req_valid  (req_valid[1]),
      .o_re_req_ready  (req_ready[1]),
      .i_re_req        (req[1]),
      .o_re_rsp_valid  (rsp_valid[1]),
      .i_re_rsp_ready  (rsp_ready[1]),
      .o_re_rsp        (rsp[1]),
      .o_dn_valid      (dn_valid),
      .i_dn_ready      (dn_ready),
      .o_dn            (dn),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .i_flush_valid   (flush_valid),
      .o_flush_ready   (flush_ready),
      .o_flush_done    (flush_done),
      .i_inv_valid     (inv_valid),
      .o_inv_ready     (inv_ready),
      .i_inv_first_page(inv_first),
      .i_inv_pages     (inv_pages),
      .o_inv_done      (inv_done),
      .o_stat_hit      (stat_hit),
      .o_stat_miss     (stat_miss),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  function automatic bit chance(input int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("%s: %s", NAME, what);
  endtask

  function automatic line_addr_t dram_line(input mline_t mline);
    return line_addr_t'(mac_line_addr(META_BASE, {mline, 3'd0}) >> LINE_OFS_W);
  endfunction

  function automatic mline_t line_of(input line_addr_t addr);
    return mline_t'((addr - dram_line('0)));
  endfunction

  // The tracker port owns the lower half of the lines, re-encryption the upper half
  function automatic bit tracker_line(input mline_t mline);
    for (int i = 0; i < NUM_LINES / 2; i++) if (lines[i] == mline) return 1'b1;
    return 1'b0;
  endfunction

  // Reference tags, DRAM image and error bookkeeping
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  mline_t lines[NUM_LINES];
  mac_t model[mline_t][8];
  int wr_inflight[line_addr_t];
  int rd_fail_run[line_addr_t];
  int wr_fail_run[line_addr_t];
  longint err_until[mline_t];
  int fails_unanswered[mline_t];
  int line_write_backs[mline_t];
  logic [LINE_BYTES-1:0] line_wb_strb[mline_t];
  int line_fills[mline_t];
  bit lost[mline_t];
  int fatal_expected = 0;
  int fills = 0;
  int failed_fills = 0;
  int write_backs = 0;
  int partial_write_backs = 0;
  int fatal_seen = 0;

  // Each port keeps its own tags and its own half of the lines
  typedef struct {
    mac_req_t req;
    longint   accepted;
  } pending_t;

  pending_t by_tag[2][TAGS];
  bit tag_busy[2][TAGS];
  logic [TRK_TAG_W-1:0] line_order[2][mline_t][$];
  int issued = 0;
  int answered = 0;
  int accepted = 0;
  int hits = 0;
  int misses = 0;
  int read_answers = 0;
  int write_answers = 0;
  int error_answers = 0;
  bit traffic_on = 1'b0;
  int write_pct = WRITE_PCT;

  bit last_error[2][TAGS];
  mac_req_t tag_queue[$];
  bit direct_pending = 1'b0;
  mline_t direct_mline;
  bit direct_write = 1'b1;
  int direct_word = -1;
  int direct_tag;
  bit stream_on = 1'b0;
  mline_t stream_order[$];
  logic [2:0] stream_word[mline_t];

  function automatic bit next_request(input int port, output mac_req_t next);
    if (port == 0 && tag_queue.size() != 0) begin
      next = tag_queue.pop_front();
      tag_busy[0][next.tag] = 1'b1;
      return 1'b1;
    end
    if (port == 0 && direct_pending) begin
      for (int t = 0; t < TAGS; t++) begin
        if (!tag_busy[0][t]) begin
          next.src = MAC_SRC_TRACKER;
          next.tag = TRK_TAG_W'(t);
          next.write = direct_write;
          next.line = {direct_mline, (direct_word < 0) ? 3'($urandom_range(7)) : 3'(direct_word)};
          next.mac = {$urandom, $urandom};
          if (direct_write) stream_word[direct_mline] = next.line[2:0];
          tag_busy[0][t] = 1'b1;
          direct_tag = t;
          direct_pending = 1'b0;
          return 1'b1;
        end
      end
      return 1'b0;
    end
    if (!traffic_on || issued >= NUM_REQS) return 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (!tag_busy[port][t]) begin
        int pick;
        pick = (port == 0) ? $urandom_range(NUM_LINES / 2 - 1) :
            $urandom_range(NUM_LINES / 2, NUM_LINES - 1);
        next.src = (port == 0) ? MAC_SRC_TRACKER : MAC_SRC_REENC;
        next.tag = TRK_TAG_W'(t);
        next.write = chance(write_pct);
        next.line = {lines[pick], 3'($urandom_range(7))};
        next.mac = {$urandom, $urandom};
        tag_busy[port][t] = 1'b1;
        issued++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  for (genvar port = 0; port < 2; port++) begin : g_port
    initial begin
      req_valid[port] = 1'b0;
      req[port] = '0;
      forever begin
        @(negedge clk);
        if (!rst_n) continue;
        if (!req_valid[port] && chance(port == 0 ? 100 - STALL_PCT : RE_PCT)) begin
          mac_req_t next;
          if (next_request(port, next)) begin
            req[port] = next;
            req_valid[port] = 1'b1;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && req_valid[port] && req_ready[port]) begin
        by_tag[port][req[port].tag].req <= req[port];
        by_tag[port][req[port].tag].accepted <= $time;
        line_order[port][req[port].line[WIN_LINE_W-1:3]].push_back(req[port].tag);
        accepted++;
        #0.1 req_valid[port] = 1'b0;
      end
    end

    always @(negedge clk) rsp_ready[port] <= !chance(STALL_PCT);

    always @(posedge clk) begin
      if (rst_n && rsp_valid[port] && rsp_ready[port]) check_response(port, rsp[port]);
    end
  end

  // Answers come in arrival order per line, and a read returns the last written tag
  task automatic check_response(input int port, input mac_rsp_t seen);
    pending_t entry;
    mline_t mline;
    logic [2:0] word;
    entry = by_tag[port][seen.tag];
    mline = entry.req.line[WIN_LINE_W-1:3];
    word  = entry.req.line[2:0];
    if (!tag_busy[port][seen.tag]) begin
      fail($sformatf("port %0d answer for idle tag %0d", port, seen.tag));
      return;
    end
    if (seen.src != entry.req.src)
      fail($sformatf("port %0d tag %0d: wrong source", port, seen.tag));
    if (line_order[port][mline].size() == 0 || line_order[port][mline][0] != seen.tag) begin
      fail($sformatf(
           "line %0h answered out of arrival order (port %0d tag %0d)", mline, port, seen.tag));
      return;
    end
    void'(line_order[port][mline].pop_front());
    tag_busy[port][seen.tag] = 1'b0;
    last_error[port][seen.tag] = seen.error;
    answered++;
    if (seen.error) begin
      error_answers++;
      fails_unanswered[mline] = 0;
      if (err_until[mline] <= entry.accepted) begin
        fail($sformatf("line %0h answered error without a failed fill", mline));
      end
      return;
    end
    if (entry.req.write) begin
      write_answers++;
      model[mline][word] = entry.req.mac;
      if (stream_on) stream_order.push_back(mline);
    end else begin
      read_answers++;
      // A line whose write-back failed for good is stale in DRAM and no longer checked
      if (seen.mac !== model[mline][word] && !lost[mline]) begin
        fail($sformatf(
             "line %0h word %0d: expected %h seen %h", mline, word, model[mline][word], seen.mac));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && stat_hit) hits++;
    if (rst_n && stat_miss) misses++;
  end

  // DRAM with latency, read errors and write errors
  logic fail_read_valid[2];
  line_addr_t fail_read_line[2];

  assign fail_read_valid = '{FATAL_LINE, FATAL_LINE};
  assign fail_read_line = '{dram_line(lines[0]), dram_line(lines[NUM_LINES-1])};

  tb_meta_dram #(
      .STALL_PCT (STALL_PCT),
      .DRAM_LAT  (DRAM_LAT),
      .RD_ERR_PCT(RD_ERR_PCT),
      .WR_ERR_PCT(WR_ERR_PCT),
      .ERR_BEAT  (ERR_BEAT)
  ) u_dram (
      .clk             (clk),
      .rst_n           (rst_n),
      .fail_read_valid (fail_read_valid),
      .fail_read_line  (fail_read_line),
      .fail_write_valid(1'b0),
      .fail_write_line ('0),
      .dn_valid        (dn_valid),
      .dn_ready        (dn_ready),
      .dn              (dn),
      .dn_rsp_valid    (dn_rsp_valid),
      .dn_rsp          (dn_rsp)
  );

  // Write-back strobes come in whole tags, and a stream line carries only the tag it wrote
  task automatic check_strobes(input dn_req_t req);
    mline_t mline;
    logic [LINE_BYTES-1:0] expect_strb;
    mline = line_of(req.line_addr);
    if (req.strb == '0) fail($sformatf("line %0h written back with no strobe", mline));
    for (int w = 0; w < 8; w++) begin
      if (req.strb[8*w+:8] != '0 && req.strb[8*w+:8] != '1)
        fail($sformatf("line %0h written back with part of tag %0d strobed", mline, w));
    end
    if (req.strb != '1) partial_write_backs++;
    if (stream_on && stream_word.exists(mline)) begin
      expect_strb = LINE_BYTES'(8'hff) << (8 * stream_word[mline]);
      if (req.strb != expect_strb)
        fail($sformatf("stream line %0h written back with strobes %h, expected %h", mline,
                       req.strb, expect_strb));
    end
  endtask

  // Check each request as it is taken
  always @(posedge clk) begin
    if (rst_n && dn_valid && dn_ready) begin
      if (dn.cls == DN_META_WR) begin
        wr_inflight[dn.line_addr]++;
        write_backs++;
        line_write_backs[line_of(dn.line_addr)]++;
        line_wb_strb[line_of(dn.line_addr)] = dn.strb;
        check_strobes(dn);
      end else if (dn.cls == DN_META_RD) begin
        if (dn.tag[JOB_W-1]) fail($sformatf("line %0h read for its write-back", dn.line_addr));
        else fills++;
        line_fills[line_of(dn.line_addr)]++;
        if (wr_inflight[dn.line_addr] != 0)
          fail($sformatf("line %0h fetched before its write-back was acknowledged", dn.line_addr));
        if (!dn.tag[JOB_W-1] && err_until[line_of(dn.line_addr)] == NEVER)
          err_until[line_of(dn.line_addr)] = $time;
      end else begin
        fail("data class on the MAC cache port");
      end
    end
  end

  // Follow failed writes and fills as they are answered
  always @(u_dram.taken) begin
    dn_req_t req;
    line_addr_t addr;
    req  = u_dram.done_req;
    addr = req.line_addr;
    if (req.cls == DN_META_WR) begin
      wr_inflight[addr]--;
      if (u_dram.done_bad) begin
        wr_fail_run[addr]++;
        if (wr_fail_run[addr] == DN_RETRIES + 1) begin
          fatal_expected++;
          wr_fail_run[addr]   = 0;
          lost[line_of(addr)] = 1'b1;
        end
      end else begin
        wr_fail_run[addr] = 0;
      end

    // Expect no retry of a failed tracker fill, only error answers to its waiters
    end else if (!req.tag[JOB_W-1] && tracker_line(line_of(addr))) begin
      if (u_dram.done_bad) begin
        failed_fills++;
        fails_unanswered[line_of(addr)]++;
        err_until[line_of(addr)] = NEVER;
      end
    end else if (u_dram.done_bad) begin
      rd_fail_run[addr]++;
      if (rd_fail_run[addr] == DN_RETRIES + 1) begin
        fatal_expected++;
        rd_fail_run[addr] = 0;
        if (!req.tag[JOB_W-1]) err_until[line_of(addr)] = NEVER;
      end
    end else begin
      rd_fail_run[addr] = 0;
    end
  end

  // No port may take a transfer during reset
  always @(posedge clk) begin
    if (!rst_n && (req_ready != '0 || flush_ready || inv_ready)) fail("ready during reset");
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      fatal_seen++;
      if (err.cause != CAUSE_DN_FATAL) fail($sformatf("unexpected error cause %0d", err.cause));
    end
  end

  task automatic dump_state();
    foreach (tag_busy[p, t]) begin
      if (tag_busy[p][t])
        $display("  port %0d tag %0d line %0h waiting", p, t, by_tag[p][t].req.line);
    end
    $display("  %0d downstream jobs open", u_dram.dn_jobs.size());
  endtask

  task automatic drain(input string phase);
    int guard;
    guard = 0;
    while (guard < 100000) begin
      bit idle;
      idle = 1'b1;
      foreach (tag_busy[p, t]) if (tag_busy[p][t]) idle = 1'b0;
      if (idle && req_valid == '0) break;
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) begin
      fail($sformatf("%s: requests never settled", phase));
      dump_state();
    end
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
      $display("%s: %s issued %0d answered %0d (reads %0d, writes %0d, errors %0d)", NAME, phase,
               issued, answered, read_answers, write_answers, error_answers);
    end
    traffic_on = 1'b0;
    drain(phase);
  endtask

  // Write one tag of every line in order, then check that the least recently used
  // lines left. Installs may finish out of request order when a victim waits for the
  // write-back buffer, so the age of a line is taken from the order of its answer,
  // which is its last use.
  task automatic line_stream();
    int late;
    int checked;
    int newer[SETS];
    line_write_backs.delete();
    stream_order.delete();
    stream_on = 1'b1;
    for (int i = 0; i < NUM_LINES; i++) begin
      direct_mline = lines[i];
      direct_pending = 1'b1;
      while (direct_pending) @(posedge clk);
    end
    drain("stream");
    stream_on = 1'b0;
    repeat (200) @(posedge clk);

    // Walk the answers from the newest, counting the newer lines of each set
    late = 0;
    checked = 0;
    foreach (newer[s]) newer[s] = 0;
    for (int i = stream_order.size() - 1; i >= 0; i--) begin
      int set;
      set = int'(stream_order[i]) % SETS;
      if (newer[set] >= WAYS) begin
        checked++;
        if (line_write_backs[stream_order[i]] == 0) begin
          late++;
          if (late <= 4)
            fail($sformatf("line %0h never written back though its set saw %0d newer lines",
                           stream_order[i], newer[set]));
        end
      end
      newer[set]++;
    end
    if (late > 4) fail($sformatf("%0d more lines never written back", late - 4));
    if (stream_order.size() != NUM_LINES)
      fail($sformatf("stream answered %0d of %0d lines", stream_order.size(), NUM_LINES));
    $display("%s: stream over %0d lines, %0d of the oldest %0d written back", NAME, NUM_LINES,
             checked - late, checked);
  endtask

  task automatic flush_and_check(input string phase, input bit quiet = 1'b0);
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
    repeat (4) @(posedge clk);
    foreach (lines[i]) begin
      line_t data;
      if (lost[lines[i]]) continue;
      data = u_dram.dram[dram_line(lines[i])];
      for (int w = 0; w < 8; w++) begin
        if (lanes_to_mac(data[64*w+:64]) !== model[lines[i]][w]) begin
          fail($sformatf("%s: line %0h word %0d in DRAM differs from the model", phase, lines[i], w
               ));
        end
      end
    end
    if (!quiet) $display("%s: %s flushed and checked at %0t", NAME, phase, $time);
  endtask

  // Drop and flush sweeps against the install of a fill in the same set. A sweep holds
  // until the requests taken before it have left, so a read taken ahead of it (the
  // holder) keeps it back, and the fill is a read taken after it. Both fetches are held
  // in DRAM, the fill's is released at a set time and the holder's OFFSET cycles from
  // it. The installer can only meet the first set that a sweep steps, so the fill, the
  // region line it evicts and a kept line all lie in set 0.
  localparam int SWEEP_HOLD = 24;
  localparam int OFFSET_MIN = -20;
  localparam int OFFSET_MAX = 8;

  int probe_set = -1;
  bit meet_drop = 1'b0;
  bit meet_flush = 1'b0;
  bit drop_closed = 1'b0;
  int drop_first = 0;
  int drop_count = 0;

  function automatic bit line_dropped(input mline_t mline);
    return int'(mline >> 3) >= drop_first && int'(mline >> 3) < drop_first + drop_count;
  endfunction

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
        && line_dropped(line_of(dn.line_addr)))
      fail($sformatf("line %0h written back after the drop of its region finished",
                     line_of(dn.line_addr)));
  end

  // Send one request on the tracker port and return once it is taken, or answered
  task automatic send_direct(input mline_t mline, input int word, input bit write,
                             input bit wait_answer);
    direct_mline = mline;
    direct_word = word;
    direct_write = write;
    direct_pending = 1'b1;
    while (direct_pending) @(posedge clk);
    wait (!req_valid[0]);
    if (wait_answer) while (tag_busy[0][direct_tag]) @(posedge clk);
    direct_word = -1;
    direct_write = 1'b1;
  endtask

  // Move the due time of a line's fetch in the DRAM stand-in
  function automatic void set_fetch_due(input mline_t mline, input longint due);
    foreach (u_dram.dn_jobs[i]) begin
      if (u_dram.dn_jobs[i].req.cls == DN_META_RD && u_dram.dn_jobs[i].req.line_addr == dram_line(mline))
        u_dram.dn_jobs[i].due = due;
    end
  endfunction

  // Wait for the fetch of a line and hold it. The stand-in answers two cycles after
  // the request at the earliest, so the next falling edge is in time.
  task automatic hold_fetch(input mline_t mline);
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(dn_valid && dn_ready && dn.cls == DN_META_RD && dn.line_addr == dram_line(mline))
               && guard < 2000);
    if (guard >= 2000) fail($sformatf("line %0h never fetched", mline));
    @(negedge clk);
    set_fetch_due(mline, NEVER);
  endtask

  task automatic start_drop(input int first, input int count);
    inv_first = page_idx_t'(first);
    inv_pages = WIN_PAGES_W'(count);
    inv_valid = 1'b1;
    do @(posedge clk); while (!inv_ready);
    @(negedge clk);
    inv_valid = 1'b0;
  endtask

  task automatic wait_drop(input string what);
    int guard;
    guard = 0;
    while (!inv_done && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    if (!inv_done) fail($sformatf("%s: the drop never finished", what));
  endtask

  task automatic sweep_fill();
    mline_t victim;
    mline_t keeper;
    mline_t incoming;
    mline_t holder;
    int runs;
    int dropped;
    int evicted;
    int drop_meets;
    int flush_meets;
    victim = mline_t'(0);
    keeper = mline_t'(8);
    incoming = mline_t'(16);
    holder = mline_t'(9);
    runs = 0;
    dropped = 0;
    evicted = 0;
    drop_meets = 0;
    flush_meets = 0;
    probe_set = -1;

    for (int drop = 1; drop >= 0; drop--) begin
      for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) begin
        string run;
        int errors_before;
        longint release_time;
        int fetched[mline_t];
        int guard;
        int count;
        run = $sformatf("sweep fill, %s, offset %0d", drop ? "drop" : "flush", offset);
        errors_before = errors;

        // Start from an empty cache, then write a tag of a region line in each set and
        // of the kept line, so that the region line is the least recently used of set 0
        flush_and_check(run, 1'b1);
        drop_first = 0;
        drop_count = 32;
        @(negedge clk);
        start_drop(drop_first, drop_count);
        wait_drop(run);
        for (int s = 0; s < SETS; s++) send_direct(mline_t'(s), 3, 1'b1, 1'b1);
        send_direct(keeper, 5, 1'b1, 1'b1);
        line_write_backs.delete();
        foreach (lines[i]) fetched[lines[i]] = line_fills.exists(lines[i]) ? line_fills[lines[i]] : 0;

        // Hold the holder's fetch, start the sweep behind it, then miss on the incoming line
        send_direct(holder, 0, 1'b0, 1'b0);
        hold_fetch(holder);
        drop_first = 0;
        drop_count = 1;
        if (drop) begin
          start_drop(drop_first, drop_count);
        end else begin
          flush_valid = 1'b1;
          repeat (2) @(posedge clk);
        end
        send_direct(incoming, 2, 1'b0, 1'b0);
        hold_fetch(incoming);
        probe_set = 0;
        meet_drop = 1'b0;
        meet_flush = 1'b0;

        // Release the fill, and the holder OFFSET cycles from it
        @(negedge clk);
        release_time = $time + 2 * longint'(SWEEP_HOLD);
        set_fetch_due(incoming, release_time);
        set_fetch_due(holder, release_time + 2 * longint'(offset));
        if (drop) begin
          wait_drop(run);
          drop_closed = 1'b1;
          for (int s = 0; s < SETS; s++) begin
            if (wr_inflight[dram_line(mline_t'(s))] != 0)
              fail($sformatf("%s: write-back of line %0h still open as the drop finished", run, s));
          end

          // Give the region new tags in DRAM, as initialization would
          foreach (lines[i]) begin
            if (line_dropped(lines[i])) begin
              line_t data;
              for (int w = 0; w < 8; w++) begin
                model[lines[i]][w] = {$urandom, $urandom};
                data[64*w+:64] = mac_to_lanes(model[lines[i]][w]);
              end
              u_dram.dram[dram_line(lines[i])] = data;
            end
          end
        end else begin
          do @(posedge clk); while (!flush_ready);
          @(negedge clk);
          flush_valid = 1'b0;
          guard = 0;
          while (!flush_done && guard < 10000) begin
            @(posedge clk);
            guard++;
          end
          if (!flush_done) fail($sformatf("%s: the flush never finished", run));
        end
        drain(run);
        probe_set = -1;
        runs++;
        drop_meets += meet_drop;
        flush_meets += meet_flush;

        // Check the write-backs: a dropped line at most once and a flushed one exactly once
        for (int s = 0; s < SETS; s++) begin
          count = line_write_backs.exists(mline_t'(s)) ? line_write_backs[mline_t'(s)] : 0;
          if (drop && s == int'(victim) && count > 1)
            fail($sformatf("%s: dropped line %0h written back %0d times", run, s, count));
          if (drop && s != int'(victim) && count != 0)
            fail($sformatf("%s: dropped line %0h written back", run, s));
          if (!drop && count != 1)
            fail($sformatf("%s: dirty line %0h written back %0d times by the flush", run, s, count));
        end
        if (drop) begin
          if (line_write_backs.exists(victim) && line_write_backs[victim] != 0) evicted++;
          else dropped++;
        end
        count = line_write_backs.exists(keeper) ? line_write_backs[keeper] : 0;
        if (count != int'(!drop))
          fail($sformatf("%s: kept line %0h written back %0d times", run, keeper, count));
        if (line_write_backs.exists(incoming) || line_write_backs.exists(holder))
          fail($sformatf("%s: a clean line was written back", run));

        // Read every line. The kept, incoming and holder lines stay cached, and a dropped
        // line and the fill's victim are fetched again.
        send_direct(keeper, 5, 1'b0, 1'b1);
        send_direct(incoming, 2, 1'b0, 1'b1);
        send_direct(holder, 0, 1'b0, 1'b1);
        if (line_fills[keeper] != fetched[keeper])
          fail($sformatf("%s: kept line %0h left the cache", run, keeper));
        if (line_fills[incoming] != fetched[incoming] + 1 || line_fills[holder] != fetched[holder] + 1)
          fail($sformatf("%s: incoming or holder line fetched more than once", run));
        for (int s = 0; s < SETS; s++) send_direct(mline_t'(s), 3, 1'b0, 1'b1);
        for (int s = 0; s < SETS; s++) begin
          count = line_fills.exists(mline_t'(s)) ? line_fills[mline_t'(s)] : 0;
          if ((drop || s == int'(victim)) && count != fetched[mline_t'(s)] + 1)
            fail($sformatf("%s: line %0h fetched %0d times after it left the cache", run, s,
                           count - fetched[mline_t'(s)]));
          if (!drop && s != int'(victim) && count != fetched[mline_t'(s)])
            fail($sformatf("%s: flushed line %0h left the cache", run, s));
        end
        drop_closed = 1'b0;
        if (errors != errors_before) $display("%s: %s failed", NAME, run);
      end
      $display("%s: sweep fill, %s done at %0t, %0d runs", NAME, drop ? "drop" : "flush", $time,
               runs);
    end
    $display("%s: sweep fill, region line evicted ahead of the drop %0d times and dropped %0d times, installer met by the drop %0d times and by the flush %0d times",
             NAME, evicted, dropped, drop_meets, flush_meets);
    if (evicted == 0 || dropped == 0) fail("sweep fill: the drop did not reach both outcomes");
    if (drop_meets == 0) fail("sweep fill: the drop never reached the fill's set during its install");
    if (flush_meets == 0) fail("sweep fill: the flush never reached the fill's set during its install");
    flush_and_check("sweep fill");
  endtask

  // Tracker tags: the top bit marks a write entry, the next one an old tag
  localparam logic [TRK_TAG_W-1:0] WRITE_TAG = TRK_TAG_W'(1) << (TRK_TAG_W - 1);
  localparam logic [TRK_TAG_W-1:0] OLD_TAG = WRITE_TAG | (TRK_TAG_W'(1) << (TRK_TAG_W - 2));

  // Queue one tracker request with a chosen tag and return once it is taken
  task automatic send_tag(input mline_t mline, input int word, input bit write,
                          input logic [TRK_TAG_W-1:0] tag, input mac_t mac);
    mac_req_t next;
    next.src = MAC_SRC_TRACKER;
    next.tag = tag;
    next.write = write;
    next.line = {mline, 3'(word)};
    next.mac = mac;
    while (tag_busy[0][tag]) @(posedge clk);
    tag_queue.push_back(next);
    while (tag_queue.size() != 0) @(posedge clk);
    wait (!req_valid[0]);
  endtask

  task automatic wait_answer(input logic [TRK_TAG_W-1:0] tag, input string what);
    int guard;
    guard = 0;
    while (tag_busy[0][tag] && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    if (tag_busy[0][tag]) fail($sformatf("%s: tag %0d never answered", what, tag));
  endtask

  function automatic int waiters_of(input mline_t mline);
    for (int m = 0; m < MSHRS; m++) begin
      if (dut.mshr_valid[m] && dut.mshr_mline[m] == mline) return int'(dut.mshr_count[m]);
    end
    return 0;
  endfunction

  function automatic int fills_of(input mline_t mline);
    return line_fills.exists(mline) ? line_fills[mline] : 0;
  endfunction

  // A full write's tag joins a fill whose read fails on beat ERR_BEAT. The read that
  // opened the fill gets the error, and the written tag stays in the cache, is written
  // back with its own strobes alone and reads back.
  task automatic fill_error_write();
    string run;
    mline_t mline;
    line_addr_t addr;
    mac_t written;
    int wb_before;
    line_t data;
    run = "fill error, write kept";
    mline = lines[0];
    addr = dram_line(mline);
    written = {$urandom, $urandom};
    $display("%s: %s, line %0h, read fails on beat %0d", NAME, run, mline, ERR_BEAT);

    // Open the fill with a read of tag 0 and hold it, then write tag 1 behind it
    u_dram.fail_reads[addr] = 1;
    send_tag(mline, 0, 1'b0, TRK_TAG_W'(0), '0);
    hold_fetch(mline);
    send_tag(mline, 1, 1'b1, WRITE_TAG, written);
    repeat (8) @(posedge clk);
    if (dut.lk_valid || waiters_of(mline) != 2)
      fail($sformatf("%s: the write did not join the open fill", run));
    $display("%s: write joined the fill, releasing its read at %0t", NAME, $time);

    // Fail the read and check both answers
    @(negedge clk);
    set_fetch_due(mline, $time + 2);
    wait_answer(TRK_TAG_W'(0), run);
    wait_answer(WRITE_TAG, run);
    if (!last_error[0][0])
      fail($sformatf("%s: the read of the failed fill was answered OKAY", run));
    if (last_error[0][WRITE_TAG]) fail($sformatf("%s: the write was answered with an error", run));
    $display("%s: read answered %s, write answered %s", NAME, last_error[0][0] ? "error" : "OKAY",
             last_error[0][WRITE_TAG] ? "error" : "OKAY");

    // Flush, and expect one write-back that strobes the written tag alone
    wb_before = line_write_backs.exists(mline) ? line_write_backs[mline] : 0;
    flush_and_check(run);
    if (!line_write_backs.exists(mline) || line_write_backs[mline] != wb_before + 1) begin
      fail($sformatf("%s: line %0h not written back once by the flush", run, mline));
    end else if (line_wb_strb[mline] != LINE_BYTES'(8'hff) << 8) begin
      fail($sformatf("%s: line %0h written back with strobes %h", run, mline, line_wb_strb[mline]));
    end
    data = u_dram.dram[addr];
    if (lanes_to_mac(data[64+:64]) !== written)
      fail($sformatf("%s: DRAM holds tag %h, expected the written %h", run,
                     lanes_to_mac(data[64+:64]), written));

    // Read both tags back, the read's own through a new fill
    send_tag(mline, 1, 1'b0, TRK_TAG_W'(2), '0);
    wait_answer(TRK_TAG_W'(2), run);
    send_tag(mline, 0, 1'b0, TRK_TAG_W'(3), '0);
    wait_answer(TRK_TAG_W'(3), run);
    if (last_error[0][2] || last_error[0][3]) fail($sformatf("%s: a read back failed", run));
    $display("%s: %s done at %0t", NAME, run, $time);
  endtask

  // Old tags of partial writes wait on one fill whose first read fails. Each is sent
  // again on its error answer, as the tracker does, up to 1 + DN_RETRIES times. The
  // line must be read again and every old tag answered.
  localparam int RETRY_WRITERS = 4;

  task automatic fill_error_retry();
    string run;
    mline_t mline;
    line_addr_t addr;
    int fills_before;
    int tries[RETRY_WRITERS];
    run = "fill error, old tags retried";
    mline = lines[1];
    addr = dram_line(mline);
    fills_before = fills_of(mline);
    $display("%s: %s, line %0h, %0d writers", NAME, run, mline, RETRY_WRITERS);

    // Send the first tries back to back behind one held fill
    u_dram.fail_reads[addr] = 1;
    foreach (tries[i]) tries[i] = 1;
    fork
      hold_fetch(mline);
      for (int i = 0; i < RETRY_WRITERS; i++) begin
        send_tag(mline, 2 * i, 1'b0, OLD_TAG | TRK_TAG_W'(i), '0);
      end
    join
    repeat (8) @(posedge clk);
    if (dut.lk_valid || fills_of(mline) != fills_before + 1 || waiters_of(mline) != RETRY_WRITERS)
      fail($sformatf("%s: the old tags do not wait on one fill", run));
    $display("%s: %0d old tags wait on the fill, releasing its read at %0t", NAME, RETRY_WRITERS,
             $time);
    @(negedge clk);
    set_fetch_due(mline, $time + 2);

    // Retry each old tag on its error answer
    for (int i = 0; i < RETRY_WRITERS; i++) begin
      fork
        automatic int k = i;
        begin
          logic [TRK_TAG_W-1:0] tag;
          tag = OLD_TAG | TRK_TAG_W'(k);
          wait_answer(tag, run);
          while (last_error[0][tag] && tries[k] < 1 + DN_RETRIES) begin
            tries[k]++;
            send_tag(mline, 2 * k, 1'b0, tag, '0);
            wait_answer(tag, run);
          end
          if (last_error[0][tag])
            fail($sformatf("%s: old tag %0d failed all %0d tries", run, k, tries[k]));
        end
      join_none
    end
    wait fork;
    foreach (tries[i]) $display("%s: old tag %0d sent %0d times", NAME, i, tries[i]);
    if (fills_of(mline) != fills_before + 2)
      fail($sformatf("%s: line %0h read %0d times, expected 2", run, mline,
                     fills_of(mline) - fills_before));
    $display("%s: %s done at %0t", NAME, run, $time);
  endtask

  initial begin
    cfg = '0;
    cfg.meta_base = META_BASE;
    flush_valid = 1'b0;
    inv_valid = 1'b0;
    inv_first = '0;
    inv_pages = '0;
    rst_n = 1'b0;

    // Seed lines over a span of pages, with DRAM and model in step
    for (int i = 0; i < NUM_LINES; i++) begin
      mline_t mline;
      line_t data;
      bit taken;
      if (STREAM || SWEEP_FILL) begin
        mline = mline_t'(i);
      end else begin
        do begin
          mline = mline_t'($urandom_range(8 * 64 - 1));
          taken = 1'b0;
          for (int j = 0; j < i; j++) if (lines[j] == mline) taken = 1'b1;
        end while (taken);
      end
      lines[i] = mline;
      for (int w = 0; w < 8; w++) begin
        model[mline][w] = {$urandom, $urandom};
        data[64*w+:64]  = mac_to_lanes(model[mline][w]);
      end
      u_dram.dram[dram_line(mline)] = data;
      wr_inflight[dram_line(mline)] = 0;
      rd_fail_run[dram_line(mline)] = 0;
      wr_fail_run[dram_line(mline)] = 0;
      err_until[mline] = -1;
      lost[mline] = 1'b0;
      line_order[0][mline] = {};
      line_order[1][mline] = {};
    end
    foreach (tag_busy[p, t]) tag_busy[p][t] = 1'b0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: reset released, %0d lines over %0d sets", NAME, NUM_LINES, SETS);

    if (STREAM) line_stream();
    if (SWEEP_FILL) sweep_fill();
    if (FILL_ERROR_WRITE) fill_error_write();
    if (FILL_ERROR_RETRY) fill_error_retry();
    run_traffic("traffic");
    flush_and_check("first flush");

    // Drop the lower pages and give them new tags in DRAM
    if (INVALIDATE) begin
      int guard;
      @(negedge clk);
      inv_first = '0;
      inv_pages = WIN_PAGES_W'(32);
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
      foreach (lines[i]) begin
        if ((lines[i] >> 3) < 32) begin
          line_t data;
          for (int w = 0; w < 8; w++) begin
            model[lines[i]][w] = {$urandom, $urandom};
            data[64*w+:64] = mac_to_lanes(model[lines[i]][w]);
          end
          u_dram.dram[dram_line(lines[i])] = data;
        end
      end
      $display("%s: invalidated pages below 32", NAME);
      issued = 0;
      run_traffic("after invalidate");
      flush_and_check("second flush");
    end

    // Reset in the middle of read traffic, with a request waiting as reset ends
    if (RESET_MID) begin
      write_pct = 0;
      issued = 0;
      traffic_on = 1'b1;
      repeat (300) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      traffic_on = 1'b0;
      $display("%s: reset asserted with %0d requests open", NAME, accepted - answered);
      repeat (4) @(negedge clk);
      foreach (tag_busy[p, t]) tag_busy[p][t] = 1'b0;
      foreach (lines[i]) begin
        line_order[0][lines[i]] = {};
        line_order[1][lines[i]] = {};
      end
      hits = 0;
      misses = 0;
      accepted = 0;
      answered = 0;
      req_valid = '0;
      req[0].src = MAC_SRC_TRACKER;
      req[0].tag = '0;
      req[0].write = 1'b0;
      req[0].line = {lines[0], 3'd0};
      req[0].mac = '0;
      tag_busy[0][0] = 1'b1;
      req_valid[0] = 1'b1;
      rst_n = 1'b1;
      $display("%s: reset released with a request waiting", NAME);
      write_pct = WRITE_PCT;
      issued = 0;
      run_traffic("after reset");
      flush_and_check("third flush");
    end

    repeat (20) @(posedge clk);
    foreach (fails_unanswered[mline]) begin
      if (fails_unanswered[mline] != 0)
        fail($sformatf("line %0h: a failed tracker fill was not answered with an error", mline));
    end
    if (hits + misses != accepted)
      fail($sformatf("statistics count %0d, accepted %0d", hits + misses, accepted));
    if (fatal_seen != fatal_expected)
      fail($sformatf("fatal events %0d, expected %0d", fatal_seen, fatal_expected));
    $display("%s: %0d answered, %0d reads, %0d writes, %0d errors, %0d hits, %0d misses, %0d fatal",
             NAME, answered, read_answers, write_answers, error_answers, hits, misses, fatal_seen);
    $display("%s: %0d fills (%0d failed for the tracker), %0d write-backs, %0d with partial strobes",
             NAME, fills, failed_fills, write_backs, partial_write_backs);

    // Expect partial write-backs once the lines outnumber the cache
    if (NUM_LINES > SETS * WAYS && partial_write_backs == 0)
      fail("no line was written back with partial strobes");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

// Default geometry
module tb_mac_basic;
  tb_mac_env #(
      .NAME("mac_basic"),
      .SETS(32),
      .WAYS(8),
      .MSHRS(8),
      .WAITERS(16),
      .WB_ENTRIES(4),
      .NUM_LINES(128),
      .NUM_REQS(4000)
  ) env ();
endmodule

// Tiny cache: partial lines, write allocation, fetch and merge on read, partial write-backs
module tb_mac_evict;
  tb_mac_env #(
      .NAME("mac_evict"),
      .NUM_LINES(32),
      .NUM_REQS(5000),
      .WRITE_PCT(60),
      .DRAM_LAT(40)
  ) env ();
endmodule

// Fill and write-back errors with retries, one line that never reads
module tb_mac_errors;
  tb_mac_env #(
      .NAME("mac_errors"),
      .NUM_LINES(24),
      .NUM_REQS(3000),
      .RD_ERR_PCT(20),
      .WR_ERR_PCT(20),
      .FATAL_LINE(1'b1)
  ) env ();
endmodule

// Reset in the middle of traffic, then traffic again
module tb_mac_reset;
  tb_mac_env #(
      .NAME("mac_reset"),
      .NUM_LINES(24),
      .NUM_REQS(2000),
      .RESET_MID(1'b1)
  ) env ();
endmodule

// Invalidate a page range and reuse it
module tb_mac_inv;
  tb_mac_env #(
      .NAME("mac_inv"),
      .NUM_LINES(24),
      .NUM_REQS(2000),
      .INVALIDATE(1'b1)
  ) env ();
endmodule

// Default geometry, one tag written in each of 1024 MAC lines in order
module tb_mac_stream;
  tb_mac_env #(
      .NAME("mac_stream"),
      .SETS(32),
      .WAYS(8),
      .MSHRS(8),
      .WAITERS(16),
      .WB_ENTRIES(4),
      .NUM_LINES(1024),
      .NUM_REQS(1000),
      .STREAM(1'b1)
  ) env ();
endmodule

// A full write's tag joins a fill whose read fails on its second beat
module tb_mac_fill_error_write_kept;
  tb_mac_env #(
      .NAME("mac_fill_error_write_kept"),
      .FILL_ERROR_WRITE(1'b1),
      .ERR_BEAT(1),
      .NUM_LINES(24),
      .NUM_REQS(300),
      .STALL_PCT(0)
  ) env ();
endmodule

// Old tags of partial writes retried against a fill whose first read fails
module tb_mac_fill_error_retry;
  tb_mac_env #(
      .NAME("mac_fill_error_retry"),
      .FILL_ERROR_RETRY(1'b1),
      .NUM_LINES(24),
      .NUM_REQS(300),
      .STALL_PCT(0)
  ) env ();
endmodule

// Drop and flush sweeps passing the set of a fill while it installs
module tb_mac_sweep_fill;
  tb_mac_env #(
      .NAME("mac_sweep_fill"),
      .SWEEP_FILL(1'b1),
      .NUM_LINES(24),
      .NUM_REQS(300),
      .STALL_PCT(0),
      .DRAM_LAT(4)
  ) env ();
endmodule
