// Downstream arbiter testbench

module tb_dn_arbiter;
  import ume_pkg::*;

  localparam int unsigned SOURCES = DN_SOURCES;
`ifdef DN_FULL_SIZE
  localparam int unsigned RD_IDS = 64;
  localparam int unsigned WR_IDS = 32;
  localparam int unsigned W_LINES = 4;
  localparam int unsigned CREDITS = 8;
`else
  localparam int unsigned RD_IDS = 16;
  localparam int unsigned WR_IDS = 8;
  localparam int unsigned W_LINES = 2;
  localparam int unsigned CREDITS = 4;
`endif

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  cfg_t cfg;
  logic locked = 1'b0;
  longint lock_cycle = 0;
  int unsigned dropped = 0;
  int unsigned pass_after_lock = 0;
  logic [SOURCES-1:0] req_valid;
  logic [SOURCES-1:0] req_ready;
  dn_req_t [SOURCES-1:0] req;
  logic [SOURCES-1:0] rsp_valid;
  dn_rsp_t [SOURCES-1:0] rsp;
  logic [SOURCES-1:0] rsp_hold = '0;
  logic busy;
  logic stat_rd_line, stat_wr_line;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [M_ID_W-1:0] awid, bid, arid, rid;
  logic [ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [DATA_W-1:0] wdata, rdata;
  logic [STRB_W-1:0] wstrb;
  logic stat_meta_rd, stat_meta_wr;
  logic [1:0] stat_dn_errors;

  ume_dn_arbiter #(
      .SOURCES(SOURCES),
      .RD_IDS (RD_IDS),
      .WR_IDS (WR_IDS),
      .W_LINES(W_LINES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_locked        (locked),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_rsp_hold      (rsp_hold),
      .o_m_awvalid     (awvalid),
      .i_m_awready     (awready),
      .o_m_awid        (awid),
      .o_m_awaddr      (awaddr),
      .o_m_awlen       (awlen),
      .o_m_awsize      (awsize),
      .o_m_awburst     (awburst),
      .o_m_awcache     (awcache),
      .o_m_awprot      (awprot),
      .o_m_wvalid      (wvalid),
      .i_m_wready      (wready),
      .o_m_wdata       (wdata),
      .o_m_wstrb       (wstrb),
      .o_m_wlast       (wlast),
      .i_m_bvalid      (bvalid),
      .o_m_bready      (bready),
      .i_m_bid         (bid),
      .i_m_bresp       (bresp),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (arready),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .o_m_arcache     (arcache),
      .o_m_arprot      (arprot),
      .i_m_rvalid      (rvalid),
      .o_m_rready      (rready),
      .i_m_rid         (rid),
      .i_m_rdata       (rdata),
      .i_m_rresp       (rresp),
      .i_m_rlast       (rlast),
      .o_busy          (busy),
      .o_stat_rd_line  (stat_rd_line),
      .o_stat_wr_line  (stat_wr_line),
      .o_stat_meta_rd  (stat_meta_rd),
      .o_stat_meta_wr  (stat_meta_wr),
      .o_stat_dn_errors(stat_dn_errors)
  );

  // Expected memory contents and responses
  function automatic logic [DATA_W-1:0] read_beat(input line_addr_t line, input bit beat);
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[32*i+:32] = line[31:0] * 32'h9E37_79B1 ^ (32'(i) << 24) ^ (beat ? 32'h5A5A_0000 : 0);
    end
    return value;
  endfunction

  function automatic logic [1:0] resp_for(input line_addr_t line, input bit beat);
    return ((line[7:0] + 8'(beat) * 8'd5) % 13 == 0) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic dn_class_e class_of(input line_addr_t line);
    return dn_class_e'(line[30:29]);
  endfunction

  // Window and metadata region, where the lock stops writes
  function automatic bit guarded(input line_addr_t line);
    logic [PAGE_ADDR_W-1:0] page;
    page = line[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W];
    if (cfg.win_pages == '0) return 1'b0;
    return (page >= cfg.win_base && page < cfg.win_base + PAGE_ADDR_W'(cfg.win_pages)) ||
        (page >= cfg.meta_base && page < cfg.meta_base + PAGE_ADDR_W'(META_SPAN >> PAGE_OFS_W));
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
    if (errors > 100) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  // Traffic settings, changed per phase
  int unsigned req_budget[SOURCES];
  int unsigned class_mask[SOURCES];
  int unsigned valid_pct = 60;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned ar_ready_pct = 70;
  int unsigned lat_min = 1;
  int unsigned lat_max = 40;
  int unsigned hold_pct = 0;
  int unsigned r_pct = 80;
  int unsigned stream_write_pct = 0;
  bit check_data = 1'b1;

  // Answers held back, by kind
  int unsigned r_held = 0;
  int unsigned b_held = 0;
  int unsigned drop_held = 0;

  // Line counts at the port and in the statistics
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned stat_rd_count = 0;
  int unsigned stat_wr_count = 0;

  // Source state
  typedef struct {
    bit read;
    bit dropped;
    line_addr_t line;
    int beats;
    longint taken;
    int unsigned limit;
  } pending_t;

  // Drop answers and their longest wait
  int unsigned drop_answers = 0;
  int unsigned drop_wait_max = 0;

  pending_t pending[SOURCES][int];
  logic [JOB_W-1:0] next_tag[SOURCES];
  int unsigned seq[SOURCES];
  int unsigned sent[SOURCES];
  int unsigned done_count[SOURCES];
  int unsigned grants_by_class[4];
  bit log_grants = 1'b0;
  dn_class_e grant_log[$];
  line_t exp_data[line_addr_t];
  logic [LINE_BYTES-1:0] exp_strb[line_addr_t];

  // Order in which each source's beats and write responses left the port
  typedef struct {
    line_addr_t line;
    bit beat;
  } beat_t;

  beat_t r_order[SOURCES][$];
  line_addr_t b_order[SOURCES][$];

  function automatic int source_of(input line_addr_t line);
    return int'(line[LINE_ADDR_W-1-:3]);
  endfunction

  function automatic int outstanding();
    int total = 0;
    for (int s = 0; s < SOURCES; s++) total += pending[s].size();
    return total;
  endfunction

  function automatic dn_req_t make_request(input int s);
    dn_req_t request;
    dn_class_e cls;
    int unsigned choice[$];
    for (int c = 0; c < 4; c++) if (class_mask[s][c]) choice.push_back(c);
    cls = dn_class_e'(choice[$urandom_range(choice.size()-1)]);
    if (stream_write_pct != 0) begin
      cls = ($urandom_range(99) < stream_write_pct) ? DN_DATA_WR : DN_DATA_RD;
    end
    request.cls = cls;
    request.tag = next_tag[s];
    request.line_addr = {3'(s), 2'(cls), 29'(seq[s])};
    for (int i = 0; i < LINE_BITS / 32; i++) request.data[32*i+:32] = $urandom;
    request.strb = {$urandom, $urandom};
    if (cls == DN_DATA_RD || cls == DN_META_RD) begin
      request.data = '0;
      request.strb = '0;
    end
    return request;
  endfunction

  // Beats and write responses that a source still waits for
  function automatic int unsigned answers_owed(input int s);
    int unsigned owed = 0;
    foreach (pending[s][tag]) begin
      if (pending[s][tag].read) owed += 2 - pending[s][tag].beats;
      else if (!pending[s][tag].dropped) owed++;
    end
    return owed;
  endfunction

  // No request is taken while the arbiter is in reset
  always @(posedge clk) begin
    if (!rst_n && (req_valid & req_ready) != '0) fail("request taken in reset");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
    end else begin
      // Anything accepted and not yet answered keeps the arbiter busy
      if (outstanding() != 0 && !busy) fail("busy low while requests are outstanding");

      for (int s = 0; s < SOURCES; s++) begin
        bit free;
        free = !req_valid[s];

        // Record accepted requests
        if (req_valid[s] && req_ready[s]) begin
          pending_t entry;
          entry.read = (req[s].cls == DN_DATA_RD || req[s].cls == DN_META_RD);
          entry.line = req[s].line_addr;
          entry.beats = 0;
          entry.dropped = locked && !entry.read && guarded(req[s].line_addr);
          entry.taken = cycle;

          // A drop answer waits at most for the answers owed before it and
          // the two beats of a read taken in the next cycle
          entry.limit = answers_owed(s) + 4;
          if (entry.dropped) dropped++;
          if (pending[s].exists(req[s].tag))
            fail($sformatf("source %0d tag %0d reused", s, req[s].tag));
          pending[s][req[s].tag] = entry;
          if (!entry.read) begin
            exp_data[req[s].line_addr] = req[s].data;
            exp_strb[req[s].line_addr] = req[s].strb;
          end
          grants_by_class[req[s].cls]++;
          if (log_grants) grant_log.push_back(req[s].cls);
          next_tag[s] = next_tag[s] + 1'b1;
          seq[s]++;
          sent[s]++;
          free = 1'b1;
        end

        // Offer the next request, holding it until accepted
        if (free) begin
          if (sent[s] < req_budget[s] && pending[s].size() < 200 && $urandom_range(
                  99
              ) < valid_pct) begin
            req_valid[s] <= 1'b1;
            req[s] <= make_request(s);
          end else begin
            req_valid[s] <= 1'b0;
          end
        end

        // Count answers held back for a cycle
        if (rsp_valid[s] && rsp_hold[s]) begin
          if (!rsp[s].write) r_held++;
          else if (pending[s].exists(rsp[s].tag) && pending[s][rsp[s].tag].dropped) drop_held++;
          else b_held++;
        end

        // Check the answers that are let through
        if (rsp_valid[s] && !rsp_hold[s]) begin
          if (!pending[s].exists(rsp[s].tag)) begin
            fail($sformatf("source %0d: response for unknown tag %0d", s, rsp[s].tag));
          end else begin
            pending_t entry;
            entry = pending[s][rsp[s].tag];
            if (rsp[s].write == entry.read) fail($sformatf("source %0d: response kind", s));
            if (entry.read) begin
              if (rsp[s].beat != 1'(entry.beats)) fail($sformatf("source %0d: beat order", s));
              if (check_data && rsp[s].data != read_beat(entry.line, rsp[s].beat))
                fail($sformatf("source %0d: read data of line %h", s, entry.line));
              if (check_data && rsp[s].resp != axi_resp_e'(resp_for(entry.line, rsp[s].beat)))
                fail($sformatf("source %0d: read response of line %h", s, entry.line));
              if (r_order[s].size() == 0 || r_order[s][0].line != entry.line ||
                  r_order[s][0].beat != rsp[s].beat)
                fail($sformatf("source %0d: beat %0d of line %h out of port order", s,
                               rsp[s].beat, entry.line));
              if (r_order[s].size() != 0) void'(r_order[s].pop_front());
              entry.beats++;
              pending[s][rsp[s].tag] = entry;
              if (entry.beats == 2) begin
                pending[s].delete(rsp[s].tag);
                done_count[s]++;
              end
            end else begin
              axi_resp_e expected;
              expected = entry.dropped ? RESP_SLVERR : axi_resp_e'(resp_for(entry.line, 1'b0));
              if ((entry.dropped || check_data) && rsp[s].resp != expected)
                fail($sformatf("source %0d: write response of line %h", s, entry.line));
              if (entry.dropped) begin
                drop_answers++;
                if (cycle - entry.taken > drop_wait_max) drop_wait_max = cycle - entry.taken;
                if (hold_pct == 0 && cycle - entry.taken > entry.limit)
                  fail($sformatf("source %0d: drop answer of line %h after %0d cycles, limit %0d",
                                 s, entry.line, cycle - entry.taken, entry.limit));
              end
              if (!entry.dropped) begin
                if (b_order[s].size() == 0 || b_order[s][0] != entry.line)
                  fail($sformatf("source %0d: write response of line %h out of port order", s,
                                 entry.line));
                if (b_order[s].size() != 0) void'(b_order[s].pop_front());
              end
              pending[s].delete(rsp[s].tag);
              done_count[s]++;
            end
          end
        end
      end
    end
  end

  // Memory controller model
  typedef struct {
    logic [M_ID_W-1:0] id;
    line_addr_t line;
    int beat;
    longint due;
  } rd_job_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_addr_t line;
    logic [1:0] resp;
    longint due;
  } b_job_t;

  rd_job_t rd_jobs[$];
  b_job_t b_jobs[$];
  logic [M_ID_W-1:0] aw_ids[$];
  line_addr_t aw_lines[$];
  logic [DATA_W-1:0] w_beats[$];
  logic [STRB_W-1:0] w_strbs[$];
  logic w_lasts[$];
  bit rd_busy[int];
  bit wr_busy[int];
  int data_rd_open = 0;
  int data_rd_peak = 0;
  line_addr_t r_line;
  line_addr_t b_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      // Record each beat and write response as it leaves the port
      if (rvalid && rready) begin
        beat_t entry;
        entry.line = r_line;
        entry.beat = rlast;
        r_order[source_of(r_line)].push_back(entry);
        if (rlast) begin
          rd_busy.delete(rid);
          if (class_of(r_line) == DN_DATA_RD) data_rd_open--;
        end
      end
      if (bvalid && bready) begin
        b_order[source_of(b_line)].push_back(b_line);
        wr_busy.delete(bid);
      end

      // Address and data acceptance
      if (arvalid && arready) begin
        rd_job_t job;
        ar_count++;
        if (rd_busy.exists(arid)) fail($sformatf("read ID %0d reused in flight", arid));
        rd_busy[arid] = 1'b1;
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 0)
          fail("read burst shape");
        job.id   = arid;
        job.line = araddr[ADDR_W-1:LINE_OFS_W];
        job.beat = 0;
        job.due  = cycle + $urandom_range(lat_max, lat_min);
        rd_jobs.push_back(job);
        if (class_of(job.line) == DN_DATA_RD) begin
          data_rd_open++;
          if (data_rd_open > data_rd_peak) data_rd_peak = data_rd_open;
          if (data_rd_open > int'(RD_IDS - CREDITS)) fail("data reads took reserved credits");
        end
      end
      if (awvalid && awready) begin
        aw_count++;
        if (wr_busy.exists(awid)) fail($sformatf("write ID %0d reused in flight", awid));
        wr_busy[awid] = 1'b1;
        if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 0)
          fail("write burst shape");
        aw_ids.push_back(awid);
        aw_lines.push_back(awaddr[ADDR_W-1:LINE_OFS_W]);
        if (locked && guarded(awaddr[ADDR_W-1:LINE_OFS_W])) begin
          if (cycle > lock_cycle + 8)
            fail($sformatf("write to %h presented after the lock", awaddr));
        end else if (locked) begin
          pass_after_lock++;
        end
      end
      if (wvalid && wready) begin
        w_beats.push_back(wdata);
        w_strbs.push_back(wstrb);
        w_lasts.push_back(wlast);
      end

      // Match write data to addresses in AW order
      if (aw_ids.size() > 0 && w_beats.size() >= 2) begin
        line_addr_t line;
        b_job_t job;
        line   = aw_lines.pop_front();
        job.id = aw_ids.pop_front();
        if (check_data) begin
          if (!exp_data.exists(line)) fail($sformatf("write to unknown line %h", line));
          else begin
            if ({w_beats[1], w_beats[0]} != exp_data[line] || {w_strbs[1], w_strbs[0]} != exp_strb[line])
              fail($sformatf("write data of line %h out of AW order", line));
          end
        end
        if (w_lasts[0] || !w_lasts[1]) fail("wlast");
        repeat (2) begin
          void'(w_beats.pop_front());
          void'(w_strbs.pop_front());
          void'(w_lasts.pop_front());
        end
        job.line = line;
        job.resp = resp_for(line, 1'b0);
        job.due  = cycle + $urandom_range(lat_max, lat_min);
        b_jobs.push_back(job);
      end

      // Read beats from any due job, so IDs finish out of order; a beat that
      // is not taken stays on the port
      if (!rvalid || rready) begin
        automatic int ready_jobs[$];
        rvalid <= 1'b0;
        foreach (rd_jobs[i]) if (rd_jobs[i].due <= cycle) ready_jobs.push_back(i);
        if (ready_jobs.size() > 0 && $urandom_range(99) < r_pct) begin
          automatic int pick;
          pick = ready_jobs[$urandom_range(ready_jobs.size()-1)];
          rvalid <= 1'b1;
          rid <= rd_jobs[pick].id;
          rdata <= read_beat(rd_jobs[pick].line, 1'(rd_jobs[pick].beat));
          rresp <= resp_for(rd_jobs[pick].line, 1'(rd_jobs[pick].beat));
          rlast <= (rd_jobs[pick].beat == 1);
          r_line <= rd_jobs[pick].line;
          if (rd_jobs[pick].beat == 1) begin
            rd_jobs.delete(pick);
          end else begin
            rd_jobs[pick].beat = 1;
          end
        end
      end

      // Write responses in any order
      if (!bvalid || bready) begin
        automatic int ready_jobs[$];
        bvalid <= 1'b0;
        foreach (b_jobs[i]) if (b_jobs[i].due <= cycle) ready_jobs.push_back(i);
        if (ready_jobs.size() > 0 && $urandom_range(99) < 80) begin
          automatic int pick;
          pick = ready_jobs[$urandom_range(ready_jobs.size()-1)];
          bvalid <= 1'b1;
          bid <= b_jobs[pick].id;
          bresp <= b_jobs[pick].resp;
          b_line <= b_jobs[pick].line;
          b_jobs.delete(pick);
        end
      end

      arready <= ($urandom_range(99) < ar_ready_pct);
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  // RREADY drops exactly while a held read beat waits, and BREADY stays high
  always @(posedge clk) begin
    if (rst_n) begin
      bit read_held;
      read_held = 1'b0;
      for (int s = 0; s < SOURCES; s++) begin
        read_held |= rsp_valid[s] && rsp_hold[s] && !rsp[s].write;
      end
      if (rready == read_held) fail($sformatf("RREADY %0d with a held beat %0d", rready, read_held));
      if (!bready) fail("BREADY low outside reset");
      if (stat_rd_line) stat_rd_count++;
      if (stat_wr_line) stat_wr_count++;
    end else if (rready || bready) begin
      fail("R or B ready in reset");
    end
  end

  // Random holds from the response merge, when enabled
  always @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      rsp_hold[s] <= (hold_pct != 0) && ($urandom_range(99) < hold_pct);
    end
  end

  task automatic clear_models();
    for (int s = 0; s < SOURCES; s++) begin
      pending[s].delete();
      sent[s] = 0;
      done_count[s] = 0;
      req_budget[s] = 0;
    end
    rd_jobs.delete();
    b_jobs.delete();
    aw_ids.delete();
    aw_lines.delete();
    w_beats.delete();
    w_strbs.delete();
    w_lasts.delete();
    rd_busy.delete();
    wr_busy.delete();
    data_rd_open = 0;
    for (int s = 0; s < SOURCES; s++) begin
      r_order[s].delete();
      b_order[s].delete();
    end
    ar_count = 0;
    aw_count = 0;
    stat_rd_count = 0;
    stat_wr_count = 0;
  endtask

  task automatic set_budget(input int unsigned count);
    for (int s = 0; s < SOURCES; s++) begin
      sent[s] = 0;
      req_budget[s] = count;
    end
  endtask

  function automatic bit all_done();
    for (int s = 0; s < SOURCES; s++) begin
      if (sent[s] < req_budget[s] || pending[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_until_done(input string phase, input int limit);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail($sformatf("%s: traffic did not finish", phase));
    repeat (5) @(posedge clk);
    $display("tb_dn_arbiter: %s done after %0d cycles", phase, waited);
    check_idle(phase);
  endtask

  // An idle arbiter is not busy, and its statistics count every line at the port
  task automatic check_idle(input string phase);
    if (busy) fail($sformatf("%s: busy after all answers", phase));
    if (stat_rd_count != ar_count || stat_wr_count != aw_count)
      fail($sformatf("%s: statistics give %0d reads and %0d writes, the port %0d and %0d", phase,
                     stat_rd_count, stat_wr_count, ar_count, aw_count));
    for (int s = 0; s < SOURCES; s++) begin
      if (r_order[s].size() != 0 || b_order[s].size() != 0)
        fail($sformatf("%s: source %0d has answers that never arrived", phase, s));
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_models();
    #0.1 rst_n = 1'b1;
  endtask

  task automatic wait_sent(input int source, input int unsigned count);
    int waited = 0;
    while (sent[source] < count && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (sent[source] < count)
      fail($sformatf("source %0d sent only %0d requests", source, sent[source]));
  endtask

  // Compare the first grants with rounds of data_run data and meta_run metadata writes
  task automatic check_grant_pattern(input string what, input int count, input int data_run,
                                     input int meta_run);
    string seen = "";
    bit mismatch = 1'b0;
    if (grant_log.size() < count) fail($sformatf("%s: only %0d grants", what, grant_log.size()));
    for (int i = 0; i < count && i < grant_log.size(); i++) begin
      dn_class_e expected;
      expected = ((i % (data_run + meta_run)) < data_run) ? DN_DATA_WR : DN_META_WR;
      seen = {seen, (grant_log[i] == DN_DATA_WR) ? "D" : (grant_log[i] == DN_META_WR) ? "M" : "?"};
      if (grant_log[i] != expected) mismatch = 1'b1;
    end
    $display("tb_dn_arbiter: %s, grant order %s", what, seen);
    if (mismatch)
      fail($sformatf(
           "%s: grant order %s breaks rounds of %0d and %0d", what, seen, data_run, meta_run));
  endtask

  // Lock with writes to every region, the rest passing
  task automatic run_lock(input string phase, input int unsigned budget);
    cfg.win_base = {3'd2, 2'(DN_DATA_WR), 23'd0};
    cfg.win_pages = 23'h40_0000;
    cfg.meta_base = {3'd3, 2'(DN_META_WR), 23'd0};
    valid_pct = 60;
    aw_ready_pct = 100;
    lat_min = 1;
    lat_max = 20;
    class_mask[0] = 4'b0010;
    class_mask[1] = 4'b0001;
    class_mask[2] = 4'b0010;
    class_mask[3] = 4'b1000;
    class_mask[4] = 4'b1111;
    class_mask[5] = 4'b1111;
    dropped = 0;
    pass_after_lock = 0;
    set_budget(budget);
    repeat (200) @(posedge clk);
    @(negedge clk);
    locked = 1'b1;
    lock_cycle = cycle;
    run_until_done(phase, 200000);
    $display("tb_dn_arbiter: %0d writes dropped, %0d passthrough writes sent after the lock",
             dropped, pass_after_lock);
    if (dropped == 0 || pass_after_lock == 0) fail("lock phase did not drop and pass writes");
    @(negedge clk);
    locked = 1'b0;
    cfg.win_pages = '0;
    aw_ready_pct = 70;
  endtask

  // Drop answers behind a stream of their own source's read beats
  task automatic run_drop_stream(input int unsigned budget);
    cfg.win_base = {3'd2, 2'(DN_DATA_WR), 23'd0};
    cfg.win_pages = 23'h40_0000;
    cfg.meta_base = {3'd3, 2'(DN_META_WR), 23'd0};
    valid_pct = 100;
    ar_ready_pct = 100;
    r_pct = 100;
    lat_min = 1;
    lat_max = 2;
    stream_write_pct = 3;
    drop_answers = 0;
    drop_wait_max = 0;
    @(negedge clk);
    locked = 1'b1;
    lock_cycle = cycle;
    req_budget[2] = budget;
    run_until_done("drop stream", 200000);
    $display("tb_dn_arbiter: %0d drop answers behind read beats, the slowest after %0d cycles",
             drop_answers, drop_wait_max);
    if (drop_answers == 0) fail("drop stream phase gave no drop answer");
    @(negedge clk);
    locked = 1'b0;
    cfg.win_pages = '0;
    stream_write_pct = 0;
    r_pct = 80;
    ar_ready_pct = 70;
  endtask

  // Enter reset in a cycle where requests are offered, so its first cycle sees them
  task automatic reset_with_offers(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      set_budget(100);
      repeat ($urandom_range(150, 40)) @(posedge clk);
      do begin
        @(posedge clk);
        #0.1;
      end while (req_valid == '0);
      rst_n = 1'b0;
      @(posedge clk);
      #0.1;
      if (req_ready != '0) fail("request accepted in reset");
      reset_dut(3);
    end
  endtask

  // Answers held back by the response merge at random
  task automatic run_hold_test();
    int unsigned hold_levels[2] = '{40, 85};

    // Run random traffic of every class under light and heavy holds
    for (int s = 0; s < SOURCES; s++) class_mask[s] = 4'b1111;
    foreach (hold_levels[i]) begin
      hold_pct = hold_levels[i];
      $display("tb_dn_arbiter: random traffic with answers held in %0d%% of cycles", hold_pct);
      set_budget(300);
      run_until_done($sformatf("held answers at %0d%%", hold_pct), 400000);
    end

    // Hold drop answers under the lock as well
    $display("tb_dn_arbiter: lock with held answers");
    hold_pct = 50;
    reset_dut(2);
    run_lock("lock with held answers", 150);

    // Reset while answers are held, then traffic again
    $display("tb_dn_arbiter: reset under traffic with held answers");
    valid_pct = 60;
    lat_min = 1;
    lat_max = 40;
    for (int s = 0; s < SOURCES; s++) class_mask[s] = 4'b1111;
    set_budget(100);
    repeat (150) @(posedge clk);
    reset_dut(3);
    set_budget(100);
    run_until_done("held answers after reset", 400000);
    hold_pct = 0;

    $display("tb_dn_arbiter: %0d read beats, %0d write responses and %0d drop answers held",
             r_held, b_held, drop_held);
    if (r_held == 0 || b_held == 0 || drop_held == 0) fail("some kind of answer was never held");
  endtask

  initial begin
    int unsigned data_share, meta_share;
    cfg = '0;
    cfg.arb_data_weight = 4'd2;
    cfg.arb_meta_weight = 4'd1;
    cfg.arb_meta_credits = 5'(CREDITS);
    req_valid = '0;
    for (int s = 0; s < SOURCES; s++) begin
      next_tag[s] = '0;
      seq[s] = 0;
      class_mask[s] = 4'b1111;
    end
    reset_dut(4);

`ifdef DN_RSP_HOLD
    run_hold_test();
