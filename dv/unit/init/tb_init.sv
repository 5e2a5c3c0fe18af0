// Initialization engine testbench

module tb_init;
  import ume_pkg::*;

  localparam int unsigned TOP_IDX_W = $clog2(L6_NODES);

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  cfg_t cfg;
  logic cmd_valid, cmd_ready, busy, accepted, done, refused, failed;
  page_idx_t cmd_page;
  logic [WIN_PAGES_W-1:0] cmd_pages;
  key_id_t cmd_key_id, busy_key_id;
  logic locked, quiesce_req, tree_key_valid, tree_valid;
  logic [NUM_KEYS-1:0] slot_valid;
  logic region_valid, region_drained;
  init_span_t span;
  logic walk_valid, walk_ready, walks_busy;
  init_walk_t walk;
  page_idx_t region_page;
  logic [WIN_PAGES_W-1:0] region_pages;
  logic ctr_drop, ctr_drop_done, mac_drop, mac_drop_done, node_drop, node_drop_done;
  logic edge_valid, edge_ready, edge_done, edge_fail;
  ctr_edge_t edge_req;
  major_t hwm, hwm_value;
  logic hwm_valid, top_valid, tree_valid_set, clean_clear;
  level_t top_level;
  logic [TOP_IDX_W-1:0] top_index;
  tree_node_t top_node;
  logic aes_req_valid, aes_req_ready;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid, aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;
  logic gh_req_valid, gh_req_ready, gh_rsp_valid, gh_rsp_ready;
  gh_req_t gh_req;
  gh_rsp_t gh_rsp;
  logic dn_req_valid, dn_req_ready, dn_rsp_valid;
  dn_req_t dn_req;
  dn_rsp_t dn_rsp;
  logic err_valid;
  err_evt_t err;

  ume_init u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_cmd_valid     (cmd_valid),
      .o_cmd_ready     (cmd_ready),
      .i_cmd_page      (cmd_page),
      .i_cmd_pages     (cmd_pages),
      .i_cmd_key_id    (cmd_key_id),
      .o_busy          (busy),
      .o_accepted      (accepted),
      .o_key_id        (busy_key_id),
      .o_done          (done),
      .o_refused       (refused),
      .o_failed        (failed),
      .i_locked        (locked),
      .i_quiesce_req   (quiesce_req),
      .i_slot_valid    (slot_valid),
      .i_tree_key_valid(tree_key_valid),
      .i_tree_valid    (tree_valid),
      .o_region_valid  (region_valid),
      .o_region_page   (region_page),
      .o_region_pages  (region_pages),
      .o_span          (span),
      .i_region_drained(region_drained),
      .o_ctr_drop      (ctr_drop),
      .i_ctr_drop_done (ctr_drop_done),
      .o_mac_drop      (mac_drop),
      .i_mac_drop_done (mac_drop_done),
      .o_node_drop     (node_drop),
      .i_node_drop_done(node_drop_done),
      .o_edge_valid    (edge_valid),
      .i_edge_ready    (edge_ready),
      .o_edge          (edge_req),
      .i_edge_done     (edge_done),
      .i_edge_fail     (edge_fail),
      .o_walk_valid    (walk_valid),
      .i_walk_ready    (walk_ready),
      .o_walk          (walk),
      .i_walks_busy    (walks_busy),
      .i_hwm           (hwm),
      .o_hwm_valid     (hwm_valid),
      .o_hwm_value     (hwm_value),
      .o_top_valid     (top_valid),
      .o_top_level     (top_level),
      .o_top_index     (top_index),
      .o_top_node      (top_node),
      .o_tree_valid_set(tree_valid_set),
      .o_clean_clear   (clean_clear),
      .o_aes_req_valid (aes_req_valid),
      .i_aes_req_ready (aes_req_ready),
      .o_aes_req       (aes_req),
      .i_aes_rsp_valid (aes_rsp_valid),
      .o_aes_rsp_ready (aes_rsp_ready),
      .i_aes_rsp       (aes_rsp),
      .o_gh_req_valid  (gh_req_valid),
      .i_gh_req_ready  (gh_req_ready),
      .o_gh_req        (gh_req),
      .i_gh_rsp_valid  (gh_rsp_valid),
      .o_gh_rsp_ready  (gh_rsp_ready),
      .i_gh_rsp        (gh_rsp),
      .o_dn_req_valid  (dn_req_valid),
      .i_dn_req_ready  (dn_req_ready),
      .o_dn_req        (dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  task automatic fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endtask

  // Case file with settings, expected DRAM lines and on-chip nodes
  logic [PAGE_ADDR_W-1:0] case_win_base;
  logic [WIN_PAGES_W-1:0] case_pages;
  logic [PAGE_ADDR_W-1:0] case_meta_base;
  key_id_t case_key_id;
  major_t case_hwm;
  key_t data_keys[NUM_KEYS];
  key_t tree_key;
  page_idx_t case_first;
  logic [WIN_PAGES_W-1:0] case_count;
  line_t exp_dram[logic [ADDR_W-1:0]];
  tree_node_t exp_top[int];
  mac_t exp_walks[int];
  bit exp_edges[int];
  bit edge_started[int];
  bit edge_finished[int];

  function automatic int top_key(input int level, input int index);
    return level * 16 + index;
  endfunction

  function automatic int walk_key(input int level, input int index);
    return level * (1 << WIN_PAGES_W) + index;
  endfunction

  task automatic load_case(input string name);
    int file, kind, count;
    string comment;
    logic [ADDR_W-1:0] addr;
    logic [127:0] a, b, c, d, e, key, tkey;
    line_t line;
    file = $fopen({"dv/tests/cases/", name, ".hex"}, "r");
    if (file == 0) $fatal(1, "cannot open case %s", name);
    void'($fgets(comment, file));
    exp_dram.delete();
    exp_top.delete();
    exp_walks.delete();
    exp_edges.delete();
    count = 0;
    while ($fscanf(
        file, "%d", kind
    ) == 1) begin
      case (kind)
        0: begin
          void'($fscanf(file, "%h %h %h %h %h %h %h", a, b, c, d, e, key, tkey));
          case_win_base = PAGE_ADDR_W'(a);
          case_pages = WIN_PAGES_W'(b);
          case_meta_base = PAGE_ADDR_W'(c);
          case_key_id = KEY_ID_W'(d);
          case_hwm = MAJOR_W'(e);
          tree_key = tkey;
          for (int k = 0; k < NUM_KEYS; k++)
          data_keys[k] = {$urandom, $urandom, $urandom, $urandom};
          data_keys[case_key_id] = key;
        end
        1: begin
          void'($fscanf(file, "%h %h", addr, line));
          exp_dram[addr] = line;
          count++;
        end
        3: begin
          void'($fscanf(file, "%h %h %h", a, b, c));
          exp_walks[walk_key(int'(a), int'(b))] = MAC_W'(c);
        end
        4: begin
          void'($fscanf(file, "%h %h", a, b));
          case_first = PAGE_IDX_W'(a);
          case_count = WIN_PAGES_W'(b);
        end
        5: begin
          void'($fscanf(file, "%h", a));
          exp_edges[int'(a)] = 1'b1;
        end
        default: begin
          void'($fscanf(file, "%h %h %h", a, b, line));
          exp_top[top_key(int'(a), int'(b))] = line;
        end
      endcase
    end
    $fclose(file);
    $display(
        "tb_init: case %s, %0d pages from page %0d of %0d, %0d DRAM lines, %0d walks and %0d edge pages expected",
        name, case_count, case_first, case_pages, count, exp_walks.size(), exp_edges.size());
  endtask

  // Stand-in settings
  int unsigned aes_ready_pct = 70;
  int unsigned gh_ready_pct = 70;
  int unsigned dn_ready_pct = 60;
  int unsigned aes_lat_min = 2;
  int unsigned aes_lat_max = 20;
  int unsigned gh_lat_min = 2;
  int unsigned gh_lat_max = 10;
  int unsigned dn_lat_max = 40;

  bit aes_spread = 1'b0;

  // AES pool and GHASH stand-ins
  tb_aes_standin u_aes (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_keys    (data_keys),
      .tree_key     (tree_key),
      .ready_pct    (aes_ready_pct),
      .lat_min      (aes_lat_min),
      .lat_max      (aes_lat_max),
      .spread       (aes_spread),
      .aes_req_valid(aes_req_valid),
      .aes_req_ready(aes_req_ready),
      .aes_req      (aes_req),
      .aes_rsp_valid(aes_rsp_valid),
      .aes_rsp_ready(aes_rsp_ready),
      .aes_rsp      (aes_rsp)
  );

  tb_ghash_standin u_ghash (
      .clk         (clk),
      .rst_n       (rst_n),
      .data_keys   (data_keys),
      .tree_key    (tree_key),
      .ready_pct   (gh_ready_pct),
      .lat_min     (gh_lat_min),
      .lat_max     (gh_lat_max),
      .gh_req_valid(gh_req_valid),
      .gh_req_ready(gh_req_ready),
      .gh_req      (gh_req),
      .gh_rsp_valid(gh_rsp_valid),
      .gh_rsp_ready(gh_rsp_ready),
      .gh_rsp      (gh_rsp)
  );

  // Sparse DRAM behind the downstream port
  line_t dram[logic [ADDR_W-1:0]];
  longint b_due[$];
  logic [1:0] b_resp[$];
  int fail_left[logic [ADDR_W-1:0]];
  int sends[logic [ADDR_W-1:0]];
  int dn_writes = 0;
  int data_writes = 0;
  int aw_count = 0;
  int meta_writes = 0;

  // Answer SLVERR while the line has failures left
  function automatic logic [1:0] write_resp(input logic [ADDR_W-1:0] addr);
    sends[addr] = sends.exists(addr) ? sends[addr] + 1 : 1;
    if (fail_left.exists(addr) && fail_left[addr] > 0) begin
      fail_left[addr]--;
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Check and count every accepted write
  always @(posedge clk) begin
    if (rst_n && dn_req_valid && dn_req_ready) begin
      logic [ADDR_W-1:0] addr;
      logic in_window;
      addr = {dn_req.line_addr, {LINE_OFS_W{1'b0}}};
      in_window = (addr >= page_base(cfg.win_base)) &&
          (addr < page_base(cfg.win_base) + (ADDR_W'(cfg.win_pages) << PAGE_OFS_W));
      if (dn_req.cls != (in_window ? DN_DATA_WR : DN_META_WR))
        fail($sformatf("class %0d for line %h", dn_req.cls, addr));
      if (dn_req.strb != '1) fail("partial strobes");
      if (in_window) begin
        automatic int page = int'((addr - page_base(cfg.win_base)) >> PAGE_OFS_W);
        if (exp_edges.exists(page) && !edge_finished.exists(page))
          fail($sformatf("data line %h of edge page %0d written before its edge answer", addr, page
               ));
      end
      dn_writes++;
      if (in_window) data_writes++;
    end
  end

`ifdef INIT_WITH_ARBITER
  // Downstream arbiter with an AXI memory behind it
  logic [DN_SOURCES-1:0] arb_valid, arb_ready, arb_rsp_valid;
  dn_req_t [DN_SOURCES-1:0] arb_req;
  dn_rsp_t [DN_SOURCES-1:0] arb_rsp;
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
  logic [1:0] stat_errors;
  logic stat_meta_rd, stat_meta_wr;

  always_comb begin
    arb_valid = '0;
    arb_req = '0;
    arb_valid[DN_SRC_INIT] = dn_req_valid;
    arb_req[DN_SRC_INIT] = dn_req;
  end

  assign dn_req_ready = arb_ready[DN_SRC_INIT];
  assign dn_rsp_valid = arb_rsp_valid[DN_SRC_INIT];
  assign dn_rsp = arb_rsp[DN_SRC_INIT];
  assign {arready, rvalid, rid, rdata, rresp, rlast} = '0;

  ume_dn_arbiter u_arbiter (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_locked        (locked),
      .i_req_valid     (arb_valid),
      .o_req_ready     (arb_ready),
      .i_req           (arb_req),
      .o_rsp_valid     (arb_rsp_valid),
      .o_rsp           (arb_rsp),
      .i_rsp_hold      ('0),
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
      .o_busy          (),
      .o_stat_rd_line  (),
      .o_stat_wr_line  (),
      .o_stat_meta_rd  (stat_meta_rd),
      .o_stat_meta_wr  (stat_meta_wr),
      .o_stat_dn_errors(stat_errors)
  );

  // AXI memory: W beats in AW order, B after a random delay
  logic [ADDR_W-1:0] aw_addrs[$];
  logic [M_ID_W-1:0] aw_ids[$];
  logic [DATA_W-1:0] w_beats[$];
  logic [M_ID_W-1:0] b_ids[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_addrs.delete();
      aw_ids.delete();
      w_beats.delete();
      b_due.delete();
      b_resp.delete();
      b_ids.delete();
    end else begin
      if (arvalid) fail("initialization read from DRAM");
      if (stat_meta_wr) meta_writes++;
      if (awvalid && awready) begin
        aw_addrs.push_back(awaddr);
        aw_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        if (wstrb != '1) fail("partial strobes on W");
        w_beats.push_back(wdata);
      end
      if (aw_addrs.size() > 0 && w_beats.size() >= 2) begin
        b_resp.push_back(write_resp(aw_addrs[0]));
        dram[aw_addrs.pop_front()] = {w_beats[1], w_beats[0]};
        void'(w_beats.pop_front());
        void'(w_beats.pop_front());
        aw_count++;
        b_ids.push_back(aw_ids.pop_front());
        b_due.push_back(cycle + $urandom_range(dn_lat_max, 3));
      end
      bvalid <= 1'b0;
      if (b_due.size() > 0 && b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bid <= b_ids.pop_front();
        bresp <= b_resp.pop_front();
        void'(b_due.pop_front());
      end
      awready <= ($urandom_range(99) < dn_ready_pct);
      wready  <= ($urandom_range(99) < dn_ready_pct);
    end
  end
`else
  // Downstream stand-in that takes whole lines and answers in any order
  logic [JOB_W-1:0] b_tag[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_req_ready <= 1'b0;
      dn_rsp_valid <= 1'b0;
      b_due.delete();
      b_resp.delete();
      b_tag.delete();
    end else begin
      if (dn_req_valid && dn_req_ready) begin
        dram[{dn_req.line_addr, {LINE_OFS_W{1'b0}}}] = dn_req.data;
        foreach (b_tag[i]) begin
          if (b_tag[i] == dn_req.tag) fail($sformatf("tag %0d reused", dn_req.tag));
        end
        b_due.push_back(cycle + $urandom_range(dn_lat_max, 3));
        b_resp.push_back(write_resp({dn_req.line_addr, {LINE_OFS_W{1'b0}}}));
        b_tag.push_back(dn_req.tag);
      end
      dn_rsp_valid <= 1'b0;
      begin
        automatic int due[$];
        foreach (b_due[i]) if (b_due[i] <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          dn_rsp_valid <= 1'b1;
          dn_rsp <= '{
              tag: b_tag[pick],
              write: 1'b1,
              beat: 1'b0,
              data: '0,
              resp: axi_resp_e'(b_resp[pick])
          };
          b_due.delete(pick);
          b_resp.delete(pick);
          b_tag.delete(pick);
        end
      end
      dn_req_ready <= ($urandom_range(99) < dn_ready_pct);
    end
  end
`endif

  // Tree top stand-in, which locks on a logged error when asked to
  tree_node_t top_nodes[int];
  int hwm_writes = 0;
  int valid_sets = 0;
  int clean_clears = 0;
  int err_events = 0;
  err_evt_t last_err;
  bit lock_on_error = 1'b0;
  bit lock_on_slverr = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lock_on_slverr && dn_rsp_valid && dn_rsp.resp != RESP_OKAY) locked <= 1'b1;
      if (err_valid) begin
        err_events++;
        last_err = err;
        if (lock_on_error) locked <= 1'b1;
      end
      if (top_valid) top_nodes[top_key(int'(top_level), int'(top_index))] = top_node;
      if (hwm_valid) begin
        hwm_writes++;
        if (hwm_value != case_hwm + 1'b1)
          fail($sformatf("high-water mark written as %h", hwm_value));
      end
      if (tree_valid_set) valid_sets++;
      if (clean_clear) clean_clears++;
    end
  end

  // Walker stand-in, busy for a while after each walk
  mac_t got_walks[int];
  int walk_repeats = 0;
  int walk_busy_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_ready <= 1'b0;
      walks_busy <= 1'b0;
      walk_busy_left = 0;
    end else begin
      if (walk_valid && walk_ready) begin
        automatic int key = walk_key(int'(walk.level), int'(walk.index));
        if (got_walks.exists(key)) walk_repeats++;
        got_walks[key] = walk.mac;
        walk_busy_left = $urandom_range(60, 5);
      end else if (walk_busy_left > 0) begin
        walk_busy_left--;
      end
      walks_busy <= (walk_busy_left > 0);
      walk_ready <= ($urandom_range(99) < 50);
    end
  end

  // Front end and caches answer after random delays
  logic [2:0] drops_seen;

  always @(posedge clk) begin
    if (!rst_n || !region_valid) begin
      region_drained <= 1'b0;
    end else if ($urandom_range(9) == 0) begin
      region_drained <= 1'b1;
    end
    ctr_drop_done  <= rst_n && ctr_drop && !ctr_drop_done && ($urandom_range(5) == 0);
    mac_drop_done  <= rst_n && mac_drop && !mac_drop_done && ($urandom_range(5) == 0);
    node_drop_done <= rst_n && node_drop && !node_drop_done && ($urandom_range(5) == 0);
    if (!rst_n || accepted) begin
      drops_seen <= '0;
    end else begin
      drops_seen <= drops_seen | {node_drop_done, mac_drop_done, ctr_drop_done};
    end
  end

  // Counter cache stand-in for edge pages: one request at a time, answered
  // done after a random delay, or failed for the page named to fail
  int edge_fail_page = -1;
  int unsigned edge_lat_min = 5;
  int unsigned edge_lat_max = 200;
  int edge_requests = 0;
  bit edge_busy = 1'b0;
  bit edge_held = 1'b0;
  ctr_edge_t edge_last;
  int edge_page_now;
  longint edge_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_ready <= 1'b0;
      edge_done  <= 1'b0;
      edge_fail  <= 1'b0;
      edge_busy = 1'b0;
      edge_held = 1'b0;
    end else begin
      if (edge_held && !(edge_valid && edge_req == edge_last))
        fail("edge request changed or withdrawn before it was taken");
      edge_held = edge_valid && !edge_ready;
      edge_last = edge_req;
      edge_done <= 1'b0;
      edge_fail <= 1'b0;
      if (edge_valid && edge_ready) begin
        automatic int page = int'(edge_req.page);
        edge_requests++;
        if (drops_seen != 3'b111)
          fail($sformatf("edge page %0d sent before the drops ended", page));
        if (!exp_edges.exists(page)) fail($sformatf("edge request for page %0d", page));
        if (edge_started.exists(page)) fail($sformatf("edge page %0d sent twice", page));
        if (edge_req.key_id != case_key_id || edge_req.major != case_hwm + 1'b1)
          fail($sformatf(
               "edge page %0d with key ID %0d major %h", page, edge_req.key_id, edge_req.major));
        edge_started[page] = 1'b1;
        edge_page_now = page;
        edge_busy = 1'b1;
        edge_due = cycle + $urandom_range(edge_lat_max, edge_lat_min);
      end else if (edge_busy && cycle >= edge_due) begin
        edge_done <= 1'b1;
        edge_fail <= (edge_page_now == edge_fail_page);
        if (edge_page_now != edge_fail_page) edge_finished[edge_page_now] = 1'b1;
        edge_busy = 1'b0;
      end
      edge_ready <= !edge_busy && ($urandom_range(99) < 60);
    end
  end

  // Busy falls right after the result pulse, and only a start that is not
  // refused passes its checks
  int   accepts = 0;
  logic result_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_r <= 1'b0;
    end else begin
      if ((done || refused || failed) && !busy) fail("result given after busy fell");
      if (result_r && busy) fail("busy outlasted the result");
      if (accepted && refused) fail("start both accepted and refused");
      if (accepted) accepts++;
      result_r <= done || refused || failed;
    end
  end

  task automatic send_command(input page_idx_t page, input logic [WIN_PAGES_W-1:0] pages,
                              input key_id_t key_id);
    @(negedge clk);
    cmd_valid  = 1'b1;
    cmd_page   = page;
    cmd_pages  = pages;
    cmd_key_id = key_id;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic expect_refusal(input string what, input page_idx_t page,
                                input logic [WIN_PAGES_W-1:0] pages, input key_id_t key_id);
    int writes_before;
    int accepts_before;
    bit seen;
    writes_before = dn_writes;
    accepts_before = accepts;
    seen = 1'b0;
    send_command(page, pages, key_id);
    repeat (10) begin
      @(posedge clk);
      if (refused) seen = 1'b1;
    end
    if (!seen || busy || dn_writes != writes_before || accepts != accepts_before)
      fail($sformatf("%s was not refused", what));
  endtask

  task automatic abort_case(input string name);
    int writes_at_lock;
    bit seen_failed;
    setup_case(name);
    send_command('0, case_pages, case_key_id);
    repeat (800) @(posedge clk);
    @(negedge clk);
    locked = 1'b1;
    writes_at_lock = dn_writes;
    seen_failed = 1'b0;
    repeat (2000) begin
      @(posedge clk);
      if (failed) seen_failed = 1'b1;
      if (done || tree_valid_set) fail("aborted command reported done");
    end
    if (!seen_failed || busy) fail("lock did not abort the command");
    if (dn_writes > writes_at_lock + 1)
      fail($sformatf("%0d writes after the lock", dn_writes - writes_at_lock));
    if (b_due.size() != 0) fail("aborted command left writes outstanding");
    $display("tb_init: %s aborted by a lock after %0d writes", name, writes_at_lock);
    locked = 1'b0;
  endtask

  // An edge page that the counter cache fails, or a lock while an edge page
  // waits, ends the command FAILED before any line is written
  task automatic edge_abort_case(input string name, input int fail_page, input bit by_lock);
    bit seen_failed;
    longint start;
    setup_case(name);
    edge_fail_page = fail_page;
    if (by_lock) begin
      edge_lat_min = 400;
      edge_lat_max = 600;
    end
    send_command(case_first, case_count, case_key_id);
    start = cycle;
    seen_failed = 1'b0;
    if (by_lock) begin
      while (edge_requests == 0 && cycle - start < 100000) @(posedge clk);
      repeat (20) @(posedge clk);
      @(negedge clk);
      locked = 1'b1;
    end
    while (!done && !failed && cycle - start < 100000) @(posedge clk);
    seen_failed = failed;
    repeat (1000) begin
      @(posedge clk);
      if (done || tree_valid_set) fail("command with a failed edge page reported done");
    end
    $display("tb_init: %s %s, %0d edge requests, %0d writes, hwm raised %0d times", name,
             by_lock ? "locked while an edge page waited" : $sformatf
             ("edge page %0d failed", fail_page), edge_requests, dn_writes, hwm_writes);
    if (!seen_failed || busy) fail("edge failure did not end the command FAILED");
    if (dn_writes != 0) fail($sformatf("%0d writes after a failed edge page", dn_writes));
    if (hwm_writes != 1) fail("high-water mark not raised once before the edge pages");
    if (valid_sets != 0) fail("tree-valid set after a failed edge page");
    if (!by_lock && edge_started.exists(fail_page) == 0) fail("failing edge page never sent");
    foreach (edge_started[page]) begin
      if (!by_lock && edge_finished.exists(page) == 0 && page != fail_page)
        fail($sformatf("edge page %0d left unanswered", page));
    end
    if (!by_lock && fail_page == case_first && edge_requests != 1)
      fail("edge page sent after the first one failed");
    edge_lat_min = 5;
    edge_lat_max = 200;
  endtask

  task automatic wait_done(input string what, input longint limit, output longint cycles);
    longint start;
    start = cycle;
    while (!done && !failed && cycle - start < limit) @(posedge clk);
    cycles = cycle - start;
    if (!done) fail($sformatf("%s did not finish", what));
    @(posedge clk);
  endtask

  task automatic compare_image(input string what);
    int mismatches = 0;
    foreach (exp_dram[addr]) begin
      if (!dram.exists(addr)) begin
        if (mismatches++ < 8) fail($sformatf("%s: line %h never written", what, addr));
      end else if (dram[addr] != exp_dram[addr]) begin
        if (mismatches++ < 8) fail($sformatf("%s: line %h differs", what, addr));
      end
    end
    foreach (dram[addr]) begin
      if (!exp_dram.exists(addr) && mismatches++ < 8)
        fail($sformatf("%s: stray write to %h", what, addr));
    end
    foreach (exp_top[key]) begin
      if (!top_nodes.exists(key) || top_nodes[key] != exp_top[key]) begin
        if (mismatches++ < 8)
          fail($sformatf("%s: on-chip node %0d.%0d differs", what, key / 16, key % 16));
      end
    end
    foreach (top_nodes[key]) begin
      if (!exp_top.exists(key) && mismatches++ < 8)
        fail($sformatf("%s: stray on-chip node %0d.%0d", what, key / 16, key % 16));
    end
    foreach (exp_walks[key]) begin
      if (!got_walks.exists(key) || got_walks[key] != exp_walks[key]) begin
        if (mismatches++ < 8)
          fail($sformatf(
               "%s: walk from level %0d item %0d missing or wrong",
               what,
               key >> WIN_PAGES_W,
               key % (1 << WIN_PAGES_W)
               ));
      end
    end
    foreach (got_walks[key]) begin
      if (!exp_walks.exists(key) && mismatches++ < 8)
        fail($sformatf(
             "%s: stray walk from level %0d item %0d",
             what,
             key >> WIN_PAGES_W,
             key % (1 << WIN_PAGES_W)
             ));
    end
    if (walk_repeats != 0) fail($sformatf("%s: %0d walks sent twice", what, walk_repeats));
    foreach (exp_edges[page]) begin
      if (!edge_finished.exists(page) && mismatches++ < 8)
        fail($sformatf("%s: edge page %0d not answered", what, page));
    end
    if (edge_requests != exp_edges.size())
      fail($sformatf(
           "%s: %0d edge requests for %0d edge pages", what, edge_requests, exp_edges.size()));

    // Check the second entry of a window's last line against a zero entry
    if (case_pages[0] && (case_first + case_count == case_pages)) begin
      automatic
      logic [ADDR_W-1:0]
      last_addr = ctr_line_addr(
          case_meta_base, CTR_IDX_W'(case_pages >> 1)
      );
      automatic ctr_line_t last_line = ctr_line_t'(dram[last_addr]);
      if (!dram.exists(
              last_addr
          ) || last_line.entry[1] != '0 || last_line.ext != '0 ||
              last_line.entry[0].major != case_hwm + 1'b1)
        fail($sformatf(
             "%s: last counter line %h of an odd window is not half filled", what, last_addr));
    end
    $display(
        "tb_init: %s: %0d DRAM lines, %0d on-chip nodes and %0d walks compared, %0d mismatches",
        what, exp_dram.size(), exp_top.size(), exp_walks.size(), mismatches);
  endtask

  task automatic setup_case(input string name);
    load_case(name);
    cfg = '0;
    cfg.win_base = case_win_base;
    cfg.win_pages = case_pages;
    cfg.meta_base = case_meta_base;
    hwm = case_hwm;
    dram.delete();
    top_nodes.delete();
    got_walks.delete();
    walk_repeats = 0;
    edge_started.delete();
    edge_finished.delete();
    edge_requests = 0;
    edge_fail_page = -1;
    hwm_writes = 0;
    valid_sets = 0;
    clean_clears = 0;
    err_events = 0;
    fail_left.delete();
    sends.delete();
    dn_writes = 0;
    data_writes = 0;
    aw_count = 0;
    meta_writes = 0;
  endtask

  task automatic run_case(input string name, input bit fast);
    longint cycles;
    int accepts_before;
    setup_case(name);
    accepts_before = accepts;
    if (fast) begin
      aes_ready_pct = 100;
      gh_ready_pct = 100;
      dn_ready_pct = 100;
      dn_lat_max = 10;
      aes_lat_min = 8;
      aes_lat_max = 10;
      gh_lat_min = 3;
      gh_lat_max = 3;
      aes_spread = 1'b1;
      edge_lat_min = 5;
      edge_lat_max = 20;
    end else begin
      aes_ready_pct = 70;
      gh_ready_pct = 70;
      dn_ready_pct = 60;
      dn_lat_max = 40;
      aes_lat_min = 2;
      aes_lat_max = 20;
      gh_lat_min = 2;
      gh_lat_max = 10;
      aes_spread = 1'b0;
      edge_lat_min = 5;
      edge_lat_max = 200;
    end
    send_command(case_first, case_count, case_key_id);
    wait_done(name, 4000000, cycles);
    compare_image(name);
`ifdef INIT_WITH_ARBITER
    if (meta_writes != dn_writes - data_writes) fail("metadata write count from the arbiter");
`endif
    if (hwm_writes != 1 || clean_clears != 1)
      fail("high-water mark or clean flag not written once");
    if (valid_sets != ((case_count == case_pages) ? 1 : 0))
      fail("tree-valid set by a command over part of the window");
    if (walks_busy) fail("command ended while its walks were running");
    if (accepts != accepts_before + 1) fail("start not accepted exactly once");
    if (err_events != 0) fail("error event without a failed write");
    $display("tb_init: %s took %0d cycles for %0d line writes (%0.3f lines per cycle)%s", name,
             cycles, dn_writes, real'(dn_writes) / real'(cycles), fast ? ", open ports" : "");
    if (fast && real'(dn_writes) / real'(cycles) < 0.45)
      fail("initialization does not keep the downstream port busy");
  endtask

  initial begin
    longint cycles;
    cmd_valid = 1'b0;
    cmd_page = '0;
    cmd_pages = '0;
    cmd_key_id = '0;
    locked = 1'b0;
    quiesce_req = 1'b0;
    tree_key_valid = 1'b1;
    tree_valid = 1'b0;
    slot_valid = '1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;

`ifdef INIT_LARGE
    run_case("init_w65", 1'b0);
    tree_valid = 1'b1;
    run_case("init_e1", 1'b0);
`elsif INIT_EDGE
    // Regions with edge pages once a tree exists
    tree_valid = 1'b1;
    run_case("init_e3", 1'b0);
    run_case("init_e16", 1'b0);
    run_case("init_e6", 1'b0);
    run_case("init_e7", 1'b0);
    run_case("init_p1", 1'b0);

    // Failed edge pages, the first and the last
    $display("tb_init: edge page failures");
    edge_abort_case("init_e3", 3, 1'b0);
    edge_abort_case("init_e3", 20, 1'b0);
    edge_abort_case("init_e6", 6, 1'b0);

    // A command after a failed edge page runs normally
    run_case("init_e3", 1'b1);

    // A lock while an edge page waits, then a reset and a whole window
    edge_abort_case("init_e16", -1, 1'b1);
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b0;
    locked = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tree_valid = 1'b0;
    run_case("init_w9", 1'b0);
    tree_valid = 1'b1;
    run_case("init_e16", 1'b0);
`elsif INIT_PARTIAL
    // Regions once a tree exists
    tree_valid = 1'b1;
    setup_case("init_p60");
    expect_refusal("a region past the window's end", 22'd70, 23'd11, case_key_id);
    expect_refusal("an empty region", 22'd3, '0, case_key_id);
    run_case("init_p1", 1'b0);

    // A second start while a command runs is dropped
    $display("tb_init: start while busy");
    setup_case("init_p56");
    send_command(case_first, case_count, case_key_id);
    repeat (200) @(posedge clk);
    send_command(22'd1, 23'd2, 6'd3);
    wait_done("init_p56 with a second start", 4000000, cycles);
    compare_image("init_p56 with a second start");
    repeat (100) begin
      @(posedge clk);
      if (busy) fail("second start ran after the first command");
    end
    if (hwm_writes != 1) fail("second start raised the high-water mark");

    run_case("init_p60", 1'b0);
    run_case("init_p56", 1'b0);
    run_case("init_w65", 1'b0);
    run_case("init_p60", 1'b1);
`else
    // Commands that are refused
    $display("tb_init: refusals");
    setup_case("init_w9");
    expect_refusal("a sub-region before a tree exists", 22'd1, case_pages - 1'b1, case_key_id);
    expect_refusal("a region larger than the window", '0, case_pages + 1'b1, case_key_id);
    slot_valid[case_key_id] = 1'b0;
    expect_refusal("an unloaded key slot", '0, case_pages, case_key_id);
    slot_valid = '1;
    tree_key_valid = 1'b0;
    expect_refusal("a missing tree key", '0, case_pages, case_key_id);
    tree_key_valid = 1'b1;
    locked = 1'b1;
    expect_refusal("a locked engine", '0, case_pages, case_key_id);
    locked = 1'b0;
    quiesce_req = 1'b1;
    expect_refusal("a quiesce request", '0, case_pages, case_key_id);
    quiesce_req = 1'b0;

    // A lock aborts a running command
    abort_case("init_w9");

    // Failed writes are sent again and land
    $display("tb_init: transient downstream write errors");
    setup_case("init_w9");
    begin
      automatic logic [ADDR_W-1:0] data_fault;
      automatic logic [ADDR_W-1:0] ctr_fault;
      data_fault = page_base(case_win_base) + ADDR_W'(3 * 4096 + 5 * LINE_BYTES);
      ctr_fault = ctr_line_addr(case_meta_base, 21'd2);
      fail_left[data_fault] = DN_RETRIES;
      fail_left[ctr_fault] = 1;
      send_command('0, case_pages, case_key_id);
      wait_done("transient errors", 4000000, cycles);
      compare_image("transient errors");
      $display("tb_init: data line %h sent %0d times, counter line %h sent %0d times", data_fault,
               sends[data_fault], ctr_fault, sends[ctr_fault]);
      if (sends[data_fault] != 1 + DN_RETRIES || sends[ctr_fault] != 2)
        fail("failed writes not sent again the expected number of times");
      if (err_events != 0 || failed || valid_sets != 1)
        fail("errors that a retry cleared were reported");
    end

    // A write that keeps failing is logged as DN_FATAL and ends the command
    $display("tb_init: persistent downstream write error");
    setup_case("init_w9");
    lock_on_error = 1'b1;
    begin
      automatic logic [ADDR_W-1:0] mac_fault = mac_line_addr(case_meta_base, 28'd200);
      automatic bit seen_failed = 1'b0;
      automatic longint start;
      fail_left[mac_fault] = 1000;
      send_command('0, case_pages, case_key_id);
      start = cycle;
      while (!done && !failed && cycle - start < 4000000) @(posedge clk);
      seen_failed = failed;
      repeat (200) begin
        @(posedge clk);
        if (done || tree_valid_set) fail("command with a fatal write reported done");
      end
      $display(
          "tb_init: MAC line %h sent %0d times, %0d error events, cause %0d level %0d addr %h",
          mac_fault, sends[mac_fault], err_events, last_err.cause, last_err.level, last_err.addr);
      if (!seen_failed || busy) fail("fatal write did not fail the command");
      if (sends[mac_fault] != 1 + DN_RETRIES)
        fail($sformatf("failing line sent %0d times", sends[mac_fault]));
      if (err_events != 1 || last_err.cause != CAUSE_DN_FATAL || last_err.level != '0 ||
          last_err.addr != mac_fault)
        fail("fatal write not reported once as DN_FATAL with its line address");
      if (valid_sets != 0) fail("tree-valid set after a fatal write");
      if (b_due.size() != 0) fail("failed command left writes outstanding");
    end
    lock_on_error = 1'b0;
    locked = 1'b0;

    // A lock between retries stops them and fails the command
    $display("tb_init: lock while a write waits for its retry");
    setup_case("init_w9");
    lock_on_slverr = 1'b1;
    begin
      automatic logic [ADDR_W-1:0] node_fault = node_addr(case_meta_base, 3'd1, '0);
      automatic longint start;
      fail_left[node_fault] = 1000;
      send_command('0, case_pages, case_key_id);
      start = cycle;
      while (!done && !failed && cycle - start < 4000000) @(posedge clk);
      if (!failed || done) fail("lock between retries did not fail the command");
      repeat (100) @(posedge clk);
      $display("tb_init: level-1 node %h sent %0d times before the lock took effect", node_fault,
               sends[node_fault]);
      if (sends[node_fault] > 2) fail("retries went on after the lock");
      if (busy || err_events != 0 || valid_sets != 0 || b_due.size() != 0)
        fail("locked command left work behind or reported an error");
    end
    lock_on_slverr = 1'b0;
    locked = 1'b0;

    // Random lines fail up to the retry limit
    $display("tb_init: random transient downstream write errors");
    setup_case("init_w9");
    begin
      automatic int faults = 0;
      foreach (exp_dram[addr]) begin
        if ($urandom_range(9) == 0) begin
          fail_left[addr] = $urandom_range(DN_RETRIES, 1);
          faults++;
        end
      end
      send_command('0, case_pages, case_key_id);
      wait_done("random transient errors", 4000000, cycles);
      compare_image("random transient errors");
      foreach (fail_left[addr]) begin
        if (fail_left[addr] != 0) fail($sformatf("line %h not sent again", addr));
      end
      $display("tb_init: %0d lines failed and were sent again", faults);
      if (err_events != 0 || valid_sets != 1) fail("errors that a retry cleared were reported");
    end

    // A lock once every write has been issued still fails the command
    $display("tb_init: lock while the last writes are answered");
    setup_case("init_w9");
    begin
      automatic longint start;
      send_command('0, case_pages, case_key_id);
      start = cycle;
      while (dn_writes < exp_dram.size() && cycle - start < 4000000) @(posedge clk);
      @(negedge clk);
      locked = 1'b1;
      start  = cycle;
      while (!done && !failed && cycle - start < 10000) @(posedge clk);
      if (!failed || done) fail("lock during the last writes did not fail the command");
      repeat (5) @(posedge clk);
      if (busy || valid_sets != 0) fail("command locked at its end left busy or tree-valid set");
      locked = 1'b0;
    end

    // Whole window under random stalls
    run_case("init_w9", 1'b0);

    // Reset in mid-run, then a command in the first cycle after it
    $display("tb_init: reset during initialization");
    setup_case("init_w16");
    send_command('0, case_pages, case_key_id);
    repeat (3000) @(posedge clk);
    if (!busy) fail("engine not busy before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b1;
    repeat (3) @(negedge clk);
    if (cmd_ready || dn_req_ready && dn_req_valid) fail("port open in reset");
    rst_n = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid  = 1'b0;
    hwm_writes = 0;
    wait_done("init_w16 after reset", 4000000, cycles);
    compare_image("init_w16 after reset");

    // Open ports measure the streaming rate
    run_case("init_w16", 1'b1);
`endif

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #40000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
