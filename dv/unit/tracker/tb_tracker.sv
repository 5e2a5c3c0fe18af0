// Tracker testbench

module tb_tracker;
  import ume_pkg::*;
  import ume_tb_crypto_pkg::aes128_encrypt;
  import ume_tb_crypto_pkg::ghash4;

  localparam int unsigned READS = 32;
  localparam int unsigned WRITES = 16;
  localparam logic [PAGE_ADDR_W-1:0] WIN_BASE = 28'h100;
  localparam int unsigned WIN_PAGES = 64;
  localparam int unsigned IMAGE_LINES = 64;
  localparam int unsigned FRESH_PAGE = 8;
  localparam int unsigned TIMEOUT = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------

  logic rd_alloc_valid = 1'b0;
  logic rd_alloc_ready;
  logic rd_all_held;
  trk_alloc_t rd_alloc;
  logic [ID_W-1:0] rd_alloc_id;
  logic rd_alloc_last;
  logic [$clog2(READS)-1:0] rd_alloc_idx;
  logic [$clog2(READS)-1:0] rd_rsp_idx;
  logic wr_alloc_valid = 1'b0;
  logic wr_alloc_ready;
  trk_alloc_t wr_alloc;
  logic [ID_W-1:0] wr_alloc_id;
  logic [$clog2(WRITES)-1:0] wr_alloc_idx;
  logic [$clog2(WRITES)-1:0] wr_rsp_idx;
  logic wr_data_valid = 1'b0;
  logic [$clog2(WRITES)-1:0] wr_data_idx;
  line_t wr_data;
  logic [LINE_BYTES-1:0] wr_strb;
  logic rd_rsp_valid;
  logic rd_rsp_ready = 1'b1;
  line_t rd_rsp_data;
  axi_resp_e rd_rsp_resp;
  logic wr_rsp_valid;
  logic wr_rsp_ready = 1'b1;
  axi_resp_e wr_rsp_resp;
  logic ctr_req_valid;
  logic ctr_req_ready = 1'b0;
  ctr_req_t ctr_req;
  logic ctr_rsp_valid = 1'b0;
  logic ctr_rsp_ready;
  ctr_rsp_t ctr_rsp;
  logic mac_req_valid;
  logic mac_req_ready = 1'b0;
  mac_req_t mac_req;
  logic mac_rsp_valid = 1'b0;
  logic mac_rsp_ready;
  mac_rsp_t mac_rsp;
  logic aes_req_valid;
  logic aes_req_ready = 1'b0;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid = '0;
  logic [AES_LANES-1:0] aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;
  logic gh_req_valid;
  logic gh_req_ready = 1'b0;
  gh_req_t gh_req;
  logic gh_rsp_valid = 1'b0;
  logic gh_rsp_ready;
  gh_rsp_t gh_rsp;
  chan_setting_t chan_setting;
  logic [CHANNELS-1:0] dn_req_valid;
  logic [CHANNELS-1:0] dn_req_ready = '0;
  dn_req_t [CHANNELS-1:0] dn_req;
  logic dn_rsp_valid = 1'b0;
  dn_rsp_t dn_rsp;
  logic dn_rd_valid = 1'b0;
  dn_rsp_t dn_rd;
  logic err_valid;
  err_evt_t err;
  logic refuse_valid;
  refuse_e refuse_reason;
  logic [NUM_KEYS-1:0] slot_busy;
  logic locked = 1'b0;
  logic reenc_active = 1'b0;
  page_idx_t reenc_page = '0;
  logic reenc_hold;
  logic init_active = 1'b0;
  page_idx_t init_page = '0;
  logic [WIN_PAGES_W-1:0] init_pages = '0;
  logic busy;

  ume_tracker #(
      .READ_ENTRIES (READS),
      .WRITE_ENTRIES(WRITES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_locked        (locked),
      .i_rd_alloc_valid(rd_alloc_valid),
      .o_rd_alloc_ready(rd_alloc_ready),
      .o_rd_all_held   (rd_all_held),
      .i_rd_alloc      (rd_alloc),
      .i_rd_alloc_id   (rd_alloc_id),
      .i_rd_alloc_last (rd_alloc_last),
      .o_rd_alloc_idx  (rd_alloc_idx),
      .i_wr_alloc_valid(wr_alloc_valid),
      .o_wr_alloc_ready(wr_alloc_ready),
      .i_wr_alloc      (wr_alloc),
      .i_wr_alloc_id   (wr_alloc_id),
      .o_wr_alloc_idx  (wr_alloc_idx),
      .i_wr_data_valid (wr_data_valid),
      .i_wr_data_idx   (wr_data_idx),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .o_rd_rsp_valid  (rd_rsp_valid),
      .i_rd_rsp_ready  (rd_rsp_ready),
      .o_rd_rsp_idx    (rd_rsp_idx),
      .o_rd_rsp_data   (rd_rsp_data),
      .o_rd_rsp_resp   (rd_rsp_resp),
      .o_wr_rsp_valid  (wr_rsp_valid),
      .i_wr_rsp_ready  (wr_rsp_ready),
      .o_wr_rsp_idx    (wr_rsp_idx),
      .o_wr_rsp_resp   (wr_rsp_resp),
      .o_ctr_req_valid (ctr_req_valid),
      .i_ctr_req_ready (ctr_req_ready),
      .o_ctr_req       (ctr_req),
      .i_ctr_rsp_valid (ctr_rsp_valid),
      .o_ctr_rsp_ready (ctr_rsp_ready),
      .i_ctr_rsp       (ctr_rsp),
      .o_mac_req_valid (mac_req_valid),
      .i_mac_req_ready (mac_req_ready),
      .o_mac_req       (mac_req),
      .i_mac_rsp_valid (mac_rsp_valid),
      .o_mac_rsp_ready (mac_rsp_ready),
      .i_mac_rsp       (mac_rsp),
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
      .i_chan          (chan_setting),
      .o_dn_req_valid  (dn_req_valid),
      .i_dn_req_ready  (dn_req_ready),
      .o_dn_req        (dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .i_dn_rd_valid   (dn_rd_valid),
      .i_dn_rd         (dn_rd),
      .o_err_valid     (err_valid),
      .o_err           (err),
      .o_refuse_valid  (refuse_valid),
      .o_refuse_reason (refuse_reason),
      .o_slot_busy     (slot_busy),
      .i_reenc_active  (reenc_active),
      .i_reenc_page    (reenc_page),
      .o_reenc_hold    (reenc_hold),
      .i_init_active   (init_active),
      .i_init_page     (init_page),
      .i_init_pages    (init_pages),
      .o_rd_init_wait  (),
      .o_wr_init_wait  (),
      .o_busy          (busy)
  );

  // -------------------------------------------------------------------------
  // Channel setting, fixed from time 0
  // -------------------------------------------------------------------------

  int channels = 1;
  int granule = 1;

  // Take the straps from the plusargs before the first clock edge
  task automatic read_setting();
    void'($value$plusargs("channels=%d", channels));
    void'($value$plusargs("granule=%d", granule));
    if (!(channels inside {1, 2}) || !(granule inside {0, 1, 2})) begin
      $fatal(1, "channels %0d and granule %0d are not a valid setting", channels, granule);
    end
    chan_setting = '{two: (channels == 2), granule: 2'(granule)};
  endtask

  // Channel of a line: a[G] ^ a[G+8] ^ a[G+16] for a granule of 2^G bytes
  function automatic int chan_at(input line_addr_t line_addr, input int code);
    automatic logic [ADDR_W-1:0] addr = {line_addr, LINE_OFS_W'(0)};
    automatic int g = 7 + code;
    return int'(addr[g] ^ addr[g+8] ^ addr[g+16]);
  endfunction

  function automatic int chan_of(input line_addr_t line_addr);
    return (channels == 1) ? 0 : chan_at(line_addr, granule);
  endfunction

  // Check both channel functions against the worked examples
  task automatic check_channel_function();
    localparam int unsigned EXAMPLES = 10;
    logic [ADDR_W-1:0] addrs[EXAMPLES] = '{
        40'h0,
        40'h80,
        40'h100,
        40'h180,
        40'h200,
        40'h8000,
        40'h8080,
        40'h10000,
        40'h1000080,
        40'h80_0000_0100
    };
    int expected[EXAMPLES][3] = '{
        '{0, 0, 0},
        '{1, 0, 0},
        '{0, 1, 0},
        '{1, 1, 0},
        '{0, 0, 1},
        '{1, 0, 0},
        '{0, 0, 0},
        '{0, 1, 0},
        '{1, 1, 0},
        '{0, 1, 0}
    };
    line_addr_t line_addr;
    chan_setting_t setting;
    int from_package;
    int from_testbench;
    for (int i = 0; i < EXAMPLES; i++) begin
      line_addr = addrs[i][ADDR_W-1:LINE_OFS_W];
      for (int code = 0; code < 3; code++) begin
        setting = '{two: 1'b1, granule: 2'(code)};
        from_package = int'(line_channel(line_addr, setting));
        from_testbench = chan_at(line_addr, code);
        if (from_package != expected[i][code] || from_testbench != expected[i][code]) begin
          errors++;
          $error("channel of %h at granule code %0d: package %0d, testbench %0d, expected %0d",
                 addrs[i], code, from_package, from_testbench, expected[i][code]);
        end
      end
      if (line_channel(line_addr, '{two: 1'b0, granule: 2'd1}) != 1'b0) begin
        errors++;
        $error("channel of %h is not 0 in one-channel mode", addrs[i]);
      end
    end
    $display("[%0d] channel function checked on %0d worked examples", cycle, EXAMPLES);
  endtask

  // -------------------------------------------------------------------------
  // Knobs of the stand-ins
  // -------------------------------------------------------------------------

  int stall_pct = 0;
  int ctr_lat_max = 0;
  int mac_lat_max = 0;
  int aes_lat_max = 0;
  int gh_lat_extra = 0;
  int dn_lat_min = 4;
  int dn_lat_max = 4;
  bit dn_in_order = 1'b0;

  function automatic bit stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  function automatic int lat(input int max);
    return (max == 0) ? 0 : $urandom_range(max);
  endfunction

  // -------------------------------------------------------------------------
  // Reference state
  // -------------------------------------------------------------------------

  block_t keys[NUM_KEYS];
  line_t plain_ref[line_addr_t];
  line_t dram[line_addr_t];
  mac_t mac_store[logic [WIN_LINE_W-1:0]];
  int dn_fail[line_addr_t];
  bit mac_fail[logic [WIN_LINE_W-1:0]];
  bit ctr_fail_page[page_idx_t];

  typedef struct {
    major_t major;
    key_id_t key_id;
    minor_t minor[LINES_PER_PAGE];
    bit busy;
  } page_t;
  page_t pages[page_idx_t];

  function automatic line_addr_t line_of(input int unsigned page, input int unsigned line);
    return {WIN_BASE + PAGE_ADDR_W'(page), LINE_IN_PAGE_W'(line)};
  endfunction

  function automatic page_idx_t page_of(input line_addr_t line_addr);
    return page_idx_t'(line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W] - WIN_BASE);
  endfunction

  function automatic logic [WIN_LINE_W-1:0] win_line_of(input line_addr_t line_addr);
    return {page_of(line_addr), line_addr[LINE_IN_PAGE_W-1:0]};
  endfunction

  function automatic logic [IV_W-1:0] iv_of(input line_addr_t line_addr, input major_t major,
                                            input minor_t minor);
    return {line_addr, major, minor};
  endfunction

  // Seal a line as the contract defines it
  task automatic seal(input block_t key, input logic [IV_W-1:0] iv, input line_t plain,
                      output line_t cipher, output mac_t tag);
    logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] blocks;
    block_t h;
    block_t x;
    for (int j = 0; j < BLOCKS_PER_LINE; j++) begin
      blocks[j] = line_block(plain, j) ^ aes128_encrypt(key, {iv, 32'(j + 2)});
    end
    cipher = blocks_to_line(blocks);
    h = aes128_encrypt(key, '0);
    x = ghash4(h, blocks[0], blocks[1], blocks[2], blocks[3], {64'd0, 64'd512});
    tag = (x ^ aes128_encrypt(key, {iv, 32'd1})) >> 64;
  endtask

  // Open a sealed line, failing when the tag does not match
  task automatic unseal(input block_t key, input logic [IV_W-1:0] iv, input line_t cipher,
                        input mac_t tag, output line_t plain, output bit ok);
    line_t resealed;
    mac_t expected;
    logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] blocks;
    for (int j = 0; j < BLOCKS_PER_LINE; j++) begin
      blocks[j] = line_block(cipher, j) ^ aes128_encrypt(key, {iv, 32'(j + 2)});
    end
    plain = blocks_to_line(blocks);
    seal(key, iv, plain, resealed, expected);
    ok = (expected == tag);
  endtask

  // -------------------------------------------------------------------------
  // Front-end driver and scoreboard
  // -------------------------------------------------------------------------

  typedef struct {
    trk_alloc_t alloc;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
    axi_resp_e resp;
    bit check_data;
    int unsigned seq;
    logic [ID_W-1:0] id;
    bit last;
  } op_t;

  typedef struct {
    line_addr_t line_addr;
    line_t data;
    axi_resp_e resp;
    bit check_data;
    trk_cls_e cls;
    key_id_t key_id;
    int unsigned seq;
    logic [ID_W-1:0] id;
    bit last;
  } expect_t;

  // Expected completions by entry, and the order each ID must keep
  op_t rd_todo[$];
  op_t wr_todo[$];
  expect_t rd_expect[int];
  expect_t wr_expect[int];
  int unsigned rd_id_order[int][$];
  int unsigned wr_id_order[int][$];
  bit rd_in_burst = 1'b0;
  logic [ID_W-1:0] rd_burst_id;
  int unsigned rd_overtakes = 0;
  int unsigned op_seq = 0;
  int unsigned rd_done_count = 0;
  int unsigned last_done = 0;
  int unsigned wr_done_count = 0;
  int unsigned err_count = 0;
  err_evt_t err_seen[$];
  int unsigned refuse_count = 0;

  // Each ID answers in the order its lines were allocated
  function automatic void check_order(input bit write, input expect_t exp);
    automatic int unsigned front;
    if (write ? (wr_id_order[exp.id].size() == 0) : (rd_id_order[exp.id].size() == 0)) begin
      errors++;
      $error("line %h: answer for ID %0d that has none outstanding", exp.line_addr, exp.id);
      return;
    end
    front = write ? wr_id_order[exp.id].pop_front() : rd_id_order[exp.id].pop_front();
    if (front != exp.seq) begin
      errors++;
      $error("%s of line %h: ID %0d answered out of order", write ? "write" : "read",
             exp.line_addr, exp.id);
    end
  endfunction

  function automatic line_t merge(input line_t old, input line_t data,
                                  input logic [LINE_BYTES-1:0] strb);
    automatic line_t result = old;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  // Write data follows its allocation by a few cycles, in allocation order
  typedef struct {
    int idx;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
    int unsigned due;
  } wr_data_t;
  wr_data_t wr_data_todo[$];
  int data_lat_min = 0;
  int data_lat_max = 4;
  bit hold_wdata = 1'b0;

  always @(posedge clk) begin
    wr_data_valid <= 1'b0;
    if (rst_n && !hold_wdata && wr_data_todo.size() > 0 && wr_data_todo[0].due <= cycle) begin
      automatic wr_data_t item = wr_data_todo.pop_front();
      wr_data_valid <= 1'b1;
      wr_data_idx <= item.idx;
      wr_data <= item.data;
      wr_strb <= item.strb;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Writes allocated in the same cycle count as older
      if (wr_alloc_valid && wr_alloc_ready) begin
        automatic op_t op = wr_todo.pop_front();
        wr_data_todo.push_back('{wr_alloc_idx, op.data, op.strb,
                               cycle + 1 + data_lat_min + $urandom_range(data_lat_max)});
        if (op.alloc.cls != TRK_REFUSED && op.resp == RESP_OKAY) begin
          plain_ref[op.alloc.line_addr] = merge(
            plain_ref.exists(
              op.alloc.line_addr
            ) ? plain_ref[op.alloc.line_addr] : '0,
            op.data,
            op.strb
          );
        end
        wr_expect[wr_alloc_idx] = '{
            op.alloc.line_addr,
            '0,
            op.resp,
            1'b0,
            op.alloc.cls,
            op.alloc.key_id,
            op.seq,
            op.id,
            op.last
        };
        wr_id_order[op.id].push_back(op.seq);
      end
      if (rd_alloc_valid && rd_alloc_ready) begin
        automatic op_t op = rd_todo.pop_front();
        automatic
        line_t
        value = plain_ref.exists(
            op.alloc.line_addr
        ) ? plain_ref[op.alloc.line_addr] : '0;
        rd_expect[rd_alloc_idx] = '{
            op.alloc.line_addr,
            value,
            op.resp,
            op.check_data,
            op.alloc.cls,
            op.alloc.key_id,
            op.seq,
            op.id,
            op.last
        };
        rd_id_order[op.id].push_back(op.seq);
      end

      // Completions
      if (rd_rsp_valid && rd_rsp_ready) begin
        automatic expect_t exp = rd_expect[rd_rsp_idx];
        rd_expect.delete(rd_rsp_idx);
        check_order(1'b0, exp);
        if (rd_in_burst && exp.id != rd_burst_id) begin
          errors++;
          $error("read of line %h: ID %0d between the lines of a burst of ID %0d", exp.line_addr,
                 exp.id, rd_burst_id);
        end
        rd_in_burst = !exp.last;
        rd_burst_id = exp.id;
        foreach (rd_expect[i]) begin
          if (rd_expect[i].seq < exp.seq) begin
            rd_overtakes++;
            break;
          end
        end
        if (rd_rsp_resp != exp.resp) begin
          errors++;
          $error("read of line %h: resp %0d, expected %0d", exp.line_addr, rd_rsp_resp, exp.resp);
        end else if (exp.check_data && exp.resp == RESP_OKAY && rd_rsp_data !== exp.data) begin
          errors++;
          $error("read of line %h: data %h, expected %h", exp.line_addr, rd_rsp_data, exp.data);
        end
        rd_done_count++;
        last_done = cycle;
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        automatic expect_t exp = wr_expect[wr_rsp_idx];
        wr_expect.delete(wr_rsp_idx);
        check_order(1'b1, exp);
        if (wr_rsp_resp != exp.resp) begin
          errors++;
          $error("write of line %h: resp %0d, expected %0d", exp.line_addr, wr_rsp_resp, exp.resp);
        end
        wr_done_count++;
      end
      if (err_valid) begin
        err_seen.push_back(err);
        err_count++;
      end
      if (refuse_valid) begin
        refuse_count++;
      end

      // Next operations, each after every older one of the other kind
      if (!rd_alloc_valid || rd_alloc_ready) begin
        rd_alloc_valid <= 1'b0;
        if (rd_todo.size() > 0 && !stall() &&
            (wr_todo.size() == 0 || wr_todo[0].seq > rd_todo[0].seq)) begin
          rd_alloc_valid <= 1'b1;
          rd_alloc <= rd_todo[0].alloc;
          rd_alloc_id <= rd_todo[0].id;
          rd_alloc_last <= rd_todo[0].last;
        end
      end
      if (!wr_alloc_valid || wr_alloc_ready) begin
        wr_alloc_valid <= 1'b0;
        if (wr_todo.size() > 0 && !stall() &&
            (rd_todo.size() == 0 || rd_todo[0].seq > wr_todo[0].seq)) begin
          wr_alloc_valid <= 1'b1;
          wr_alloc <= wr_todo[0].alloc;
          wr_alloc_id <= wr_todo[0].id;
        end
      end
      rd_rsp_ready <= !stall() && !hold_rsp;
      wr_rsp_ready <= !stall() && !hold_wr_rsp;
    end
  end

  // Busy slots are exactly the keys of protected entries not yet answered.
  // Compare between edges, once the entries of this edge are recorded.
  int unsigned busy_checks = 0;
  int unsigned busy_write_only = 0;
  int unsigned busy_mismatches = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      automatic logic [NUM_KEYS-1:0] read_keys = '0;
      automatic logic [NUM_KEYS-1:0] write_keys = '0;
      foreach (rd_expect[i]) begin
        if (rd_expect[i].cls == TRK_PROT) read_keys[rd_expect[i].key_id] = 1'b1;
      end
      foreach (wr_expect[i]) begin
        if (wr_expect[i].cls == TRK_PROT) write_keys[wr_expect[i].key_id] = 1'b1;
      end
      busy_checks++;
      if ((write_keys & ~read_keys) != '0) busy_write_only++;
      if (slot_busy !== (read_keys | write_keys)) begin
        busy_mismatches++;
        errors++;
        if (busy_mismatches <= 5) begin
          $error("slot busy %h, expected %h (reads %h, writes %h)", slot_busy,
                 read_keys | write_keys, read_keys, write_keys);
        end
      end
    end
  end

  function automatic trk_alloc_t make_alloc(input line_addr_t line_addr, input trk_cls_e cls,
                                            input key_id_t key_id);
    trk_alloc_t alloc;
    alloc.cls = cls;
    alloc.line_addr = line_addr;
    alloc.page = page_of(line_addr);
    alloc.line = line_addr[LINE_IN_PAGE_W-1:0];
    alloc.key_id = key_id;
    return alloc;
  endfunction

  function automatic key_id_t key_of(input line_addr_t line_addr);
    automatic page_idx_t page = page_of(line_addr);
    return pages.exists(page) ? pages[page].key_id : '0;
  endfunction

  function automatic bit in_window(input line_addr_t line_addr);
    automatic logic [PAGE_ADDR_W-1:0] page_addr = line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W];
    return page_addr >= WIN_BASE && page_addr < WIN_BASE + WIN_PAGES;
  endfunction

  task automatic queue_read(input line_addr_t line_addr, input axi_resp_e resp = RESP_OKAY,
                            input bit check_data = 1'b1, input trk_cls_e cls_force = TRK_PROT,
                            input bit force_cls = 1'b0, input int key_force = -1, input int id = -1,
                            input bit last = 1'b1);
    op_t op;
    trk_cls_e cls = in_window(line_addr) ? TRK_PROT : TRK_PASS;
    if (force_cls) cls = cls_force;
    op.alloc =
        make_alloc(line_addr, cls, (key_force >= 0) ? key_id_t'(key_force) : key_of(line_addr));
    op.data = '0;
    op.strb = '0;
    op.resp = (cls == TRK_REFUSED) ? RESP_SLVERR : resp;
    op.check_data = check_data;
    op.seq = op_seq++;
    op.id = (id >= 0) ? ID_W'(id) : ID_W'(op.seq % 8);
    op.last = last;
    rd_todo.push_back(op);
  endtask

  task automatic queue_write(
      input line_addr_t line_addr, input line_t data, input logic [LINE_BYTES-1:0] strb = '1,
      input axi_resp_e resp = RESP_OKAY, input bit refused = 1'b0, input int key_force = -1);
    op_t op;
    trk_cls_e cls = in_window(line_addr) ? TRK_PROT : TRK_PASS;
    if (refused) cls = TRK_REFUSED;
    op.alloc =
        make_alloc(line_addr, cls, (key_force >= 0) ? key_id_t'(key_force) : key_of(line_addr));
    op.data = data;
    op.strb = strb;
    op.resp = refused ? RESP_SLVERR : resp;
    op.check_data = 1'b0;
    op.seq = op_seq++;
    op.id = ID_W'(op.seq % 8);
    op.last = 1'b1;
    wr_todo.push_back(op);
  endtask

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  task automatic drain(input string what);
    automatic int unsigned start = cycle;
    while (rd_todo.size() > 0 || wr_todo.size() > 0 || wr_data_todo.size() > 0 ||
           rd_expect.size() > 0 ||
           wr_expect.size() > 0 || rd_alloc_valid || wr_alloc_valid) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        errors++;
        $error("%s: no progress, %0d reads and %0d writes outstanding", what,
               rd_expect.size() + rd_todo.size(), wr_expect.size() + wr_todo.size());
        return;
      end
    end
    repeat (4) @(posedge clk);
    $display("[%0d] %s done: %0d reads, %0d writes answered, %0d errors so far", cycle, what,
             rd_done_count, wr_done_count, errors);
  endtask

  // -------------------------------------------------------------------------
  // Counter cache stand-in
  // -------------------------------------------------------------------------

  // A line runs ahead of its page when its minor is two or more above the
  // page's lowest minor, and then holds one of the extension entries, which
  // both pages of a counter line share
  int unsigned full_overflows = 0;

  function automatic minor_t lowest_minor(input page_idx_t page);
    minor_t low = '1;
    foreach (pages[page].minor[l]) if (pages[page].minor[l] < low) low = pages[page].minor[l];
    return low;
  endfunction

  function automatic int unsigned lines_ahead(input page_idx_t page);
    minor_t low;
    int unsigned count = 0;
    if (!pages.exists(page)) return 0;
    low = lowest_minor(page);
    foreach (pages[page].minor[l]) if (pages[page].minor[l] >= low + 2) count++;
    return count;
  endfunction

  // The increment needs a new entry and every entry is taken
  function automatic bit entries_full(input page_idx_t page, input logic [LINE_IN_PAGE_W-1:0] line);
    return pages[page].minor[line] == lowest_minor(page) + 1 &&
        lines_ahead(page) + lines_ahead(page ^ 1'b1) == CTR_EXT_ENTRIES;
  endfunction

  task automatic check_entries(input page_idx_t page);
    if (lines_ahead(page) + lines_ahead(page ^ 1'b1) > CTR_EXT_ENTRIES) begin
      errors++;
      $error("counter stand-in: counter line of page %0d has more than %0d lines ahead", page,
             CTR_EXT_ENTRIES);
    end
  endtask

  typedef struct {
    ctr_req_t req;
    int unsigned due;
  } ctr_job_t;
  ctr_job_t ctr_jobs[$];
  int unsigned busy_answers = 0;
  bit reenc_running = 1'b0;
  bit hold_rsp = 1'b0;
  bit hold_wr_rsp = 1'b0;
  bit ctr_block = 1'b0;
  bit ctr_held[page_idx_t];

  typedef struct {
    page_idx_t page;
    page_t old_block;
    int unsigned line;
  } reenc_job_t;
  reenc_job_t reenc_jobs[$];

  // Answer one request as the counter cache would
  task automatic counter_answer(input ctr_req_t req, output ctr_rsp_t rsp);
    rsp = '0;
    rsp.tag = req.tag;
    if (!pages.exists(req.page) || ctr_fail_page.exists(req.page)) begin
      rsp.status = CTR_ST_ERROR;
    end else if (pages[req.page].busy) begin
      rsp.status = CTR_ST_BUSY;
      busy_answers++;
    end else if (pages[req.page].key_id != req.key_id) begin
      rsp.status = CTR_ST_KEY_MISMATCH;
    end else begin
      rsp.status = CTR_ST_OK;
      rsp.major = pages[req.page].major;
      rsp.major_old = rsp.major;
      rsp.minor_old = pages[req.page].minor[req.line];
      rsp.minor_new = rsp.minor_old;
      if (req.op == CTR_OP_INC) begin
        if (rsp.minor_old == '1 || entries_full(req.page, req.line)) begin
          reenc_jobs.push_back('{req.page, pages[req.page], req.line});
          pages[req.page].major++;
          foreach (pages[req.page].minor[l]) pages[req.page].minor[l] = '0;
          pages[req.page].busy = 1'b1;
          rsp.major = pages[req.page].major;
          rsp.minor_new = '0;
          rsp.overflow = 1'b1;
          if (rsp.minor_old != '1) full_overflows++;
          $display("[%0d] counter stand-in: page %0d overflows to major %h at minor %0d", cycle,
                   req.page, rsp.major, rsp.minor_old);
        end else begin
          rsp.minor_new = rsp.minor_old + 1'b1;
          pages[req.page].minor[req.line] = rsp.minor_new;
          check_entries(req.page);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    ctr_rsp_valid <= 1'b0;
    if (rst_n) begin
      if (ctr_req_valid && ctr_req_ready) begin
        ctr_jobs.push_back('{ctr_req, cycle + lat(ctr_lat_max)});
      end

      // Answer in order, passing the requests of held pages
      begin
        automatic int pick = -1;
        for (int i = 0; i < ctr_jobs.size() && pick < 0; i++) begin
          if (!ctr_held.exists(ctr_jobs[i].req.page)) pick = i;
        end
        if (pick >= 0 && ctr_jobs[pick].due <= cycle) begin
          ctr_rsp_t rsp;
          counter_answer(ctr_jobs[pick].req, rsp);
          ctr_jobs.delete(pick);
          ctr_rsp_valid <= 1'b1;
          ctr_rsp <= rsp;
        end
      end
      ctr_req_ready <= !stall() && !ctr_block;
    end
  end

  // Re-encrypt the other lines of an overflowed page once no entry holds an
  // old copy of its counters
  initial begin
    forever begin
      @(posedge clk);
      if (reenc_jobs.size() > 0) begin
        automatic reenc_job_t job = reenc_jobs[0];
        reenc_active <= 1'b1;
        reenc_page   <= job.page;
        repeat (2) @(posedge clk);
        while (reenc_hold) @(posedge clk);
        reenc_running = 1'b1;
        for (int l = 0; l < LINES_PER_PAGE; l++) begin
          automatic line_addr_t line_addr = line_of(int'(job.page), l);
          if (l != int'(job.line) && dram.exists(line_addr)) begin
            line_t plain;
            line_t cipher;
            mac_t tag;
            bit ok;
            unseal(keys[job.old_block.key_id], iv_of(
                   line_addr, job.old_block.major, job.old_block.minor[l]), dram[line_addr],
                   mac_store[win_line_of(line_addr)], plain, ok);
            if (!ok) begin
              errors++;
              $error("re-encryption: line %h does not open under its old counter", line_addr);
            end
            seal(keys[job.old_block.key_id], iv_of(line_addr, pages[job.page].major, '0), plain,
                 cipher, tag);
            dram[line_addr] = cipher;
            mac_store[win_line_of(line_addr)] = tag;
          end
          @(posedge clk);
        end
        pages[job.page].busy = 1'b0;
        reenc_running = 1'b0;
        reenc_active <= 1'b0;
        void'(reenc_jobs.pop_front());
        $display("[%0d] re-encryption stand-in: page %0d done", cycle, job.page);
      end
    end
  end

  // -------------------------------------------------------------------------
  // MAC cache stand-in
  // -------------------------------------------------------------------------

  typedef struct {
    mac_req_t req;
    int unsigned due;
  } mac_job_t;
  mac_job_t mac_jobs[$];
  bit mac_block = 1'b0;
  bit mac_hold = 1'b0;

  always @(posedge clk) begin
    mac_rsp_valid <= 1'b0;
    if (rst_n) begin
      if (mac_req_valid && mac_req_ready) begin
        if (mac_req.write) begin
          mac_store[mac_req.line] = mac_req.mac;
        end else begin
          mac_jobs.push_back('{mac_req, cycle + lat(mac_lat_max)});
        end
      end
      if (!mac_hold && mac_jobs.size() > 0 && mac_jobs[0].due <= cycle) begin
        automatic mac_job_t job = mac_jobs.pop_front();
        mac_rsp_valid <= 1'b1;
        mac_rsp.src   <= MAC_SRC_TRACKER;
        mac_rsp.tag   <= job.req.tag;
        mac_rsp.error <= mac_fail.exists(job.req.line);
        mac_rsp.mac   <= mac_store.exists(job.req.line) ? mac_store[job.req.line] : '0;
      end
      mac_req_ready <= !stall() && !mac_block;
    end
  end

  // -------------------------------------------------------------------------
  // AES pool stand-in
  // -------------------------------------------------------------------------

  typedef struct {
    aes_rsp_t rsp;
    int unsigned due;
  } aes_job_t;
  aes_job_t aes_jobs[$];
  int aes_lane_job[AES_LANES];
  bit aes_block = 1'b0;
  bit aes_hold = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aes_rsp_valid <= '0;
    end else begin
      // Drop the results taken at this edge, highest position first
      begin
        automatic int taken[$];
        for (int l = 0; l < AES_LANES; l++) begin
          if (aes_rsp_valid[l] && aes_rsp_ready[l]) taken.push_back(aes_lane_job[l]);
        end
        taken.rsort();
        foreach (taken[i]) aes_jobs.delete(taken[i]);
      end
      if (aes_req_valid && aes_req_ready) begin
        for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
          if (aes_req.mask[n]) begin
            aes_job_t job;
            job.rsp.job = aes_req.job;
            job.rsp.counter = 3'(n + 1);
            job.rsp.result =
                aes128_encrypt(keys[aes_req.key.slot], {aes_req.data[127:32], 32'(n + 1)});
            job.due = cycle + 1 + lat(aes_lat_max);
            aes_jobs.push_back(job);
          end
        end
      end

      // Present up to one result per lane, in random order
      aes_rsp_valid <= '0;
      begin
        automatic int lane = 0;
        aes_jobs.shuffle();
        for (int i = 0; i < aes_jobs.size() && lane < AES_LANES; i++) begin
          if (!aes_hold && aes_jobs[i].due <= cycle) begin
            aes_rsp_valid[lane] <= 1'b1;
            aes_rsp[lane] <= aes_jobs[i].rsp;
            aes_lane_job[lane] = i;
            lane++;
          end
        end
      end
      aes_req_ready <= !stall() && !aes_block;
    end
  end

  // -------------------------------------------------------------------------
  // GHASH stand-in, two stages when not stalled
  // -------------------------------------------------------------------------

  typedef struct {
    gh_rsp_t rsp;
    int unsigned due;
  } gh_job_t;
  gh_job_t gh_jobs[$];
  bit gh_block = 1'b0;
  bit gh_hold = 1'b0;

  always @(posedge clk) begin
    gh_rsp_valid <= 1'b0;
    if (rst_n) begin
      if (gh_req_valid && gh_req_ready) begin
        gh_job_t job;
        automatic block_t h = aes128_encrypt(keys[gh_req.key.slot], '0);
        job.rsp.job = gh_req.job;
        job.rsp.hash = ghash4(
          h,
          line_block(
            gh_req.data, 0
          ),
          line_block(
            gh_req.data, 1
          ),
          line_block(
            gh_req.data, 2
          ),
          line_block(
            gh_req.data, 3
          ),
          {
            64'd0, 64'd512
          }
        );
        job.due = cycle + 1 + lat(gh_lat_extra);
        gh_jobs.push_back(job);
      end
      if (!gh_hold && gh_jobs.size() > 0 && gh_jobs[0].due <= cycle) begin
        automatic gh_job_t job = gh_jobs.pop_front();
        gh_rsp_valid <= 1'b1;
        gh_rsp <= job.rsp;
      end
      gh_req_ready <= !stall() && !gh_block;
    end
  end

  // -------------------------------------------------------------------------
  // Downstream and DRAM stand-in
  // -------------------------------------------------------------------------

  typedef struct {
    dn_rsp_t rsp;
    line_addr_t line_addr;
    int unsigned due;
  } dn_job_t;
  dn_job_t dn_jobs[$];
  int unsigned dn_reads = 0;
  int unsigned dn_writes = 0;

  // Codes for the beats of the next read of a line, beat 0 in the low bits
  logic [BEATS_PER_LINE-1:0][1:0] dn_beat_codes[line_addr_t];

  // With two channels, a read beat of one channel may come with one of the
  // other on the second read port, as the merge pairs them
  bit dn_pair = 1'b0;
  int unsigned dn_pairs = 0;
  int unsigned dn_split_lines = 0;
  int dn_beat0_port[logic [JOB_W-1:0]];
  int unsigned last_beat_cycle[READS];
  bit dn_hold[CHANNELS];
  int unsigned dn_port_count[CHANNELS];
  bit dn_out[logic [JOB_W-1:0]];
  bit order_check = 1'b0;
  int last_seq[CHANNELS][2];

  // Take a request, check its port and its entry, and queue its answers
  task automatic dn_take(input int port, input dn_req_t req);
    dn_job_t job;
    automatic bit fail = dn_fail.exists(req.line_addr) && dn_fail[req.line_addr] > 0;
    automatic bit write = req.tag[TRK_TAG_W-1];
    automatic bit old = req.tag[TRK_TAG_W-2];
    automatic int channel = chan_of(req.line_addr);
    if (channel != port) begin
      errors++;
      $error("line %h sent on port %0d, its channel is %0d", req.line_addr, port, channel);
    end
    if (dn_out.exists(req.tag)) begin
      errors++;
      $error("line %h: a second request for tag %h while one is out", req.line_addr, req.tag);
    end
    dn_out[req.tag] = 1'b1;
    dn_port_count[port]++;

    // Oldest first per port, reads and writes apart
    if (order_check && !(write && old)) begin
      automatic int entry = int'(req.tag[TRK_TAG_W-2:0]);
      automatic int seq = write ? int'(wr_expect[entry].seq) : int'(rd_expect[entry].seq);
      if (seq <= last_seq[port][write]) begin
        errors++;
        $error("port %0d: %s of line %h (operation %0d) sent after operation %0d", port,
               write ? "write" : "read", req.line_addr, seq, last_seq[port][write]);
      end
      last_seq[port][write] = seq;
    end

    if (fail) dn_fail[req.line_addr]--;
    job.line_addr = req.line_addr;
    job.rsp.tag = req.tag;
    job.rsp.resp = fail ? RESP_SLVERR : RESP_OKAY;
    job.due = cycle + dn_lat_min + $urandom_range(dn_lat_max - dn_lat_min);
    if (req.cls == DN_DATA_WR) begin
      dn_writes++;
      if (!fail) begin
        dram[req.line_addr] =
            merge(dram.exists(req.line_addr) ? dram[req.line_addr] : '0, req.data, req.strb);
      end
      job.rsp.write = 1'b1;
      job.rsp.beat  = 1'b0;
      job.rsp.data  = '0;
      dn_jobs.push_back(job);
    end else begin
      automatic line_t value = dram.exists(req.line_addr) ? dram[req.line_addr] : '0;
      dn_reads++;
      // Nothing on a page is fetched once its re-encryption runs
      if (reenc_running && in_window(req.line_addr) && page_of(req.line_addr) == reenc_page) begin
        errors++;
        $error("line %h fetched while its page is re-encrypted", req.line_addr);
      end
      job.rsp.write = 1'b0;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        job.rsp.beat = 1'(beat);
        job.rsp.data = value[DATA_W*beat+:DATA_W];
        if (dn_beat_codes.exists(req.line_addr)) begin
          job.rsp.resp = axi_resp_e'(dn_beat_codes[req.line_addr][beat]);
        end
        dn_jobs.push_back(job);
        job.due++;
      end
      dn_beat_codes.delete(req.line_addr);
    end
  endtask

  // A due answer whose line has no earlier beat waiting
  function automatic bit dn_ready_at(input int i);
    if (dn_jobs[i].due > cycle) return 1'b0;
    for (int k = 0; k < i; k++) begin
      if (dn_jobs[k].rsp.tag == dn_jobs[i].rsp.tag && !dn_jobs[k].rsp.write) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A read beat for a read entry, which the second read port may carry
  function automatic bit dn_pairable(input dn_job_t job);
    return !job.rsp.write && !job.rsp.tag[TRK_TAG_W-1];
  endfunction

  // Two beats for other entries, other beats and other channels
  function automatic bit dn_mates(input dn_job_t job, input dn_job_t first);
    if (!dn_pairable(job) || job.rsp.tag == first.rsp.tag) return 1'b0;
    return job.rsp.beat != first.rsp.beat && chan_of(job.line_addr) != chan_of(first.line_addr);
  endfunction

  // Note the port of each beat, and retire the line on its last
  task automatic dn_answered(input dn_job_t job, input int port);
    if (!job.rsp.write && !job.rsp.beat) dn_beat0_port[job.rsp.tag] = port;
    if (!job.rsp.write && job.rsp.beat) begin
      last_beat_cycle[job.rsp.tag[$clog2(READS)-1:0]] = cycle + 1;
      if (dn_beat0_port.exists(job.rsp.tag) && dn_beat0_port[job.rsp.tag] != port) begin
        dn_split_lines++;
      end
      dn_beat0_port.delete(job.rsp.tag);
    end
    if (job.rsp.write || job.rsp.beat) dn_out.delete(job.rsp.tag);
  endtask

  // Both ports feed one answer queue, as the merge gives the tracker
  always @(posedge clk) begin
    dn_rsp_valid <= 1'b0;
    dn_rd_valid  <= 1'b0;
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (dn_req_valid[c] && dn_req_ready[c]) dn_take(c, dn_req[c]);
      end
      if (channels == 1 && dn_req_valid[1]) begin
        errors++;
        $error("port 1 raised a request in one-channel mode");
      end

      // One answer per cycle, beats of one line in order
      begin
        automatic int pick = -1;
        for (int i = 0; i < dn_jobs.size(); i++) begin
          if (dn_ready_at(i) && (pick < 0 || (!dn_in_order && $urandom_range(1)))) pick = i;
        end
        if (pick >= 0) begin
          automatic dn_job_t first = dn_jobs[pick];
          automatic int mate = -1;
          dn_jobs.delete(pick);

          // Pair it with a beat of another channel's line for another beat
          // of the read line buffer, channel 1's beat on the second port
          if (dn_pair && dn_pairable(first)) begin
            for (int i = 0; i < dn_jobs.size() && mate < 0; i++) begin
              if (dn_ready_at(i) && dn_mates(dn_jobs[i], first)) mate = i;
            end
          end
          if (mate >= 0) begin
            automatic dn_job_t second = dn_jobs[mate];
            automatic dn_job_t main_job = (chan_of(first.line_addr) == 0) ? first : second;
            automatic dn_job_t pair_job = (chan_of(first.line_addr) == 0) ? second : first;
            dn_jobs.delete(mate);
            dn_rsp_valid <= 1'b1;
            dn_rsp <= main_job.rsp;
            dn_rd_valid <= 1'b1;
            dn_rd <= pair_job.rsp;
            dn_answered(main_job, 0);
            dn_answered(pair_job, 1);
            dn_pairs++;
          end else begin
            dn_rsp_valid <= 1'b1;
            dn_rsp <= first.rsp;
            dn_answered(first, 0);
          end
        end
      end
      // Port 1 draws no stall in one-channel mode, so the stimulus is as with one port
      dn_req_ready[0] <= !stall() && !dn_hold[0];
      dn_req_ready[1] <= (channels == 1) || (!stall() && !dn_hold[1]);
    end
  end

  // -------------------------------------------------------------------------
  // Entry owners
  // -------------------------------------------------------------------------

  // Every request must come from an entry in use and carry its line, and an
  // entry must leave with no answer owed and no request waiting at a port,
  // so that no answer reaches a later occupant. The check reads only the
  // ports, sampled at each edge.
  typedef struct {
    bit valid;
    trk_alloc_t alloc;
    int unsigned owed;
  } owner_t;
  owner_t rd_owner[READS];
  owner_t wr_owner[WRITES];
  int unsigned owner_requests = 0;
  int unsigned owner_errors = 0;

  function automatic bit tag_is_write(input logic [TRK_TAG_W-1:0] tag);
    return tag[TRK_TAG_W-1];
  endfunction

  function automatic int tag_index(input logic [TRK_TAG_W-1:0] tag);
    return tag[TRK_TAG_W-1] ? int'(tag[$clog2(WRITES)-1:0]) : int'(tag[$clog2(READS)-1:0]);
  endfunction

  function automatic string tag_name(input logic [TRK_TAG_W-1:0] tag);
    return $sformatf("%s entry %0d", tag_is_write(tag) ? "write" : "read", tag_index(tag));
  endfunction

  function automatic void owner_error(input string text);
    errors++;
    owner_errors++;
    if (owner_errors <= 10) $error("[%0d] %s", cycle, text);
  endfunction

  function automatic bit owner_valid(input logic [TRK_TAG_W-1:0] tag);
    return tag_is_write(tag) ? wr_owner[tag_index(tag)].valid : rd_owner[tag_index(tag)].valid;
  endfunction

  function automatic trk_alloc_t owner_alloc(input logic [TRK_TAG_W-1:0] tag);
    return tag_is_write(tag) ? wr_owner[tag_index(tag)].alloc : rd_owner[tag_index(tag)].alloc;
  endfunction

  function automatic int unsigned owner_owed(input logic [TRK_TAG_W-1:0] tag);
    return tag_is_write(tag) ? wr_owner[tag_index(tag)].owed : rd_owner[tag_index(tag)].owed;
  endfunction

  // Check a request at a port, and count the answers it is owed once taken
  function automatic void owner_request(input string port, input logic [TRK_TAG_W-1:0] tag,
                                        input bit own_line, input bit taken, input int answers);
    automatic string entry = tag_name(tag);
    automatic line_addr_t line_addr = owner_alloc(tag).line_addr;
    if (!owner_valid(tag)) begin
      owner_error($sformatf("%s request for %s, which is free", port, entry));
    end else if (!own_line) begin
      owner_error($sformatf(
                  "%s request for %s carries the line of another: %h", port, entry, line_addr));
    end
    if (taken) begin
      owner_requests++;
      if (tag_is_write(tag)) wr_owner[tag_index(tag)].owed += answers;
      else rd_owner[tag_index(tag)].owed += answers;
    end
  endfunction

  function automatic void owner_answer(input string port, input logic [TRK_TAG_W-1:0] tag);
    if (!owner_valid(tag) || owner_owed(tag) == 0) begin
      owner_error($sformatf("%s answer for %s, which asked for none", port, tag_name(tag)));
    end else if (tag_is_write(tag)) begin
      wr_owner[tag_index(tag)].owed--;
    end else begin
      rd_owner[tag_index(tag)].owed--;
    end
  endfunction

  function automatic bit same_entry(input logic [TRK_TAG_W-1:0] a, input logic [TRK_TAG_W-1:0] b);
    return tag_is_write(a) == tag_is_write(b) && tag_index(a) == tag_index(b);
  endfunction

  // A request of the entry waits at one of the ports
  function automatic bit owner_waiting(input logic [TRK_TAG_W-1:0] tag);
    if (ctr_req_valid && same_entry(ctr_req.tag, tag)) return 1'b1;
    if (aes_req_valid && same_entry(aes_req.job[TRK_TAG_W-1:0], tag)) return 1'b1;
    if (gh_req_valid && same_entry(gh_req.job[TRK_TAG_W-1:0], tag)) return 1'b1;
    if (mac_req_valid && same_entry(mac_req.tag, tag)) return 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (dn_req_valid[c] && same_entry(dn_req[c].tag[TRK_TAG_W-1:0], tag)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void owner_free(input logic [TRK_TAG_W-1:0] tag);
    if (!owner_valid(tag)) begin
      owner_error($sformatf("%s answered while free", tag_name(tag)));
    end else if (owner_owed(tag) != 0) begin
      owner_error($sformatf("%s left with %0d answers owed", tag_name(tag), owner_owed(tag)));
    end else if (owner_waiting(tag)) begin
      owner_error($sformatf("%s left with a request waiting at a port", tag_name(tag)));
    end
    if (tag_is_write(tag)) wr_owner[tag_index(tag)] = '{1'b0, '0, 0};
    else rd_owner[tag_index(tag)] = '{1'b0, '0, 0};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rd_owner[e]) rd_owner[e] = '{1'b0, '0, 0};
      foreach (wr_owner[e]) wr_owner[e] = '{1'b0, '0, 0};
    end else begin
      // Entries leaving at this edge
      if (rd_rsp_valid && rd_rsp_ready) owner_free(TRK_TAG_W'(rd_rsp_idx));
      if (wr_rsp_valid && wr_rsp_ready) owner_free({1'b1, (TRK_TAG_W - 1)'(wr_rsp_idx)});

      // Requests at the ports
      if (ctr_req_valid) begin
        trk_alloc_t own;
        own = owner_alloc(ctr_req.tag);
        owner_request("counter", ctr_req.tag, ctr_req.page == own.page && ctr_req.line == own.line,
                      ctr_req_ready, 1);
      end
      if (aes_req_valid) begin
        logic [TRK_TAG_W-1:0] tag;
        line_addr_t line_addr;
        tag = aes_req.job[TRK_TAG_W-1:0];
        line_addr = aes_req.data[BLOCK_W-1-:LINE_ADDR_W];
        owner_request("AES", tag, line_addr == owner_alloc(tag).line_addr, aes_req_ready,
                      $countones(aes_req.mask));
      end
      if (gh_req_valid) begin
        owner_request("GHASH", gh_req.job[TRK_TAG_W-1:0], 1'b1, gh_req_ready, 1);
      end
      if (mac_req_valid) begin
        trk_alloc_t own;
        own = owner_alloc(mac_req.tag);
        owner_request("MAC", mac_req.tag, mac_req.line == {own.page, own.line},
                      mac_req_ready && !mac_req.write, 1);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (dn_req_valid[c]) begin
          logic [TRK_TAG_W-1:0] tag;
          int answers;
          tag = dn_req[c].tag[TRK_TAG_W-1:0];
          answers = (dn_req[c].cls == DN_DATA_WR) ? 1 : BEATS_PER_LINE;
          owner_request("downstream", tag, dn_req[c].line_addr == owner_alloc(tag).line_addr,
                        dn_req_ready[c], answers);
        end
      end

      // Answers taken at this edge
      if (ctr_rsp_valid) owner_answer("counter", ctr_rsp.tag);
      for (int l = 0; l < AES_LANES; l++) begin
        if (aes_rsp_valid[l] && aes_rsp_ready[l]) begin
          owner_answer("AES", aes_rsp[l].job[TRK_TAG_W-1:0]);
        end
      end
      if (gh_rsp_valid) owner_answer("GHASH", gh_rsp.job[TRK_TAG_W-1:0]);
      if (mac_rsp_valid) owner_answer("MAC", mac_rsp.tag);
      if (dn_rsp_valid) owner_answer("downstream", dn_rsp.tag[TRK_TAG_W-1:0]);
      if (dn_rd_valid) owner_answer("downstream", dn_rd.tag[TRK_TAG_W-1:0]);

      // Entries taken at this edge
      if (rd_alloc_valid && rd_alloc_ready) rd_owner[rd_alloc_idx] = '{1'b1, rd_alloc, 0};
      if (wr_alloc_valid && wr_alloc_ready) wr_owner[wr_alloc_idx] = '{1'b1, wr_alloc, 0};
    end
  end

  // -------------------------------------------------------------------------
  // Latency from the last DRAM beat to the completion
  // -------------------------------------------------------------------------

  int unsigned worst_latency = 0;
  int unsigned worst_write_latency = 0;
  bit measure = 1'b0;
  logic rd_rsp_valid_q = 1'b0;
  int unsigned wr_data_cycle[WRITES];

  // Write latency from the line's data reaching the tracker to its answer
  always @(posedge clk) begin
    if (rst_n && wr_data_valid) wr_data_cycle[wr_data_idx] = cycle;
    if (rst_n && wr_rsp_valid && wr_rsp_ready && measure) begin
      automatic int unsigned latency = cycle - wr_data_cycle[wr_rsp_idx];
      if (latency > worst_write_latency) worst_write_latency = latency;
    end
  end

  always @(posedge clk) begin
    rd_rsp_valid_q <= rd_rsp_valid && !(rd_rsp_valid && rd_rsp_ready);
    if (rst_n && rd_rsp_valid && !rd_rsp_valid_q && measure) begin
      automatic int unsigned latency = cycle - last_beat_cycle[rd_rsp_idx];
      if (latency > worst_latency) worst_latency = latency;
    end
  end

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  typedef struct {
    line_addr_t line_addr;
    line_t plain;
  } image_t;
  image_t image[IMAGE_LINES];

  task automatic load_image();
    int file;
    string kind;
    string comment;
    automatic int count = 0;
    file = $fopen("dv/tests/cases/front_lines.hex", "r");
    if (file == 0) $fatal(1, "cannot open dv/tests/cases/front_lines.hex");
    void'($fgets(comment, file));
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "K") begin
        int slot;
        block_t key;
        void'($fscanf(file, "%h %h", slot, key));
        keys[slot] = key;
      end else begin
        int slot;
        line_addr_t line_addr;
        major_t major;
        minor_t minor;
        line_t plain;
        line_t cipher;
        mac_t tag;
        page_idx_t page;
        void'($fscanf(
            file, "%h %h %h %h %h %h %h", slot, line_addr, major, minor, plain, cipher, tag
        ));
        page = page_of(line_addr);
        if (!pages.exists(page)) begin
          page_t fresh;
          fresh.major  = major;
          fresh.key_id = key_id_t'(slot);
          foreach (fresh.minor[l]) fresh.minor[l] = '0;
          fresh.busy  = 1'b0;
          pages[page] = fresh;
        end
        pages[page].minor[line_addr[LINE_IN_PAGE_W-1:0]] = minor;
        dram[line_addr] = cipher;
        mac_store[win_line_of(line_addr)] = tag;
        plain_ref[line_addr] = plain;
        image[count] = '{line_addr, plain};
        count++;
      end
    end
    $fclose(file);
    if (count != IMAGE_LINES) $fatal(1, "image holds %0d lines", count);
    foreach (pages[p]) check_entries(p);

    // Fresh pages for write tests, one key each
    for (int p = FRESH_PAGE; p < WIN_PAGES; p++) begin
      page_t fresh;
      fresh.major  = {$urandom(), $urandom()};
      fresh.key_id = key_id_t'(1 + p % 4);
      foreach (fresh.minor[l]) fresh.minor[l] = '0;
      fresh.busy = 1'b0;
      pages[p]   = fresh;
    end
    $display("[%0d] loaded %0d sealed lines and %0d keys", cycle, count, 4);
  endtask

  // Every protected line in the DRAM stand-in must open to the reference
  task automatic audit(input string what);
    automatic int checked = 0;
    foreach (dram[line_addr]) begin
      if (in_window(line_addr) && plain_ref.exists(line_addr)) begin
        automatic page_idx_t page = page_of(line_addr);
        line_t plain;
        bit ok;
        unseal(keys[pages[page].key_id], iv_of(
               line_addr, pages[page].major, pages[page].minor[line_addr[5:0]]), dram[line_addr],
               mac_store[win_line_of(line_addr)], plain, ok);
        if (!ok || plain !== plain_ref[line_addr]) begin
          errors++;
          $error("%s: line %h in DRAM does not open to the reference (tag ok %0d)", what,
                 line_addr, ok);
        end
        checked++;
      end
    end
    $display("[%0d] %s: %0d sealed lines open to the reference", cycle, what, checked);
  endtask

  task automatic phase_image_reads();
    int order[IMAGE_LINES];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) queue_read(image[order[i]].line_addr);
    drain("protected reads of sealed lines");
  endtask

  task automatic phase_passthrough();
    for (int i = 0; i < 40; i++) begin
      automatic line_addr_t line_addr = {28'h0_0020, 6'(i % 16)};
      automatic logic [LINE_BYTES-1:0] strb = (i % 3 == 0) ? {$urandom(), $urandom()} : '1;
      queue_write(line_addr, random_line(), strb);
      queue_read(line_addr);
    end
    drain("passthrough writes and reads");
  endtask

  task automatic phase_protected_writes();
    for (int i = 0; i < 48; i++) begin
      automatic
      line_addr_t
      line_addr = (i % 2) ? image[$urandom_range(
          IMAGE_LINES-1
      )].line_addr : line_of(
          FRESH_PAGE + $urandom_range(3), $urandom_range(63)
      );
      queue_write(line_addr, random_line());
      queue_read(line_addr);
    end
    drain("protected writes with reads after them");
    audit("after protected writes");
  endtask

  task automatic phase_random(input int ops);
    line_addr_t pool[$];
    for (int i = 0; i < 8; i++) pool.push_back(image[i].line_addr);
    for (int i = 0; i < 8; i++) pool.push_back(line_of(FRESH_PAGE + 4, i));
    for (int i = 0; i < 6; i++) pool.push_back({28'h0_0030, 6'(i)});
    foreach (pool[i]) begin
      if (!plain_ref.exists(pool[i])) queue_write(pool[i], random_line());
    end
    for (int i = 0; i < ops; i++) begin
      automatic line_addr_t line_addr = pool[$urandom_range(pool.size()-1)];
      automatic int kind = $urandom_range(99);
      automatic int burst_id = $urandom_range(7);
      if (kind < 35) begin
        queue_read(line_addr);
      end else if (kind < 45) begin
        // Lines of one burst, answered back to back
        queue_read(line_addr, RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1, burst_id, 1'b0);
        queue_read(pool[$urandom_range(pool.size()-1)], RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1,
                   burst_id, 1'b0);
        queue_read(pool[$urandom_range(pool.size()-1)], RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1,
                   burst_id, 1'b1);
      end else if (kind < 90) begin
        // Protected writes are partial a quarter of the time
        queue_write(line_addr, random_line(), (!in_window(line_addr) || ($urandom_range(3
                    ) == 0)) ? {$urandom(), $urandom()} : '1);
      end else if (kind < 95) queue_read(line_addr, RESP_SLVERR, 1'b0, TRK_REFUSED, 1'b1);
      else queue_write(line_addr, random_line(), '1, RESP_SLVERR, 1'b1);
    end
    drain("random traffic");
    audit("after random traffic");
  endtask

  task automatic phase_errors();
    automatic line_addr_t victim = image[9].line_addr;
    line_addr_t line_addr;
    automatic int err_before = err_count;
    automatic int refuse_before = refuse_count;

    // Flip one ciphertext bit: the tag check fails and the address is logged
    dram[victim][100] = !dram[victim][100];
    queue_read(victim, RESP_SLVERR, 1'b0);
    drain("tampered line");
    dram[victim][100] = !dram[victim][100];
    if (err_count != err_before + 1 || err_seen[$].cause != CAUSE_DATA_TAG ||
        err_seen[$].addr != {victim, 6'd0}) begin
      errors++;
      $error("tampered line: no data-tag error logged for %h", victim);
    end

    // A downstream read error is passed on
    line_addr = image[10].line_addr;
    dn_fail[line_addr] = 1;
    queue_read(line_addr, RESP_SLVERR, 1'b0);
    queue_read(line_addr);
    drain("downstream read error");

    // Two failed write attempts are retried without a trace
    line_addr = line_of(FRESH_PAGE + 5, 1);
    dn_fail[line_addr] = 2;
    queue_write(line_addr, random_line());
    queue_read(line_addr);
    drain("downstream write retried");

    // A write that never lands is fatal
    line_addr = line_of(FRESH_PAGE + 5, 2);
    err_before = err_count;
    dn_fail[line_addr] = DN_RETRIES + 1;
    queue_write(line_addr, random_line(), '1, RESP_SLVERR);
    drain("downstream write fatal");
    if (err_count != err_before + 1 || err_seen[$].cause != CAUSE_DN_FATAL) begin
      errors++;
      $error("fatal write: no downstream-fatal error logged");
    end

    // MAC fill error, counter error and key mismatch
    line_addr = image[11].line_addr;
    mac_fail[win_line_of(line_addr)] = 1'b1;
    queue_read(line_addr, RESP_SLVERR, 1'b0);
    drain("MAC fill error");
    mac_fail.delete(win_line_of(line_addr));
    ctr_fail_page[page_of(image[20].line_addr)] = 1'b1;
    queue_read(image[20].line_addr, RESP_SLVERR, 1'b0);
    queue_write(image[20].line_addr, random_line(), '1, RESP_SLVERR);
    drain("counter error");
    ctr_fail_page.delete(page_of(image[20].line_addr));
    queue_read(image[12].line_addr, RESP_SLVERR, 1'b0, TRK_PROT, 1'b0, 63);
    queue_write(image[12].line_addr, random_line(), '1, RESP_SLVERR, 1'b0, 63);
    queue_read(image[12].line_addr);
    drain("key mismatch");
    if (refuse_count != refuse_before + 2) begin
      errors++;
      $error("key mismatch: %0d refusals reported, expected 2", refuse_count - refuse_before);
    end
  endtask

  // An older read answered busy keeps its place ahead of a younger write
  task automatic phase_overflow();
    automatic int unsigned page = FRESH_PAGE + 6;
    automatic line_addr_t hot = line_of(page, 3);
    automatic line_addr_t other = line_of(page, 9);
    automatic line_t first = random_line();
    queue_write(other, first);
    queue_write(hot, random_line());
    drain("overflow setup");
    pages[page].minor[3] = 7'd126;
    dram.delete(hot);
    plain_ref.delete(hot);
    queue_write(hot, random_line());
    queue_write(hot, random_line());
    for (int i = 0; i < 4; i++) begin
      queue_read(other);
      queue_write(other, random_line());
      queue_read(hot);
    end
    drain("minor overflow with traffic on the page");
    audit("after re-encryption");
    // Writes to line 9 may take their increments before or after the
    // overflow of line 3, so only the count since the overflow is bounded
    if (pages[page].minor[3] != 7'd0 || pages[page].minor[9] > 7'd4) begin
      errors++;
      $error("overflow: minors %0d and %0d after the overflow", pages[page].minor[3],
             pages[page].minor[9]);
    end
  endtask

  // A fifteenth line running ahead overflows its page at a low minor, while
  // the other page of its counter line keeps its entries and its traffic
  task automatic phase_entries_full();
    automatic int unsigned page = FRESH_PAGE + 32;
    automatic int unsigned other = page + 1;
    automatic line_addr_t hot = line_of(page, 20);
    automatic major_t major_before;
    automatic int unsigned busy_before;
    minor_t other_minors[LINES_PER_PAGE];
    queue_write(hot, random_line());
    drain("entries-full setup");
    for (int l = 0; l < 7; l++) begin
      pages[page].minor[l]  = 7'd5 + 7'(l);
      pages[other].minor[l] = 7'd9 + 7'(l);
    end
    for (int l = 0; l < 7; l++) begin
      queue_write(line_of(page, l), random_line());
      queue_write(line_of(other, l), random_line());
    end
    queue_write(line_of(other, 30), random_line());
    drain("fourteen lines ahead");
    if (lines_ahead(
            page
        ) + lines_ahead(
            other
        ) != CTR_EXT_ENTRIES || pages[page].minor[20] != 7'd1) begin
      errors++;
      $error("entries full: %0d lines ahead and minor %0d before the overflow", lines_ahead(page
             ) + lines_ahead(other), pages[page].minor[20]);
    end
    major_before = pages[page].major;
    busy_before  = busy_answers;
    foreach (other_minors[l]) other_minors[l] = pages[other].minor[l];

    // The overflowing write, with reads and writes of both pages around it
    queue_write(hot, random_line());
    for (int i = 0; i < 4; i++) begin
      queue_read(line_of(other, i));
      queue_write(line_of(other, 40 + i), random_line());
      queue_read(line_of(page, i));
      queue_write(line_of(page, 50 + i), random_line());
    end
    drain("entries-full overflow with traffic on both pages");
    audit("after the entries-full overflow");
    if (pages[page].major != major_before + 1'b1 || pages[page].minor[20] != '0) begin
      errors++;
      $error("entries full: major %h and minor %0d, expected major %h and minor 0",
             pages[page].major, pages[page].minor[20], major_before + 1'b1);
    end
    foreach (other_minors[l]) begin
      automatic minor_t expected = other_minors[l] + ((l >= 40 && l < 44) ? 7'd1 : 7'd0);
      if (pages[other].minor[l] != expected) begin
        errors++;
        $error("entries full: line %0d of the other page at minor %0d, expected %0d", l,
               pages[other].minor[l], expected);
      end
    end
    $display("[%0d] entries full: %0d overflows below minor 127 so far, %0d busy answers", cycle,
             full_overflows, busy_answers - busy_before);
    if (full_overflows == 0) begin
      errors++;
      $error("entries full: no overflow by the entries-full cause");
    end
  endtask

  // Re-encryption waits for old copies to be verified, not for responses
  task automatic phase_held_responses();
    int unsigned page = FRESH_PAGE + 7;
    line_addr_t  hot = line_of(page, 1);
    line_addr_t  other = line_of(page, 2);
    int unsigned start;
    queue_write(other, random_line());
    queue_write(hot, random_line());
    drain("held-response setup");
    pages[page].minor[1] = 7'd126;
    dram.delete(hot);
    plain_ref.delete(hot);
    hold_rsp = 1'b1;
    queue_read(other);
    queue_write(hot, random_line());
    queue_write(hot, random_line());
    start = cycle;
    while (reenc_jobs.size() == 0 && cycle - start < 2000) @(posedge clk);
    while (reenc_jobs.size() != 0 && cycle - start < 4000) @(posedge clk);
    if (reenc_jobs.size() != 0) begin
      errors++;
      $error("re-encryption waits for a response the front end does not take");
    end else begin
      $display("[%0d] re-encryption finished while a read of its page waited to be taken", cycle);
    end
    hold_rsp = 1'b0;
    drain("responses released");
    audit("after re-encryption with held responses");
  endtask

  // Requests to a page that arrive as its re-encryption ends stay behind the retries
  task automatic phase_late_requests();
    int unsigned page = FRESH_PAGE + 8;
    line_addr_t  hot = line_of(page, 4);
    line_addr_t  other = line_of(page, 5);
    queue_write(other, random_line());
    queue_write(hot, random_line());
    drain("late-request setup");
    pages[page].minor[4] = 7'd127;
    dram.delete(hot);
    plain_ref.delete(hot);
    queue_write(hot, random_line());
    for (int i = 0; i < 3; i++) begin
      queue_read(other);
      queue_write(other, random_line());
    end
    while (reenc_jobs.size() == 0) @(posedge clk);
    while (reenc_jobs.size() != 0) @(posedge clk);
    for (int i = 0; i < 3; i++) begin
      queue_write(other, random_line());
      queue_read(other);
    end
    drain("requests behind retries");
    audit("after late requests");
  endtask

  // Reads of other lines and pages pass a write whose data is held, and a
  // read of its line waits for it
  task automatic phase_held_data();
    int unsigned page = FRESH_PAGE + 9;
    line_addr_t  held = line_of(page, 6);
    int unsigned reads_before;
    int unsigned start;
    queue_write(held, random_line());
    for (int i = 0; i < 4; i++) queue_write(line_of(page, 7 + i), random_line());
    drain("held-data setup");
    hold_wdata = 1'b1;
    queue_write(held, random_line());
    queue_read(held, RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1, 20);
    reads_before = rd_done_count;
    for (int i = 0; i < 4; i++) begin
      queue_read(line_of(page, 7 + i), RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1, 21 + i);
      queue_read(image[40+i].line_addr, RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1, 25 + i);
    end
    start = cycle;
    while (rd_done_count < reads_before + 8 && cycle - start < 5000) @(posedge clk);
    repeat (500) @(posedge clk);
    if (rd_done_count != reads_before + 8) begin
      errors++;
      $error("held data: %0d reads answered while the write data was held, expected 8",
             rd_done_count - reads_before);
    end else begin
      $display("[%0d] eight reads passed a write whose data is held", cycle);
    end
    hold_wdata = 1'b0;
    drain("held data released");
    audit("after held write data");
  endtask

  // A write of a region under initialization whose data is held is refused,
  // and a read of its line behind it is served with the old data
  task automatic phase_init_refusal();
    int unsigned page = FRESH_PAGE + 11;
    line_addr_t line_addr = line_of(page, 2);
    int refuse_before;
    queue_write(line_addr, random_line());
    queue_write(line_of(page + 1, 2), random_line());
    drain("init refusal setup");
    refuse_before = refuse_count;
    hold_wdata = 1'b1;
    queue_write(line_addr, random_line(), '1, RESP_SLVERR);
    queue_read(line_addr);
    queue_read(line_of(page + 1, 2), RESP_OKAY, 1'b1, TRK_PROT, 1'b0, -1, 30);
    repeat (50) @(posedge clk);
    init_page  = page_idx_t'(page);
    init_pages = 1;
    @(posedge clk);
    init_active = 1'b1;
    repeat (200) @(posedge clk);
    hold_wdata = 1'b0;
    drain("write refused under initialization");
    init_active = 1'b0;
    if (refuse_count != refuse_before + 1) begin
      errors++;
      $error("init refusal: %0d refusals reported, expected 1", refuse_count - refuse_before);
    end
    audit("after the init refusal");
  endtask

  // Reads that fill every entry and all wait for held write data raise the
  // full-hold flag. One free entry, or the data, clears it.
  task automatic phase_all_held();
    int unsigned page = FRESH_PAGE + 13;
    line_addr_t  line_addr = line_of(page, 4);
    int unsigned start;
    $display("[%0d] all read entries held by write data", cycle);
    queue_write(line_addr, random_line());
    drain("all-held setup");
    hold_wdata = 1'b1;
    queue_write(line_addr, random_line());
    for (int i = 0; i < READS - 1; i++) queue_read(line_addr);
    start = cycle;
    while (rd_todo.size() > 0 && cycle - start < 2000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (rd_all_held) begin
      errors++;
      $error("all held: flag set with one read entry free");
    end
    queue_read(line_addr);
    while (rd_todo.size() > 0 && cycle - start < 4000) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!rd_all_held) begin
      errors++;
      $error("all held: flag clear with every read entry waiting for write data");
    end
    hold_wdata = 1'b0;
    repeat (20) @(posedge clk);
    if (rd_all_held) begin
      errors++;
      $error("all held: flag still set after the write data arrived");
    end
    drain("all-held release");
    audit("after all reads held");
  endtask

  // Protected writes that have not left when the lock is set are dropped
  task automatic phase_lock();
    int unsigned writes_before = dn_writes;
    ctr_block = 1'b1;
    for (int i = 0; i < 4; i++) begin
      queue_write(line_of(FRESH_PAGE + 10, i), random_line(), '1, RESP_SLVERR);
    end
    queue_write({28'h0_0040, 6'd1}, random_line());
    queue_read({28'h0_0040, 6'd1});
    repeat (20) @(posedge clk);
    locked = 1'b1;
    repeat (2) @(posedge clk);
    ctr_block = 1'b0;
    drain("writes under lock");
    for (int i = 0; i < 4; i++) begin
      if (dram.exists(line_of(FRESH_PAGE + 10, i))) begin
        errors++;
        $error("lock: a protected write reached DRAM after the lock");
      end
    end
    if (dn_writes != writes_before + 1) begin
      errors++;
      $error("lock: %0d writes left, only the passthrough one may", dn_writes - writes_before);
    end
    locked = 1'b0;
  endtask

  // A line's two beats fail with different codes. The answer carries the
  // worse code, DECERR above SLVERR, whichever beat brings it.
  function automatic axi_resp_e worse_of(input axi_resp_e first, input axi_resp_e second);
    if (first == RESP_DECERR || second == RESP_DECERR) return RESP_DECERR;
    if (first == RESP_SLVERR || second == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  task automatic phase_worse_beat();
    localparam int unsigned KINDS = 8;
    axi_resp_e codes[KINDS][BEATS_PER_LINE] = '{
        '{RESP_DECERR, RESP_SLVERR},
        '{RESP_SLVERR, RESP_DECERR},
        '{RESP_DECERR, RESP_OKAY},
        '{RESP_OKAY, RESP_DECERR},
        '{RESP_SLVERR, RESP_OKAY},
        '{RESP_OKAY, RESP_SLVERR},
        '{RESP_DECERR, RESP_DECERR},
        '{RESP_SLVERR, RESP_SLVERR}
    };
    automatic int unsigned lines = 0;
    automatic int unsigned decerr_lines = 0;
    automatic int unsigned pairs_before = dn_pairs;
    automatic int unsigned split_before = dn_split_lines;
    dn_pair = (channels == 2);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < KINDS; k++) begin
        automatic line_addr_t prot = image[round*KINDS+k].line_addr;
        automatic line_addr_t pass = {PAGE_ADDR_W'(28'h0_0050 + round), LINE_IN_PAGE_W'(k)};
        automatic axi_resp_e  expected = worse_of(codes[k][0], codes[k][1]);
        dn_beat_codes[prot] = {2'(codes[k][1]), 2'(codes[k][0])};
        dn_beat_codes[pass] = {2'(codes[k][1]), 2'(codes[k][0])};
        queue_read(prot, expected, 1'b0);
        queue_read(pass, expected, 1'b0);
        lines += 2;
        if (expected == RESP_DECERR) decerr_lines += 2;

        // Clean lines of both kinds, for the failing beats to pair with
        queue_read(image[32+(round*KINDS+k)%32].line_addr);
        queue_read({PAGE_ADDR_W'(28'h0_0058 + round), LINE_IN_PAGE_W'(k)});
      end
    end
    drain("lines whose beats fail with different codes");
    dn_pair = 1'b0;
    $display("[%0d] worse beat: %0d failing lines, %0d DECERR, %0d beat pairs, %0d lines split",
             cycle, lines, decerr_lines, dn_pairs - pairs_before, dn_split_lines - split_before);
    if (channels == 2 && dn_split_lines == split_before) begin
      errors++;
      $error("worse beat: no line had its beats on both read ports");
    end
  endtask

  // Report whether a waited-for state of the stand-ins was reached
  task automatic reached(input string what, input bit ok);
    if (!ok) begin
      errors++;
      $error("%s: not reached", what);
    end else begin
      $display("[%0d] %s", cycle, what);
    end
  endtask

  // Answers held by the stand-ins
  function automatic int unsigned old_hashes_held();
    automatic int unsigned count = 0;
    foreach (gh_jobs[i]) begin
      if (gh_jobs[i].rsp.job[TRK_TAG_W-1] && gh_jobs[i].rsp.job[TRK_TAG_W-2]) count++;
    end
    return count;
  endfunction

  function automatic int unsigned counters_held(input page_idx_t page);
    automatic int unsigned count = 0;
    foreach (ctr_jobs[i]) if (ctr_jobs[i].req.page == page) count++;
    return count;
  endfunction

  bit lock_on_fatal = 1'b0;

  // Lock as the engine does once a retried transaction fails for the last time
  always @(posedge clk) begin
    if (rst_n && lock_on_fatal && err_valid && err.cause == CAUSE_DN_FATAL) locked <= 1'b1;
  end

  // The lock drops protected writes that wait for counter answers and for
  // old-line hashes. Each waits for its answers before it leaves, and the
  // lines allocated after the lock get entries of their own.
  task automatic phase_lock_held_answers();
    automatic int unsigned page = FRESH_PAGE + 14;
    int unsigned start;
    line_t kept[6];
    for (int l = 0; l < 6; l++) queue_write(line_of(page, l), random_line());
    drain("held-answer setup");
    for (int l = 0; l < 6; l++) kept[l] = dram[line_of(page, l)];

    // Partial writes that wait for their old-line hashes
    gh_hold = 1'b1;
    for (int l = 0; l < 6; l++) begin
      queue_write(line_of(page, l), random_line(), {$urandom(), $urandom()}, RESP_SLVERR);
    end
    start = cycle;
    while (old_hashes_held() < 6 && cycle - start < 3000) @(posedge clk);
    reached("six old-line hashes held", old_hashes_held() >= 6);

    // Whole writes that wait for their counters, sent or queued
    ctr_held[page] = 1'b1;
    for (int l = 0; l < 4; l++) queue_write(line_of(page, 10 + l), random_line(), '1, RESP_SLVERR);
    start = cycle;
    while (counters_held(page) < 4 && cycle - start < 3000) @(posedge clk);
    reached("four counter requests held", counters_held(page) >= 4);
    ctr_block = 1'b1;
    for (int l = 0; l < 3; l++) queue_write(line_of(page, 20 + l), random_line(), '1, RESP_SLVERR);
    repeat (30) @(posedge clk);

    $display("[%0d] lock with %0d old-line hashes and %0d counter requests held", cycle,
             old_hashes_held(), counters_held(page));
    locked = 1'b1;
    repeat (40) @(posedge clk);

    // Lines after the lock: passthrough served, protected refused
    for (int i = 0; i < 6; i++) queue_write({28'h0_0060, 6'(i)}, random_line());
    for (int i = 0; i < 2; i++) begin
      queue_write(line_of(page, 30 + i), random_line(), '1, RESP_SLVERR, 1'b1);
    end
    repeat (40) @(posedge clk);
    ctr_block = 1'b0;
    ctr_held.delete();
    gh_hold = 1'b0;
    drain("answers released under the lock");

    for (int l = 0; l < 6; l++) begin
      if (dram[line_of(page, l)] !== kept[l]) begin
        errors++;
        $error("lock: a dropped partial write changed line %h", line_of(page, l));
      end
    end
    for (int l = 10; l < 23; l++) begin
      if (dram.exists(line_of(page, l))) begin
        errors++;
        $error("lock: a dropped write reached line %h", line_of(page, l));
      end
    end
    locked = 1'b0;
  endtask

  // The lock comes while partial writes have their old lines checked but
  // their hashes not yet sent, because the GHASH port takes nothing. Their
  // answers are held, and released in the cycle the hashes can go again.
  task automatic phase_lock_unsent_hashes();
    automatic int unsigned page = FRESH_PAGE + 42;
    int unsigned start;
    int unsigned reads_before;
    for (int l = 0; l < 6; l++) queue_write(line_of(page, l), random_line());
    drain("unsent-hash setup");
    reads_before = dn_reads;

    gh_block = 1'b1;
    for (int l = 0; l < 6; l++) begin
      queue_write(line_of(page, l), random_line(), {$urandom(), $urandom()}, RESP_SLVERR);
    end
    start = cycle;
    while ((dn_reads < reads_before + 6 || dn_out.size() > 0 || mac_jobs.size() > 0 ||
            aes_jobs.size() > 0) && cycle - start < 3000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    reached("old lines of six partial writes in, hashes held back",
            dn_reads == reads_before + 6 && dn_out.size() == 0 && mac_jobs.size() == 0 &&
            aes_jobs.size() == 0);

    hold_wr_rsp = 1'b1;
    locked = 1'b1;
    repeat (20) @(posedge clk);
    gh_block = 1'b0;
    hold_wr_rsp = 1'b0;
    for (int i = 0; i < 6; i++) queue_write({28'h0_0062, 6'(i)}, random_line());
    drain("hashes and answers released under the lock");
    locked = 1'b0;
  endtask

  // A write runs out of retries while a region command runs and other writes
  // wait for counter answers and old-line hashes. The lock that follows
  // drops them, and each leaves only once its answers are in.
  task automatic phase_fatal_held_answers();
    automatic int unsigned page = FRESH_PAGE + 15;
    automatic int unsigned region = FRESH_PAGE + 40;
    automatic line_addr_t doomed = line_of(FRESH_PAGE + 44, 0);
    automatic int err_before;
    automatic int refuse_before;
    int unsigned start;
    for (int l = 1; l < 4; l++) queue_write(line_of(page, l), random_line());
    drain("retry-out setup");
    err_before = err_count;
    refuse_before = refuse_count;

    // Region command over another page
    init_page = page_idx_t'(region);
    init_pages = 1;
    @(posedge clk);
    init_active = 1'b1;

    gh_hold = 1'b1;
    for (int l = 1; l < 4; l++) begin
      queue_write(line_of(page, l), random_line(), {$urandom(), $urandom()}, RESP_SLVERR);
    end
    start = cycle;
    while (old_hashes_held() < 3 && cycle - start < 3000) @(posedge clk);
    reached("three old-line hashes held", old_hashes_held() >= 3);
    ctr_held[page] = 1'b1;
    for (int l = 0; l < 4; l++) queue_write(line_of(page, 10 + l), random_line(), '1, RESP_SLVERR);
    queue_write(line_of(region, 0), random_line(), '1, RESP_SLVERR);
    start = cycle;
    while (counters_held(page) < 4 && cycle - start < 3000) @(posedge clk);
    reached("four counter requests held", counters_held(page) >= 4);

    // Reads in flight, and a write that spends its tries
    for (int i = 0; i < 4; i++) queue_read(image[i].line_addr);
    lock_on_fatal   = 1'b1;
    dn_fail[doomed] = DN_RETRIES + 1;
    queue_write(doomed, random_line(), '1, RESP_SLVERR);
    start = cycle;
    while (!locked && cycle - start < 3000) @(posedge clk);
    reached("lock after the last try", locked);
    repeat (40) @(posedge clk);

    for (int i = 0; i < 6; i++) queue_write({28'h0_0061, 6'(i)}, random_line());
    repeat (40) @(posedge clk);
    ctr_held.delete();
    gh_hold = 1'b0;
    drain("answers released after the last try");
    init_active = 1'b0;
    lock_on_fatal = 1'b0;
    locked = 1'b0;
    if (err_count != err_before + 1 || err_seen[$].cause != CAUSE_DN_FATAL ||
        err_seen[$].addr != {doomed, 6'd0}) begin
      errors++;
      $error("retry-out: no downstream-fatal error logged for %h", doomed);
    end
    if (refuse_count != refuse_before + 1) begin
      errors++;
      $error("retry-out: %0d refusals reported, expected 1", refuse_count - refuse_before);
    end
  endtask

  // Reads whose downstream answer failed while their pad and tag requests
  // could not leave. Once the requests can go, a failed read sends none, and
  // one that sent before the failure waits for its answers.
  task automatic phase_failed_reads_held();
    int unsigned start;
    aes_block = 1'b1;
    mac_block = 1'b1;
    hold_rsp  = 1'b1;
    for (int i = 0; i < 6; i++) begin
      automatic line_addr_t line_addr = image[40+i].line_addr;
      automatic axi_resp_e  code = (i % 2) ? RESP_DECERR : RESP_SLVERR;
      dn_beat_codes[line_addr] = {2'(code), 2'(code)};
      queue_read(line_addr, code, 1'b0);
    end
    start = cycle;
    while ((dn_beat_codes.size() > 0 || dn_out.size() > 0) && cycle - start < 3000) @(posedge clk);
    reached("six reads failed downstream", dn_beat_codes.size() == 0 && dn_out.size() == 0);
    repeat (10) @(posedge clk);
    aes_hold  = 1'b1;
    mac_hold  = 1'b1;
    aes_block = 1'b0;
    mac_block = 1'b0;
    repeat (20) @(posedge clk);
    hold_rsp = 1'b0;
    repeat (40) @(posedge clk);
    aes_hold = 1'b0;
    mac_hold = 1'b0;
    drain("failed reads with pad and tag requests released");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic phase_reset();
    for (int i = 0; i < 24; i++) begin
      queue_write(line_of(FRESH_PAGE + 9, i), random_line());
      queue_read(image[32+i].line_addr);
    end
    repeat (30) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rd_todo.delete();
    wr_todo.delete();
    rd_expect.delete();
    wr_expect.delete();
    rd_id_order.delete();
    wr_id_order.delete();
    wr_data_todo.delete();
    rd_in_burst = 1'b0;
    ctr_jobs.delete();
    mac_jobs.delete();
    aes_jobs.delete();
    gh_jobs.delete();
    dn_jobs.delete();
    dn_out.delete();
    rd_alloc_valid <= 1'b0;
    wr_alloc_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (busy || rd_rsp_valid || wr_rsp_valid || ctr_req_valid || dn_req_valid != '0 || aes_req_valid ||
        gh_req_valid || mac_req_valid || err_valid) begin
      errors++;
      $error("reset: tracker not idle");
    end
    queue_read(image[40].line_addr);
    rd_alloc_valid <= 1'b1;
    rd_alloc <= rd_todo[0].alloc;
    rd_alloc_id <= rd_todo[0].id;
    rd_alloc_last <= rd_todo[0].last;
    rst_n <= 1'b1;
    @(posedge clk);
    if (!rd_alloc_ready) begin
      errors++;
      $error("reset: first request after reset not taken");
    end
    drain("reset in mid-traffic");
  endtask

  task automatic phase_latency();
    int unsigned start;
    automatic int unsigned lines = 512;
    int unsigned first_done;
    real rate;
    stall_pct = 0;
    ctr_lat_max = 0;
    mac_lat_max = 0;
    aes_lat_max = 0;
    gh_lat_extra = 0;
    dn_lat_min = 40;
    dn_lat_max = 40;
    dn_in_order = 1'b1;
    measure = 1'b1;
    for (int i = 0; i < 8; i++) begin
      queue_read(image[i].line_addr);
      drain("single read");
    end
    measure = 1'b0;
    $display(
        "[%0d] latency: %0d cycles from the last DRAM beat to the completion, %0d to the first R beat",
        cycle, worst_latency, worst_latency + 1);
    if (worst_latency + 1 > 10) begin
      errors++;
      $error("read latency %0d cycles exceeds 10", worst_latency + 1);
    end

    // Single protected writes with every answer at once, the data eight
    // cycles after the allocation and a four-cycle downstream write, for the
    // record only
    dn_lat_min = 4;
    dn_lat_max = 4;
    data_lat_min = 8;
    data_lat_max = 0;
    measure = 1'b1;
    for (int i = 0; i < 8; i++) begin
      queue_write(image[i].line_addr, random_line());
      drain("single write");
    end
    measure = 1'b0;
    dn_lat_min = 40;
    dn_lat_max = 40;
    data_lat_min = 0;
    data_lat_max = 4;
    $display(
        "[%0d] write latency: %0d cycles from the line's data reaching the tracker to its answer",
        cycle, worst_write_latency);
    first_done = 0;
    start = rd_done_count;
    for (int i = 0; i < lines; i++) queue_read(image[i%IMAGE_LINES].line_addr);
    while (rd_done_count == start) @(posedge clk);
    first_done = cycle;
    drain("streamed reads");
    rate = real'(lines - 1) / real'(last_done - first_done);
    $display(
        "[%0d] throughput: %0d lines, %0.3f lines per cycle between the first and the last completion",
        cycle, lines, rate);
    if (rate < 0.475) begin
      errors++;
      $error("read throughput %0.3f lines per cycle is below 0.475", rate);
    end
  endtask

  // -------------------------------------------------------------------------
  // Two channels, one held not ready
  // -------------------------------------------------------------------------

  int unsigned pass_next = 0;
  int unsigned prot_next = 0;
  int unsigned unstaged = 0;

  // Count the writes the stage hands back, to show the case was reached
  always @(posedge clk) begin
    if (rst_n && u_dut.st_unstage) unstaged++;
  end

  // Fresh lines of one channel, each used once
  function automatic line_addr_t pass_line(input int channel);
    line_addr_t line_addr;
    bit found = 1'b0;
    while (!found) begin
      line_addr = {
        PAGE_ADDR_W'(28'h0_0800 + pass_next / LINES_PER_PAGE),
        LINE_IN_PAGE_W'(pass_next % LINES_PER_PAGE)
      };
      found = (chan_of(line_addr) == channel);
      pass_next++;
    end
    return line_addr;
  endfunction

  function automatic line_addr_t prot_line(input int channel);
    line_addr_t line_addr;
    bit found = 1'b0;
    while (!found) begin
      line_addr = line_of(FRESH_PAGE + 16 + prot_next / LINES_PER_PAGE, prot_next % LINES_PER_PAGE);
      found = (chan_of(line_addr) == channel);
      prot_next++;
    end
    return line_addr;
  endfunction

  function automatic line_addr_t image_line(input int channel, input int skip);
    foreach (image[i]) begin
      if (chan_of(image[i].line_addr) == channel) begin
        if (skip == 0) return image[i].line_addr;
        skip--;
      end
    end
    $fatal(1, "too few image lines on channel %0d", channel);
  endfunction

  // Wait, with the held port still held, until the free port has taken its
  // share of the queued lines
  task automatic wait_free_port(input string what, input int free, input int unsigned start,
                                input int unsigned expected);
    automatic int unsigned began = cycle;
    while (dn_port_count[free] - start < expected && cycle - began < 5000) @(posedge clk);
    repeat (200) @(posedge clk);
    if (dn_port_count[free] - start != expected) begin
      errors++;
      $error("%s: port %0d took %0d requests while port %0d was held, expected %0d", what, free,
             dn_port_count[free] - start, 1 - free, expected);
    end else begin
      $display("[%0d] %s: port %0d took all %0d of its requests while port %0d was held", cycle,
               what, free, expected, 1 - free);
    end
  endtask

  // Passthrough lines on both channels while one port takes nothing: the
  // other keeps sending its reads and writes, each kind oldest first. The
  // first write is for the held channel and reaches the stage before the
  // read ahead of it is refused, so the stage must hand it back.
  task automatic phase_held_port_pass(input int held);
    automatic int free = 1 - held;
    automatic int unsigned start = dn_port_count[free];
    automatic int unsigned reads_before = dn_reads;
    automatic int unsigned writes_before = dn_writes;
    automatic int unsigned expected = 0;
    automatic int stall_before = stall_pct;
    automatic int data_before = data_lat_max;
    stall_pct = 0;
    data_lat_max = 0;
    foreach (last_seq[c, k]) last_seq[c][k] = -1;
    order_check   = 1'b1;
    dn_hold[held] = 1'b1;
    queue_write(pass_line(held), random_line());
    queue_read(pass_line(held));
    for (int i = 0; i < 22; i++) begin
      automatic int channel = $urandom_range(1);
      automatic line_addr_t line_addr = pass_line(channel);
      if (i % 2 == 0) begin
        queue_write(line_addr, random_line(), (i % 4 == 0) ? '1 : {$urandom(), $urandom()});
      end else begin
        queue_read(line_addr);
      end
      if (channel == free) expected++;
    end
    wait_free_port($sformatf("passthrough, port %0d held", held), free, start, expected);
    dn_hold[held] = 1'b0;
    drain($sformatf("passthrough, port %0d released", held));
    order_check = 1'b0;
    stall_pct = stall_before;
    data_lat_max = data_before;
    if (dn_reads - reads_before + dn_writes - writes_before != 24) begin
      errors++;
      $error("held port: %0d downstream requests for 24 lines",
             dn_reads - reads_before + dn_writes - writes_before);
    end
  endtask

  // Protected reads, whole writes and partial writes on both channels. The
  // hold starts once traffic runs, so writes for the held channel meet the
  // stage, and the free port must still take every line of its channel. Each
  // call writes its own pair of fresh pages, and merges only onto lines it
  // wrote whole, so that no counter overflows and no re-encryption links the
  // two channels.
  task automatic phase_held_port_prot(input int held);
    automatic int free = 1 - held;
    automatic int unsigned start;
    automatic int unsigned expected = 0;
    automatic int image_used[2] = '{0, 0};
    line_addr_t whole[2][$];
    prot_next = held * 2 * LINES_PER_PAGE;
    for (int k = 0; k < 6; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        whole[c].push_back(prot_line(c));
        queue_write(whole[c][$], random_line());
      end
    end
    drain($sformatf("protected setup, port %0d to be held", held));
    start = dn_port_count[free];
    for (int i = 0; i < 24; i++) begin
      automatic int channel = $urandom_range(1);
      case (i % 4)
        0, 2: begin
          queue_read(image_line(channel, image_used[channel]));
          image_used[channel]++;
          if (channel == free) expected++;
        end
        1: begin
          queue_write(prot_line(channel), random_line());
          if (channel == free) expected++;
        end
        default: begin
          automatic logic [LINE_BYTES-1:0] strb = {$urandom(), $urandom()};
          queue_write(whole[channel].pop_front(), random_line(), strb);
          if (channel == free) expected += 2;
        end
      endcase
    end
    repeat (6) @(posedge clk);
    dn_hold[held] = 1'b1;
    wait_free_port($sformatf("protected, port %0d held", held), free, start, expected);
    dn_hold[held] = 1'b0;
    drain($sformatf("protected, port %0d released", held));
    audit($sformatf("after port %0d was held", held));
  endtask

  // Random traffic while each port in turn stops for a few hundred cycles
  task automatic phase_held_port_random(input int ops);
    automatic bit done = 1'b0;
    fork
      begin
        phase_random(ops);
        done = 1'b1;
      end
      begin
        while (!done) begin
          automatic int port = $urandom_range(1);
          dn_hold[port] = 1'b1;
          repeat ($urandom_range(100, 400)) @(posedge clk);
          dn_hold[port] = 1'b0;
          repeat ($urandom_range(20, 100)) @(posedge clk);
        end
      end
    join
    $display("[%0d] random traffic with held ports: %0d writes handed back by the stage so far",
             cycle, unstaged);
  endtask

  task automatic set_knobs(input int stalls);
    stall_pct = stalls;
    ctr_lat_max = 6;
    mac_lat_max = 6;
    aes_lat_max = 8;
    gh_lat_extra = 3;
    dn_lat_min = 2;
    dn_lat_max = 30;
  endtask

  // Run the phases of one test, or the whole sequence by default
  string test_name = "";

  task automatic run_named_test();
    case (test_name)
      "worse_beat": begin
        set_knobs(20);
        phase_worse_beat();
      end
      "free_after_answers": begin
        set_knobs(10);
        phase_lock_held_answers();
        phase_lock_unsent_hashes();
        phase_fatal_held_answers();
        phase_failed_reads_held();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("[%0d] entry owners: %0d requests taken, %0d faults", cycle, owner_requests,
             owner_errors);
  endtask

  initial begin
    read_setting();
    void'($value$plusargs("test=%s", test_name));
    $display(
        "tb_tracker: %0d read and %0d write entries, %0d channel(s), granule code %0d, test %s",
        READS, WRITES, channels, granule, (test_name == "") ? "all" : test_name);
    check_channel_function();
    load_image();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test_name != "") begin
      run_named_test();
      if (slot_busy != '0 || busy) begin
        errors++;
        $error("tracker not idle at the end");
      end
      $display("tb_tracker: %0d downstream reads, %0d writes, %0d errors", dn_reads, dn_writes,
               errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    set_knobs(0);
    phase_image_reads();
    phase_passthrough();
    phase_protected_writes();
    set_knobs(30);
    phase_image_reads();
    phase_random(600);
    phase_errors();
    set_knobs(20);
    phase_overflow();
    phase_entries_full();
    $display("[%0d] %0d busy answers so far", cycle, busy_answers);
    phase_held_responses();
    phase_late_requests();
    phase_held_data();
    phase_init_refusal();
    phase_all_held();
    if (channels == 2) begin
      phase_held_port_pass(1);
      phase_held_port_pass(0);
      phase_held_port_prot(0);
      phase_held_port_prot(1);
      phase_held_port_random(400);
    end
    phase_lock();
    phase_reset();
    phase_latency();

    if (slot_busy != '0 || busy) begin
      errors++;
      $error("tracker not idle at the end");
    end
    $display("[%0d] slot busy: %0d cycles checked, %0d with a slot used by writes alone, %0d wrong",
             cycle, busy_checks, busy_write_only, busy_mismatches);
    if (busy_write_only == 0) begin
      errors++;
      $error("slot busy: no cycle had a slot used by writes alone");
    end
    $display("[%0d] %0d reads answered ahead of an older read of another ID", cycle, rd_overtakes);
    if (rd_overtakes == 0) begin
      errors++;
      $error("no read was answered ahead of an older one");
    end
    $display("[%0d] entry owners: %0d requests taken, %0d faults", cycle, owner_requests,
             owner_errors);
    $display("[%0d] ports took %0d and %0d requests, the stage handed back %0d writes", cycle,
             dn_port_count[0], dn_port_count[1], unstaged);
    if (channels == 2 && (dn_port_count[0] == 0 || dn_port_count[1] == 0 || unstaged == 0)) begin
      errors++;
      $error("two channels: a port took nothing, or the stage never handed a write back");
    end
    $display("tb_tracker: %0d downstream reads, %0d writes, %0d errors", dn_reads, dn_writes,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("tb_tracker: timeout");
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