`else
    // Random traffic of every class on all sources
    $display("tb_dn_arbiter: random traffic");
    set_budget(300);
    run_until_done("random traffic", 200000);

    // Slow memory, where data reads stop at the credit limit
    $display("tb_dn_arbiter: credits under slow reads");
    lat_min = 150;
    lat_max = 200;
    for (int s = 0; s < SOURCES; s++) begin
      class_mask[s] = (s < 4) ? 4'b0001 : 4'b0100;
    end
    set_budget(40);
    run_until_done("credits", 200000);
    if (data_rd_peak != int'(RD_IDS - CREDITS)) begin
      fail($sformatf("data reads peaked at %0d, expected %0d", data_rd_peak, RD_IDS - CREDITS));
    end

    // Saturated share between data and metadata writes
    $display("tb_dn_arbiter: write share 3 to 1");
    cfg.arb_data_weight = 4'd3;
    cfg.arb_meta_weight = 4'd1;
    lat_min = 1;
    lat_max = 4;
    valid_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    for (int s = 0; s < SOURCES; s++) begin
      class_mask[s] = (s < 3) ? 4'b0010 : 4'b1000;
    end
    set_budget(400);
    for (int c = 0; c < 4; c++) grants_by_class[c] = 0;
    repeat (600) @(posedge clk);
    data_share = grants_by_class[DN_DATA_WR];
    meta_share = grants_by_class[DN_META_WR];
    $display("tb_dn_arbiter: %0d data and %0d metadata writes granted", data_share, meta_share);
    if (data_share < 2 * meta_share + meta_share * 8 / 10 || data_share > 3 * meta_share + meta_share / 5)
      fail("write share differs from the weights");
    run_until_done("write share", 200000);

    // Grants while one class waits alone do not count towards a round
    $display("tb_dn_arbiter: write share after data writes waited alone");
    reset_dut(2);
    cfg.arb_data_weight = 4'd4;
    cfg.arb_meta_weight = 4'd2;
    class_mask[0] = 4'b0010;
    class_mask[1] = 4'b1000;
    grant_log.delete();
    log_grants = 1'b1;
    @(negedge clk);
    req_budget[0] = 3;
    wait_sent(0, 3);
    check_grant_pattern("data alone", 3, 3, 0);
    grant_log.delete();
    @(negedge clk);
    req_budget[0] = 3 + 24;
    req_budget[1] = 12;
    wait_sent(1, 12);
    check_grant_pattern("both waiting", 18, 4, 2);
    log_grants = 1'b0;
    run_until_done("write share after a lone class", 200000);

    // Under the lock, writes into the window and the metadata region are
    // answered SLVERR without going downstream, and the rest pass
    $display("tb_dn_arbiter: lock with writes to every region");
    reset_dut(2);
    run_lock("lock", 150);

    // A locked source that keeps reading still gets its drop answers
    $display("tb_dn_arbiter: drop answers behind a stream of read beats");
    reset_dut(2);
    run_drop_stream(400);

    // Reset in mid-traffic with requests offered in its first cycle, then a
    // request in the first cycle after it
    $display("tb_dn_arbiter: reset under traffic");
    valid_pct = 60;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    lat_min = 1;
    lat_max = 40;
    for (int s = 0; s < SOURCES; s++) begin
      class_mask[s] = 4'b1111;
    end
    reset_with_offers(8);
    set_budget(100);
    run_until_done("after reset", 200000);
`endif

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #4000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
