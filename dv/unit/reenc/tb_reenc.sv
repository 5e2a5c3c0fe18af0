// Re-encryption engine testbench

module tb_reenc_env #(
    parameter string NAME = "reenc",
    parameter string FIRST_CASE = "reenc_a",
    parameter string SECOND_CASE = "",
    parameter int unsigned SLOTS = 4,
    parameter int unsigned RD_LAT = 40,
    parameter int unsigned WR_LAT = 20,
    parameter int unsigned LAT_JITTER = 8,
    parameter int unsigned STALL_PCT = 30,
    parameter int unsigned HOLD_CYCLES = 20,
    parameter int unsigned DN_ERR_PCT = 0,
    parameter bit TAMPER = 1'b0,
    parameter bit FATAL_READ = 1'b0,
    parameter bit FATAL_WRITE = 1'b0,
    parameter bit LOCK_MID = 1'b0,
    parameter bit LOCK_WAIT = 1'b0,
    parameter bit MAC_ERROR = 1'b0,
    parameter bit MAC_NO_LOCK = 1'b0,
    parameter bit RESET_MID = 1'b0,
    parameter bit CHECK_TIME = 1'b0
);
  import ume_pkg::*;

  localparam int unsigned TIMEOUT = 200000;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  task automatic fail(input string text);
    errors++;
    $error("%s: cycle %0d: %s", NAME, cycle, text);
  endtask

  // DUT
  cfg_t cfg;
  logic locked;
  logic req_valid, req_ready;
  reenc_req_t req;
  logic [LINE_IN_PAGE_W-1:0] req_line;
  logic done;
  page_idx_t done_page;
  logic trk_active;
  page_idx_t trk_page;
  logic trk_hold;
  logic mac_req_valid, mac_req_ready, mac_rsp_valid, mac_rsp_ready;
  mac_req_t mac_req;
  mac_rsp_t mac_rsp;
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
  logic busy;
  logic [NUM_KEYS-1:0] slot_busy;
  logic clk_en;

  ume_reenc #(
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (1'b0),
      .i_cfg          (cfg),
      .i_locked       (locked),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req          (req),
      .i_req_line     (req_line),
      .o_done         (done),
      .o_done_page    (done_page),
      .o_trk_active   (trk_active),
      .o_trk_page     (trk_page),
      .i_trk_hold     (trk_hold),
      .o_mac_req_valid(mac_req_valid),
      .i_mac_req_ready(mac_req_ready),
      .o_mac_req      (mac_req),
      .i_mac_rsp_valid(mac_rsp_valid),
      .o_mac_rsp_ready(mac_rsp_ready),
      .i_mac_rsp      (mac_rsp),
      .o_aes_req_valid(aes_req_valid),
      .i_aes_req_ready(aes_req_ready),
      .o_aes_req      (aes_req),
      .i_aes_rsp_valid(aes_rsp_valid),
      .o_aes_rsp_ready(aes_rsp_ready),
      .i_aes_rsp      (aes_rsp),
      .o_gh_req_valid (gh_req_valid),
      .i_gh_req_ready (gh_req_ready),
      .o_gh_req       (gh_req),
      .i_gh_rsp_valid (gh_rsp_valid),
      .o_gh_rsp_ready (gh_rsp_ready),
      .i_gh_rsp       (gh_rsp),
      .o_dn_req_valid (dn_req_valid),
      .i_dn_req_ready (dn_req_ready),
      .o_dn_req       (dn_req),
      .i_dn_rsp_valid (dn_rsp_valid),
      .i_dn_rsp       (dn_rsp),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_busy         (busy),
      .o_slot_busy    (slot_busy),
      .o_clk_en       (clk_en)
  );

  // Case: page image before and after
  logic [PAGE_ADDR_W-1:0] case_win_base;
  page_idx_t case_page;
  key_id_t case_key_id;
  key_t case_key;
  major_t case_old_major;
  major_t case_new_major;
  int case_skip;
  minor_t case_minor[LINES_PER_PAGE];
  line_t case_old_text[LINES_PER_PAGE];
  mac_t case_old_tag[LINES_PER_PAGE];
  line_t case_new_text[LINES_PER_PAGE];
  mac_t case_new_tag[LINES_PER_PAGE];
  key_t data_keys[NUM_KEYS];

  task automatic load_case(input string name);
    int file;
    string comment;
    logic [127:0] a, b, c, d, e, f, g;
    line_t old_text, new_text;
    logic [63:0] old_tag, new_tag;
    file = $fopen({"dv/tests/cases/", name, ".hex"}, "r");
    if (file == 0) $fatal(1, "cannot open case %s", name);
    void'($fgets(comment, file));
    void'($fscanf(file, "%h %h %h %h %h %h %h", a, b, c, d, e, f, g));
    case_win_base = PAGE_ADDR_W'(a);
    case_page = page_idx_t'(b);
    case_key_id = key_id_t'(c);
    case_key = d;
    case_old_major = major_t'(e);
    case_new_major = major_t'(f);
    case_skip = int'(g);
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      void'($fscanf(file, "%h %h %h %h %h %h", a, b, old_text, old_tag, new_text, new_tag));
      if (int'(a) != line) $fatal(1, "case %s: line %0d out of order", name, line);
      case_minor[line] = minor_t'(b);
      case_old_text[line] = old_text;
      case_old_tag[line] = old_tag;
      case_new_text[line] = new_text;
      case_new_tag[line] = new_tag;
    end
    $fclose(file);
    for (int k = 0; k < NUM_KEYS; k++) data_keys[k] = {$urandom, $urandom, $urandom, $urandom};
    data_keys[case_key_id] = case_key;
    $display("%s: case %s, page %h, key ID %0d, major %h to %h, overflowing line %0d", NAME, name,
             case_page, case_key_id, case_old_major, case_new_major, case_skip);
  endtask

  function automatic line_addr_t case_line_addr(input int line);
    return {case_win_base + PAGE_ADDR_W'(case_page), LINE_IN_PAGE_W'(line)};
  endfunction

  function automatic logic [WIN_LINE_W-1:0] case_win_line(input int line);
    return {case_page, LINE_IN_PAGE_W'(line)};
  endfunction

  // Stand-in settings and memories
  int tamper_line = -1;
  int fatal_line = -1;
  int unsigned ready_pct = 100 - STALL_PCT;
  line_t dram[line_addr_t];
  mac_t mac_mem[logic [WIN_LINE_W-1:0]];
  int attempts[logic [LINE_ADDR_W:0]];
  int fail_run[logic [LINE_ADDR_W:0]];
  int dn_errors_sent = 0;
  line_addr_t fatal_addr;
  bit fatal_armed = 1'b0;

  // AES pool and GHASH stand-ins
  localparam key_t NO_TREE_KEY = '0;

  tb_aes_standin u_aes (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_keys    (data_keys),
      .tree_key     (NO_TREE_KEY),
      .ready_pct    (ready_pct),
      .lat_min      (2),
      .lat_max      (20),
      .spread       (1'b0),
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
      .tree_key    (NO_TREE_KEY),
      .ready_pct   (ready_pct),
      .lat_min     (2),
      .lat_max     (8),
      .gh_req_valid(gh_req_valid),
      .gh_req_ready(gh_req_ready),
      .gh_req      (gh_req),
      .gh_rsp_valid(gh_rsp_valid),
      .gh_rsp_ready(gh_rsp_ready),
      .gh_rsp      (gh_rsp)
  );

  // MAC cache stand-in, a tag array answering in any order
  typedef struct {
    mac_rsp_t rsp;
    longint   due;
  } mac_item_t;

  mac_item_t mac_queue[$];
  longint mac_failed_at = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_req_ready <= 1'b0;
      mac_rsp_valid <= 1'b0;
      mac_queue.delete();
    end else begin
      if (mac_req_valid && mac_req_ready) begin
        mac_item_t item;
        item.rsp.src = mac_req.src;
        item.rsp.tag = mac_req.tag;
        item.rsp.error = MAC_ERROR && !mac_req.write &&
            (int'(mac_req.line[LINE_IN_PAGE_W-1:0]) == fatal_line);
        item.rsp.mac = '0;
        if (mac_req.write) begin
          mac_mem[mac_req.line] = mac_req.mac;
        end else begin
          item.rsp.mac = mac_mem.exists(mac_req.line) ? mac_mem[mac_req.line] : '0;
        end
        item.due = cycle + $urandom_range(16, 1);
        mac_queue.push_back(item);
      end
      if (!mac_rsp_valid || mac_rsp_ready) begin
        automatic int due[$];
        mac_rsp_valid <= 1'b0;
        foreach (mac_queue[i]) if (mac_queue[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          mac_rsp_valid <= 1'b1;
          mac_rsp <= mac_queue[pick].rsp;
          if (mac_queue[pick].rsp.error) mac_failed_at = cycle;
          mac_queue.delete(pick);
        end
      end
      mac_req_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // DRAM stand-in: sparse, with latency, interleaved beats and injected errors
  typedef struct {
    dn_req_t    req;
    axi_resp_e  resp;
    logic [1:0] bad_beats;
    int         beat;
    longint     due;
  } dn_item_t;

  dn_item_t dn_queue[$];

  function automatic axi_resp_e pick_resp(input logic write, input line_addr_t addr);
    logic [LINE_ADDR_W:0] key;
    key = {write, addr};
    if (!attempts.exists(key)) attempts[key] = 0;
    if (!fail_run.exists(key)) fail_run[key] = 0;
    attempts[key]++;
    if (fatal_armed && addr == fatal_addr && ((write && FATAL_WRITE) || (!write && FATAL_READ))) begin
      return ($urandom_range(1)) ? RESP_SLVERR : RESP_DECERR;
    end
    if (DN_ERR_PCT != 0 && $urandom_range(99) < DN_ERR_PCT && fail_run[key] < DN_RETRIES) begin
      fail_run[key]++;
      return ($urandom_range(1)) ? RESP_SLVERR : RESP_DECERR;
    end
    fail_run[key] = 0;
    return RESP_OKAY;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_req_ready <= 1'b0;
      dn_rsp_valid <= 1'b0;
      dn_queue.delete();
    end else begin
      dn_rsp_valid <= 1'b0;
      if (dn_req_valid && dn_req_ready) begin
        dn_item_t item;
        item.req = dn_req;
        item.resp = pick_resp(dn_req.cls == DN_DATA_WR, dn_req.line_addr);
        item.bad_beats = (item.resp == RESP_OKAY) ? 2'b00 : 2'($urandom_range(3, 1));
        item.beat = 0;
        item.due = cycle + ((dn_req.cls == DN_DATA_WR) ? WR_LAT : RD_LAT) +
            $urandom_range(LAT_JITTER);
        if (item.resp != RESP_OKAY) dn_errors_sent++;
        dn_queue.push_back(item);
      end
      begin
        automatic int due[$];
        foreach (dn_queue[i]) if (dn_queue[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          automatic dn_item_t item = dn_queue[pick];
          dn_rsp_valid <= 1'b1;
          dn_rsp.tag   <= item.req.tag;
          dn_rsp.write <= (item.req.cls == DN_DATA_WR);
          dn_rsp.beat  <= item.beat[0];
          dn_rsp.data  <= '0;
          if (item.req.cls == DN_DATA_WR) begin
            dn_rsp.resp <= item.resp;
            if (item.resp == RESP_OKAY) dram[item.req.line_addr] = item.req.data;
            dn_queue.delete(pick);
          end else begin
            dn_rsp.resp <= item.bad_beats[item.beat] ? item.resp : RESP_OKAY;
            if (dram.exists(item.req.line_addr)) begin
              dn_rsp.data <= dram[item.req.line_addr][item.beat*DATA_W+:DATA_W];
            end
            if (item.beat == 0) begin
              item.beat = 1;
              item.due = cycle + $urandom_range(3);
              dn_queue[pick] = item;
            end else begin
              dn_queue.delete(pick);
            end
          end
        end
      end
      dn_req_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Tree top stand-in: an error locks in the next cycle
  int lock_after_writes = -1;
  longint lock_at = -1;
  int writes_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
    end else if (err_valid) begin
      locked <= 1'b1;
    end else if (lock_after_writes >= 0 && writes_taken >= lock_after_writes) begin
      locked <= 1'b1;
    end else if (lock_at >= 0 && cycle >= lock_at) begin
      locked <= 1'b1;
    end else if (mac_failed_at >= 0 && cycle >= mac_failed_at + 2 && !MAC_NO_LOCK) begin
      // The MAC cache logs its own fatal fill, and the lock follows
      locked <= 1'b1;
    end
  end

  // Tracker stand-in: old copies on the page for a while after the hand-over
  int hold_left = 0;
  page_idx_t hold_page;

  assign trk_hold = trk_active && (trk_page == hold_page) && (hold_left > 0);

  always @(posedge clk) begin
    if (hold_left > 0 && trk_active) hold_left--;
  end

  // Monitors
  typedef struct {
    cause_e cause;
    level_t level;
    logic [ADDR_W-1:0] addr;
  } err_seen_t;

  err_seen_t errs[$];
  int done_count = 0;
  page_idx_t last_done_page;
  int new_iv_seen[logic [IV_W-1:0]];
  int old_hashes[LINES_PER_PAGE];
  int new_hashes[LINES_PER_PAGE];
  int stray_hashes = 0;
  int rd_taken = 0;

  // Name the line and direction of a GHASH pass from the text it covers
  function automatic void count_hash(input line_t data);
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      if (data === case_old_text[line]) begin
        old_hashes[line]++;
        return;
      end
      if (data === case_new_text[line]) begin
        new_hashes[line]++;
        return;
      end
    end
    stray_hashes++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid) begin
        err_seen_t item;
        item.cause = err.cause;
        item.level = err.level;
        item.addr  = err.addr;
        errs.push_back(item);
        $display("%s: cycle %0d: error cause %0d level %0d address %h", NAME, cycle, err.cause,
                 err.level, err.addr);
      end
      if (done) begin
        done_count++;
        last_done_page = done_page;
      end
      if (trk_hold && (dn_req_valid || mac_req_valid || aes_req_valid || gh_req_valid)) begin
        fail("request issued while the tracker holds old copies");
      end
      if (locked && (dn_req_valid || mac_req_valid)) begin
        fail("downstream or MAC request presented while locked");
      end
      if ((busy || req_valid) && !slot_busy[case_key_id]) fail("key slot not marked busy");
      if (busy && (!trk_active || trk_page != case_page)) fail("tracker page not shown");
      if (dn_req_valid && dn_req_ready) begin
        int line;
        line = int'(dn_req.line_addr[LINE_IN_PAGE_W-1:0]);
        if (dn_req.line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W] !=
            case_win_base + PAGE_ADDR_W'(case_page)) begin
          fail($sformatf("downstream access outside the page: %h", dn_req.line_addr));
        end
        if (line == case_skip) fail("overflowing line accessed");
        if (dn_req.cls == DN_DATA_WR) begin
          writes_taken++;
          if (dn_req.strb != '1) fail("write without all strobes");
        end else if (dn_req.cls == DN_DATA_RD) begin
          rd_taken++;
        end else begin
          fail("metadata class used");
        end
      end
      if (mac_req_valid && mac_req_ready) begin
        if (mac_req.src != MAC_SRC_REENC) fail("MAC request from the wrong source");
        if (mac_req.line[WIN_LINE_W-1:LINE_IN_PAGE_W] != case_page)
          fail("MAC line outside the page");
        if (int'(mac_req.line[LINE_IN_PAGE_W-1:0]) == case_skip) fail("overflowing tag accessed");
      end
      if (aes_req_valid && aes_req_ready) begin
        logic [IV_W-1:0] iv;
        iv = aes_req.data[127:32];
        if (aes_req.key.tree || aes_req.key.slot != case_key_id) fail("AES job with the wrong key");
        if (aes_req.raw || aes_req.mask != '1) fail("AES job not a whole line");
        if (aes_req.data[31:0] != 0) fail("AES counter field not zero");
        if (iv[MINOR_W+:MAJOR_W] == case_new_major) begin
          if (iv[MINOR_W-1:0] != 0) fail("new pad with a minor other than 0");
          if (new_iv_seen.exists(iv)) fail($sformatf("new IV %h used twice", iv));
          new_iv_seen[iv] = 1;
        end else if (iv[MINOR_W+:MAJOR_W] != case_old_major) begin
          fail("AES job with an unknown major");
        end
      end
      if (gh_req_valid && gh_req_ready) begin
        if (gh_req.key.tree || gh_req.key.slot != case_key_id)
          fail("GHASH pass with the wrong key");
        if (gh_req.mode != GH_MODE_LINE) fail("GHASH pass not in line mode");
        count_hash(gh_req.data);
      end
    end
  end

  // Load a page into the stand-ins and hand it over
  longint page_start;
  longint page_cycles;

  task automatic program_page(input string name);
    load_case(name);
    cfg = '0;
    cfg.win_base = case_win_base;
    cfg.win_pages = WIN_PAGES_W'(1 << PAGE_IDX_W);
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      dram[case_line_addr(line)]   = case_old_text[line];
      mac_mem[case_win_line(line)] = case_old_tag[line];
    end
    new_iv_seen.delete();
    old_hashes   = '{default: 0};
    new_hashes   = '{default: 0};
    stray_hashes = 0;
    attempts.delete();
    fail_run.delete();
    errs.delete();
    writes_taken = 0;
    rd_taken = 0;
    dn_errors_sent = 0;
    done_count = 0;
    hold_left = HOLD_CYCLES + $urandom_range(HOLD_CYCLES);
    hold_page = case_page;
    req.page = case_page;
    req.key_id = case_key_id;
    req.old_major = case_old_major;
    for (int line = 0; line < LINES_PER_PAGE; line++) req.old_minor[line] = case_minor[line];
    req.new_major = case_new_major;
    req_line = LINE_IN_PAGE_W'(case_skip);
  endtask

  task automatic hand_over();
    req_valid <= 1'b1;
    do @(posedge clk); while (!req_ready);
    page_start = cycle;
    req_valid <= 1'b0;
  endtask

  task automatic wait_done();
    longint limit;
    limit = cycle + TIMEOUT;
    while (done_count == 0 && cycle < limit) @(posedge clk);
    page_cycles = cycle - page_start;
    if (done_count == 0) fail("page never finished");
    else if (last_done_page != case_page) fail("done names the wrong page");
    @(posedge clk);
    if (busy) fail("busy after done");
    if (done_count > 1) fail("done pulsed twice");
  endtask

  // Every line re-encrypted exactly as the reference says
  task automatic check_clean();
    int wrong = 0;
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      if (dram[case_line_addr(line)] !== case_new_text[line]) begin
        wrong++;
        if (wrong < 5) fail($sformatf("line %0d ciphertext differs", line));
      end
      if (mac_mem[case_win_line(line)] !== case_new_tag[line]) begin
        wrong++;
        if (wrong < 5) fail($sformatf("line %0d tag differs", line));
      end
    end
    if (errs.size() != 0) fail("error reported on a clean page");
    if (new_iv_seen.size() != LINES_PER_PAGE - 1) fail("not every line got new pads");
    check_hashes(1'b1);
    $display("%s: %0d lines and tags compared, %0d wrong", NAME, 2 * LINES_PER_PAGE, wrong);
  endtask

  // One GHASH pass per line in each direction, none for the overflowing line or other text
  task automatic check_hashes(input bit whole);
    int wrong = 0;
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      int expected = (line == case_skip) ? 0 : 1;
      bit bad;
      if (whole) bad = (old_hashes[line] != expected) || (new_hashes[line] != expected);
      else bad = (old_hashes[line] > expected) || (new_hashes[line] > expected);
      if (bad) begin
        wrong++;
        if (wrong < 5) begin
          fail($sformatf(
               "line %0d hashed %0d times under the old counter and %0d under the new",
               line,
               old_hashes[line],
               new_hashes[line]
               ));
        end
      end
    end
    if (stray_hashes > ((tamper_line >= 0) ? 1 : 0)) begin
      fail($sformatf("%0d GHASH passes over text of no line", stray_hashes));
    end
    $display("%s: GHASH passes checked, %0d lines wrong, %0d over other text", NAME, wrong,
             stray_hashes);
  endtask

  // Each line holds either its old or its new text and tag, never anything else
  task automatic check_partial(output int converted);
    converted = 0;
    check_hashes(1'b0);
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      line_t text = dram[case_line_addr(line)];
      mac_t  tag = mac_mem[case_win_line(line)];
      if (line == tamper_line) continue;
      if (text !== case_old_text[line] && text !== case_new_text[line]) begin
        fail($sformatf("line %0d holds neither old nor new text", line));
      end
      if (tag !== case_old_tag[line] && tag !== case_new_tag[line]) begin
        fail($sformatf("line %0d holds neither old nor new tag", line));
      end
      if (text === case_new_text[line] && line != case_skip) converted++;
    end
  endtask

  task automatic expect_one_error(input cause_e cause, input int line);
    logic [ADDR_W-1:0] addr;
    addr = {case_line_addr(line), {LINE_OFS_W{1'b0}}};
    if (errs.size() != 1) begin
      fail($sformatf("%0d errors reported, expected one", errs.size()));
    end else begin
      if (errs[0].cause != cause) fail($sformatf("cause %0d, expected %0d", errs[0].cause, cause));
      if (errs[0].level != 0) fail("error level not 0");
      if (errs[0].addr != addr) fail($sformatf("address %h, expected %h", errs[0].addr, addr));
    end
  endtask

  function automatic int pick_line();
    int line;
    do line = $urandom_range(LINES_PER_PAGE - 1); while (line == case_skip);
    return line;
  endfunction

  // Outputs must be quiet while in reset
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      if (dn_req_valid || mac_req_valid || aes_req_valid || gh_req_valid || done || err_valid ||
          busy) begin
        fail("output active in reset");
      end
    end
  end

  initial begin
    int converted;
    rst_n = 1'b0;
    locked = 1'b0;
    req_valid = 1'b0;
    req = '0;
    req_line = '0;
    cfg = '0;
    case_key_id = '0;
    case_page = '0;
    hold_page = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    program_page(FIRST_CASE);
    if (TAMPER) begin
      // Draw the bit first, because Verilator evaluates the index of a
      // compound assignment twice and may then flip nothing
      automatic int unsigned flip_bit;
      tamper_line = pick_line();
      if ($urandom_range(1)) begin
        flip_bit = $urandom_range(LINE_BITS - 1);
        dram[case_line_addr(tamper_line)][flip_bit] ^= 1'b1;
        $display("%s: ciphertext of line %0d flipped", NAME, tamper_line);
      end else begin
        flip_bit = $urandom_range(MAC_W - 1);
        mac_mem[case_win_line(tamper_line)][flip_bit] ^= 1'b1;
        $display("%s: tag of line %0d flipped", NAME, tamper_line);
      end
    end
    if (MAC_ERROR) begin
      fatal_line = pick_line();
      $display("%s: the tag fill of line %0d fails", NAME, fatal_line);
    end
    if (LOCK_WAIT) begin
      lock_at = cycle + $urandom_range(HOLD_CYCLES / 2, 2);
      $display("%s: lock at cycle %0d while old copies are held", NAME, lock_at);
    end
    if (FATAL_READ || FATAL_WRITE) begin
      fatal_line  = pick_line();
      fatal_addr  = case_line_addr(fatal_line);
      fatal_armed = 1'b1;
      $display("%s: every %s of line %0d fails", NAME, FATAL_READ ? "read" : "write", fatal_line);
    end
    if (LOCK_MID) begin
      lock_after_writes = $urandom_range(40, 3);
      $display("%s: lock after %0d writes", NAME, lock_after_writes);
    end
    hand_over();

    if (RESET_MID) begin
      // Reset once part of the page is written, then hand over the next page at once
      automatic int reset_at = $urandom_range(40, 5);
      while (writes_taken < reset_at) @(posedge clk);
      $display("%s: cycle %0d: reset after %0d writes", NAME, cycle, writes_taken);
      rst_n <= 1'b0;
      repeat ($urandom_range(6, 2)) @(posedge clk);
      program_page(SECOND_CASE);
      rst_n <= 1'b1;
      req_valid <= 1'b1;
      @(posedge clk);
      if (!req_ready) fail("page not taken in the first cycle after reset");
      page_start = cycle;
      req_valid <= 1'b0;
      wait_done();
      check_clean();
    end else begin
      wait_done();
      $display("%s: page took %0d cycles, %0d reads, %0d writes, %0d downstream errors", NAME,
               page_cycles, rd_taken, writes_taken, dn_errors_sent);
      if (TAMPER) begin
        expect_one_error(CAUSE_REENC_TAG, tamper_line);
        check_partial(converted);
        if (dram[case_line_addr(tamper_line)] === case_new_text[tamper_line]) begin
          fail("tampered line was written");
        end
        $display("%s: %0d lines converted before the stop", NAME, converted);
      end else if (FATAL_READ || FATAL_WRITE) begin
        automatic logic [LINE_ADDR_W:0] key = {FATAL_WRITE, fatal_addr};
        expect_one_error(CAUSE_DN_FATAL, fatal_line);
        if (!attempts.exists(key) || attempts[key] != 1 + DN_RETRIES) begin
          fail($sformatf(
               "line tried %0d times, expected %0d",
               attempts.exists(
                   key
               ) ? attempts[key] : 0,
               1 + DN_RETRIES
               ));
        end
        check_partial(converted);
        $display("%s: %0d attempts on the failing line, %0d lines converted", NAME, attempts[key],
                 converted);
      end else if (LOCK_WAIT) begin
        if (errs.size() != 0) fail("error reported on a lock");
        if (rd_taken != 0 || writes_taken != 0) fail("downstream access after a lock in the wait");
        check_partial(converted);
        if (converted != 0) fail("line converted after a lock in the wait");
      end else if (MAC_ERROR) begin
        if (errs.size() != 0) fail("engine reported the MAC cache's own error");
        check_partial(converted);
        if (mac_mem[case_win_line(
                fatal_line
            )] !== case_old_tag[fatal_line] || dram[case_line_addr(
                fatal_line
            )] !== case_old_text[fatal_line]) begin
          fail("line with a failed tag fill was written");
        end
        $display("%s: %0d lines converted before the stop", NAME, converted);
      end else if (LOCK_MID) begin
        if (errs.size() != 0) fail("error reported on a lock");
        check_partial(converted);
        if (converted >= LINES_PER_PAGE - 1) fail("every line converted despite the lock");
        $display("%s: %0d lines converted before the lock", NAME, converted);
      end else begin
        check_clean();
        if (DN_ERR_PCT != 0 && dn_errors_sent == 0) fail("no downstream error injected");
        if (CHECK_TIME) begin
          // Four lines in flight must hide most of the DRAM latency
          automatic longint limit = (LINES_PER_PAGE - 1) * RD_LAT / 2;
          $display("%s: %0d cycles against a limit of %0d", NAME, page_cycles, limit);
          if (page_cycles > limit) fail("page too slow");
        end
      end
      if (SECOND_CASE != "") begin
        fatal_armed = 1'b0;
        tamper_line = -1;
        fatal_line = -1;
        lock_after_writes = -1;
        lock_at = -1;
        mac_failed_at = -1;
        if (locked) begin
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
        end
        program_page(SECOND_CASE);
        hand_over();
        wait_done();
        $display("%s: page took %0d cycles, %0d downstream errors", NAME, page_cycles,
                 dn_errors_sent);
        check_clean();
      end
    end

    repeat (20) @(posedge clk);
    if (clk_en) fail("clock enable high when idle");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

// Two clean pages back to back, timed
module tb_reenc_clean;
  tb_reenc_env #(
      .NAME("reenc_clean"),
      .FIRST_CASE("reenc_a"),
      .SECOND_CASE("reenc_b"),
      .STALL_PCT(10),
      .LAT_JITTER(4),
      .CHECK_TIME(1'b1)
  ) env ();
endmodule

// Heavy stalls everywhere on a page whose overflowing line is line 0
module tb_reenc_stall;
  tb_reenc_env #(
      .NAME("reenc_stall"),
      .FIRST_CASE("reenc_c"),
      .STALL_PCT(60),
      .RD_LAT(5),
      .WR_LAT(3),
      .LAT_JITTER(30)
  ) env ();
endmodule

// One flipped bit in a line or its tag
module tb_reenc_tamper;
  tb_reenc_env #(
      .NAME("reenc_tamper"),
      .FIRST_CASE("reenc_a"),
      .SECOND_CASE("reenc_c"),
      .TAMPER(1'b1)
  ) env ();
endmodule

// Transient downstream errors on reads and writes
module tb_reenc_dn_retry;
  tb_reenc_env #(
      .NAME("reenc_dn_retry"),
      .FIRST_CASE("reenc_b"),
      .DN_ERR_PCT(20)
  ) env ();
endmodule

// A line whose read never succeeds
module tb_reenc_read_fatal;
  tb_reenc_env #(
      .NAME("reenc_read_fatal"),
      .FIRST_CASE("reenc_a"),
      .SECOND_CASE("reenc_b"),
      .FATAL_READ(1'b1)
  ) env ();
endmodule

// A line whose write never succeeds
module tb_reenc_write_fatal;
  tb_reenc_env #(
      .NAME("reenc_write_fatal"),
      .FIRST_CASE("reenc_c"),
      .FATAL_WRITE(1'b1)
  ) env ();
endmodule

// Lock in the middle of a page
module tb_reenc_lock;
  tb_reenc_env #(
      .NAME("reenc_lock"),
      .FIRST_CASE("reenc_b"),
      .LOCK_MID(1'b1)
  ) env ();
endmodule

// Long wait on tracker entries holding old counters
module tb_reenc_hold;
  tb_reenc_env #(
      .NAME("reenc_hold"),
      .FIRST_CASE("reenc_c"),
      .HOLD_CYCLES(400)
  ) env ();
endmodule

// Reset in the middle of a page, next page in the first cycle after it
module tb_reenc_reset;
  tb_reenc_env #(
      .NAME("reenc_reset"),
      .FIRST_CASE("reenc_a"),
      .SECOND_CASE("reenc_b"),
      .RESET_MID(1'b1)
  ) env ();
endmodule

// Lock while tracker entries still hold old copies, then a clean page after reset
module tb_reenc_lock_wait;
  tb_reenc_env #(
      .NAME("reenc_lock_wait"),
      .FIRST_CASE("reenc_a"),
      .SECOND_CASE("reenc_c"),
      .HOLD_CYCLES(200),
      .LOCK_WAIT(1'b1)
  ) env ();
endmodule

// A tag fill that the MAC cache gives up on
module tb_reenc_mac_error;
  tb_reenc_env #(
      .NAME("reenc_mac_error"),
      .FIRST_CASE("reenc_b"),
      .MAC_ERROR(1'b1)
  ) env ();
endmodule

// A failed tag fill stops the page but no lock follows, and the next page comes at once
module tb_reenc_mac_error_next;
  tb_reenc_env #(
      .NAME("reenc_mac_error_next"),
      .FIRST_CASE("reenc_b"),
      .SECOND_CASE("reenc_a"),
      .MAC_ERROR(1'b1),
      .MAC_NO_LOCK(1'b1)
  ) env ();
endmodule

// Two slots, with transient downstream errors
module tb_reenc_two_slots;
  tb_reenc_env #(
      .NAME("reenc_two_slots"),
      .FIRST_CASE("reenc_c"),
      .SECOND_CASE("reenc_a"),
      .SLOTS(2),
      .DN_ERR_PCT(10)
  ) env ();
endmodule

// A page that overflowed for want of a free entry, with minors short of 127, then a second page
module tb_reenc_full;
  tb_reenc_env #(
      .NAME("reenc_full"),
      .FIRST_CASE("reenc_d"),
      .SECOND_CASE("reenc_a"),
      .STALL_PCT(20)
  ) env ();
endmodule
