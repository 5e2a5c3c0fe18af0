// Walker and tree top testbench

module tb_walker_env
  import ume_pkg::*;
  import ume_tb_crypto_pkg::aes128_encrypt;
  import ume_tb_crypto_pkg::ghash4;
#(
    parameter int unsigned SETS = NODE_SETS,
    parameter int unsigned WAYS = NODE_WAYS,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned WRITE_SLOWDOWN = 1,
    parameter string NAME = "walker"
);

  localparam int unsigned TOP_IDX_W = $clog2(L6_NODES);
  localparam int unsigned ON_CHIP_LEVEL = TREE_DRAM_LEVELS + 1;
  localparam int unsigned MAX_WALK_CYCLES = 4000;
  localparam int unsigned MAX_TEST_CYCLES = 100000;
  localparam int unsigned MAX_ERRORS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cold_rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Stop a run that hangs or has already failed many times
  always @(posedge clk) begin
    if ((cycle > MAX_TEST_CYCLES) || (errors > MAX_ERRORS)) begin
      $error("%s: stopped after %0d cycles with %0d errors", NAME, cycle, errors);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Walker ports
  logic [PAGE_ADDR_W-1:0] meta_base;
  logic inval = 1'b0;
  logic inval_done;
  init_span_t span = '0;
  logic init_walk_valid = 1'b0;
  logic init_walk_ready;
  init_walk_t init_walk = '0;
  logic init_busy;
  logic walk_req_valid = 1'b0;
  logic walk_req_ready;
  walk_req_t walk_req = '0;
  logic walk_rsp_valid;
  logic walk_rsp_ready = 1'b1;
  walk_rsp_t walk_rsp;
  level_t top_rd_level;
  logic [TOP_IDX_W-1:0] top_rd_index;
  tree_node_t top_rd_node;
  logic top_wr_valid;
  level_t top_wr_level;
  logic [TOP_IDX_W-1:0] top_wr_index;
  logic [2:0] top_wr_entry;
  mac_t top_wr_mac;
  logic dn_req_valid;
  logic dn_req_ready = 1'b0;
  dn_req_t dn_req;
  logic dn_rsp_valid = 1'b0;
  dn_rsp_t dn_rsp = '0;
  logic gh_req_valid;
  logic gh_req_ready = 1'b0;
  gh_req_t gh_req;
  logic gh_rsp_valid = 1'b0;
  logic gh_rsp_ready;
  gh_rsp_t gh_rsp = '0;
  logic aes_req_valid;
  logic aes_req_ready = 1'b0;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid = '0;
  logic [AES_LANES-1:0] aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp = '0;
  logic walker_err_valid;
  err_evt_t walker_err;
  logic stat_hit;
  logic stat_miss;
  logic clk_en;

  // Tree top ports
  logic init_valid = 1'b0;
  level_t init_level = '0;
  logic [TOP_IDX_W-1:0] init_index = '0;
  tree_node_t init_node = '0;
  logic locked;
  logic log_valid;
  cause_e log_cause;
  level_t log_level;
  logic [ADDR_W-1:0] log_addr;
  logic err_clear = 1'b0;
  logic tree_valid;
  logic clean;
  major_t hwm;

  ume_walker #(
      .MSHRS(MSHRS),
      .SETS (SETS),
      .WAYS (WAYS)
  ) u_walker (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (1'b0),
      .i_meta_base     (meta_base),
      .i_locked        (locked),
      .i_inval         (inval),
      .o_inval_done    (inval_done),
      .i_span          (span),
      .i_init_valid    (init_walk_valid),
      .o_init_ready    (init_walk_ready),
      .i_init_walk     (init_walk),
      .o_init_busy     (init_busy),
      .i_walk_req_valid(walk_req_valid),
      .o_walk_req_ready(walk_req_ready),
      .i_walk_req      (walk_req),
      .o_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp_ready(walk_rsp_ready),
      .o_walk_rsp      (walk_rsp),
      .o_top_rd_level  (top_rd_level),
      .o_top_rd_index  (top_rd_index),
      .i_top_rd_node   (top_rd_node),
      .o_top_wr_valid  (top_wr_valid),
      .o_top_wr_level  (top_wr_level),
      .o_top_wr_index  (top_wr_index),
      .o_top_wr_entry  (top_wr_entry),
      .o_top_wr_mac    (top_wr_mac),
      .o_dn_req_valid  (dn_req_valid),
      .i_dn_req_ready  (dn_req_ready),
      .o_dn_req        (dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .o_gh_req_valid  (gh_req_valid),
      .i_gh_req_ready  (gh_req_ready),
      .o_gh_req        (gh_req),
      .i_gh_rsp_valid  (gh_rsp_valid),
      .o_gh_rsp_ready  (gh_rsp_ready),
      .i_gh_rsp        (gh_rsp),
      .o_aes_req_valid (aes_req_valid),
      .i_aes_req_ready (aes_req_ready),
      .o_aes_req       (aes_req),
      .i_aes_rsp_valid (aes_rsp_valid),
      .o_aes_rsp_ready (aes_rsp_ready),
      .i_aes_rsp       (aes_rsp),
      .o_err_valid     (walker_err_valid),
      .o_err           (walker_err),
      .o_stat_node_hit (stat_hit),
      .o_stat_node_miss(stat_miss),
      .o_clk_en        (clk_en)
  );

  ume_tree_top #(
      .ERR_SOURCES (1),
      .MARK_SOURCES(1)
  ) u_top (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cold_rst_n      (cold_rst_n),
      .i_rd_level        (top_rd_level),
      .i_rd_index        (top_rd_index),
      .o_rd_node         (top_rd_node),
      .i_wr_valid        (top_wr_valid),
      .i_wr_level        (top_wr_level),
      .i_wr_index        (top_wr_index),
      .i_wr_entry        (top_wr_entry),
      .i_wr_mac          (top_wr_mac),
      .i_init_valid      (init_valid),
      .i_init_level      (init_level),
      .i_init_index      (init_index),
      .i_init_node       (init_node),
      .i_hwm_valid       (1'b0),
      .i_hwm_value       ('0),
      .o_hwm             (hwm),
      .i_tree_valid_set  (1'b0),
      .i_tree_valid_clear(1'b0),
      .i_clean_set       (1'b0),
      .i_clean_clear     (1'b0),
      .o_tree_valid      (tree_valid),
      .o_clean           (clean),
      .o_locked          (locked),
      .i_err_valid       (walker_err_valid),
      .i_err             (walker_err),
      .i_err_clear       (err_clear),
      .o_err_valid       (log_valid),
      .o_err_cause       (log_cause),
      .o_err_level       (log_level),
      .o_err_addr        (log_addr)
  );

  // Expected images from the generator
  key_t tree_key;
  logic [WIN_PAGES_W-1:0] win_pages;
  int ctr_lines;
  int far_lines[$];
  line_t base_ctr[int];
  line_t final_ctr[int];
  line_t base_node[int];
  line_t final_node[int];
  logic [ADDR_W-1:0] ctr_addr[int];
  logic [ADDR_W-1:0] node_address[int];
  mac_t base_root[ROOT_ENTRIES];
  mac_t final_root[ROOT_ENTRIES];
  int update_index[$];
  line_t update_line[$];

  function automatic int node_key(input int level, input int index);
    return level * (1 << 20) + index;
  endfunction

  task automatic load_image(input string path, input bit is_final);
    int file;
    string kind;
    string comment;
    int ctr_index, level, index;
    logic [ADDR_W-1:0] addr;
    line_t line;
    mac_t mac;
    logic [PAGE_ADDR_W-1:0] base;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(comment, file));
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      case (kind)
        "K": void'($fscanf(file, "%h %h %h %h", tree_key, base, win_pages, ctr_lines));
        "C": begin
          void'($fscanf(file, "%h %h %h", ctr_index, addr, line));
          ctr_addr[ctr_index] = addr;
          if (is_final) final_ctr[ctr_index] = line;
          else base_ctr[ctr_index] = line;
        end
        "N": begin
          void'($fscanf(file, "%d %h %h %h", level, index, addr, line));
          node_address[node_key(level, index)] = addr;
          if (is_final) final_node[node_key(level, index)] = line;
          else base_node[node_key(level, index)] = line;
        end
        "R": begin
          void'($fscanf(file, "%d %h", index, mac));
          if (is_final) final_root[index] = mac;
          else base_root[index] = mac;
        end
        default: $fatal(1, "bad line kind %s in %s", kind, path);
      endcase
    end
    $fclose(file);
    meta_base = base;
  endtask

  task automatic load_updates(input string path);
    int file;
    string kind;
    string comment;
    int ctr_index;
    line_t line;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(comment, file));
    while ($fscanf(
        file, "%s %h %h", kind, ctr_index, line
    ) == 3) begin
      update_index.push_back(ctr_index);
      update_line.push_back(line);
    end
    $fclose(file);
  endtask

  // Crypto stand-ins
  block_t aes_memo[block_t];
  block_t tree_h;

  function automatic block_t tree_aes(input block_t data);
    if (!aes_memo.exists(data)) aes_memo[data] = aes128_encrypt(tree_key, data);
    return aes_memo[data];
  endfunction

  typedef struct {
    longint unsigned due;
    logic [JOB_W-1:0] job;
    block_t value;
    bit held;
    bit forced;
    bit meet;
    bit root;
    int slot;
  } crypto_item_t;

  crypto_item_t gh_queue[$];
  crypto_item_t aes_queue[$];
  int gh_ready_percent = 80;
  int aes_ready_percent = 80;
  bit aes_hold_next = 1'b0;

  // Hold update MACs of on-chip levels so that a root write and an update
  // write below it become ready in one cycle. Root MACs are held, then the
  // level-5 MACs of higher slots and the MACs of node entries.
  bit meet_mode = 1'b0;
  int meet_released = 0;
  longint unsigned meet_since = 0;

  function automatic bit root_held_below(input int slot);
    foreach (aes_queue[i]) begin
      if (aes_queue[i].held && aes_queue[i].meet && aes_queue[i].root &&
          (aes_queue[i].slot < slot)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void meet_hold(input logic [JOB_W-1:0] job, inout crypto_item_t item);
    int slot;
    item.meet = 1'b0;
    item.root = 1'b0;
    item.slot = WALK_SLOTS;
    if (!meet_mode) return;
    if (job[JOB_W-1-:2] == 2'b00) begin
      slot = int'(job[JOB_W-3:0]);
      if (u_walker.slot_r[slot].op != WALK_UPDATE) return;
      if (u_walker.slot_r[slot].level == 3'(ON_CHIP_LEVEL)) begin
        item.meet = 1'b1;
        item.root = 1'b1;
        item.slot = slot;
      end else if ((u_walker.slot_r[slot].level == 3'(TREE_DRAM_LEVELS)) && root_held_below(slot)) begin
        item.meet = 1'b1;
        item.slot = slot;
      end
    end else if (root_held_below(WALK_SLOTS)) begin
      item.meet = 1'b1;
    end
    if (item.meet && meet_since == 0) meet_since = cycle;
    item.held = item.held || item.meet;
  endfunction

  // Release every held MAC at once when a root MAC and a lower write's MAC
  // are both held, or give up after a while or at the end of the case
  always @(posedge clk) begin
    bit pair;
    if (rst_n && meet_since != 0) begin
      pair = 1'b0;
      foreach (aes_queue[i]) begin
        if (aes_queue[i].held && aes_queue[i].meet && !aes_queue[i].root &&
            (aes_queue[i].slot < WALK_SLOTS) && root_held_below(
                aes_queue[i].slot
            )) begin
          pair = 1'b1;
        end
      end
      if (pair || !meet_mode || (cycle - meet_since > 600)) begin
        automatic crypto_item_t roots [$];
        automatic crypto_item_t writes[$];
        automatic crypto_item_t checks[$];
        automatic crypto_item_t rest  [$];
        foreach (aes_queue[i]) begin
          automatic crypto_item_t item = aes_queue[i];
          if (item.meet && item.held) begin
            item.held = 1'b0;
            item.forced = 1'b1;
            item.due = cycle;
            item.meet = 1'b0;
            if (item.root) roots.push_back(item);
            else if (item.slot < WALK_SLOTS) writes.push_back(item);
            else checks.push_back(item);
          end else begin
            rest.push_back(item);
          end
        end

        // Deliver root and lower write MACs in one cycle, node checks beside them
        aes_queue = {roots, writes, checks, rest};
        meet_released += pair;
        meet_since = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gh_req_ready <= 1'b0;
      gh_rsp_valid <= 1'b0;
      gh_queue.delete();
    end else begin
      gh_req_ready <= ($urandom_range(99) < gh_ready_percent);
      if (gh_req_valid && gh_req_ready) begin
        crypto_item_t item;
        if (!gh_req.key.tree || (gh_req.mode != GH_MODE_NODE)) begin
          errors++;
          $error("GHASH request without tree key or node mode");
        end
        item.due = cycle + $urandom_range(2, 9);
        item.job = gh_req.job;
        item.held = 1'b0;
        item.value = ghash4(
          tree_h,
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
            64'd512, 64'd0
          }
        );
        gh_queue.push_back(item);
      end
      if (gh_rsp_valid && gh_rsp_ready) begin
        gh_rsp_valid <= 1'b0;
      end
      if (!gh_rsp_valid || gh_rsp_ready) begin
        gh_rsp_valid <= 1'b0;
        foreach (gh_queue[i]) begin
          if (gh_queue[i].due <= cycle) begin
            gh_rsp_valid <= 1'b1;
            gh_rsp <= '{job: gh_queue[i].job, hash: gh_queue[i].value};
            gh_queue.delete(i);
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    int lane;
    if (!rst_n) begin
      aes_req_ready <= 1'b0;
      aes_rsp_valid <= '0;
      aes_queue.delete();
    end else begin
      aes_req_ready <= ($urandom_range(99) < aes_ready_percent);
      if (aes_req_valid && aes_req_ready) begin
        crypto_item_t item;
        if (!aes_req.raw || !aes_req.key.tree) begin
          errors++;
          $error("AES request not raw or not under the tree key");
        end
        item.due = cycle + $urandom_range(5, 24);
        item.job = aes_req.job;
        item.value = tree_aes(aes_req.data);
        item.held = aes_hold_next;
        item.forced = 1'b0;
        aes_hold_next = 1'b0;
        meet_hold(aes_req.job, item);
        aes_queue.push_back(item);
      end
      aes_rsp_valid <= '0;
      lane = 0;
      for (int i = 0; i < aes_queue.size() && lane < AES_LANES; i++) begin
        if (aes_queue[i].due <= cycle && !aes_queue[i].held &&
            (aes_queue[i].forced || ($urandom_range(
                3
            ) != 0))) begin
          if (aes_rsp_ready != '1) begin
            errors++;
            $error("walker not ready for AES results");
          end
          aes_rsp_valid[lane] <= 1'b1;
          aes_rsp[lane] <= '{job: aes_queue[i].job, counter: 3'd0, result: aes_queue[i].value};
          aes_queue.delete(i);
          i--;
          lane++;
        end
      end
    end
  end

  // Sparse DRAM with latency and injected errors
  typedef struct {
    longint unsigned due;
    logic [JOB_W-1:0] tag;
    logic write;
    line_addr_t addr;
    line_t data;
    int beat;
    axi_resp_e resp;
  } dram_item_t;

  line_t mem[line_addr_t];
  int read_delay[line_addr_t];
  int read_errors[line_addr_t];
  int write_errors[line_addr_t];
  int reads[line_addr_t];
  int writes[line_addr_t];
  dram_item_t dram_queue[$];
  int dn_ready_percent = 80;
  int latency_min = 10;
  int latency_max = 60;
  int reads_in_flight = 0;
  int most_reads_in_flight = 0;
  longint unsigned last_read_rsp[line_addr_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_req_ready <= 1'b0;
      dn_rsp_valid <= 1'b0;
      dram_queue.delete();
      reads_in_flight = 0;
    end else begin
      dn_req_ready <= ($urandom_range(99) < dn_ready_percent);
      if (dn_req_valid && dn_req_ready) begin
        dram_item_t item;
        item.tag = dn_req.tag;
        item.write = dn_req.cls == DN_META_WR;
        item.addr = dn_req.line_addr;
        item.data = dn_req.data;
        item.beat = 0;
        item.resp = RESP_OKAY;
        item.due = cycle +
            (item.write ? WRITE_SLOWDOWN : 1) * $urandom_range(latency_min, latency_max);
        if (!(dn_req.cls inside {DN_META_RD, DN_META_WR})) begin
          errors++;
          $error("walker request of class %s", dn_req.cls.name());
        end
        if (item.write) begin
          if (dn_req.strb != '1) begin
            errors++;
            $error("write-back with partial strobes");
          end
          writes[item.addr] = writes.exists(item.addr) ? writes[item.addr] + 1 : 1;
          if (write_errors.exists(item.addr) && write_errors[item.addr] > 0) begin
            write_errors[item.addr]--;
            item.resp = RESP_SLVERR;
          end
        end else begin
          reads[item.addr] = reads.exists(item.addr) ? reads[item.addr] + 1 : 1;
          if (read_delay.exists(item.addr)) item.due += read_delay[item.addr];
          if (read_errors.exists(item.addr) && read_errors[item.addr] > 0) begin
            read_errors[item.addr]--;
            item.resp = RESP_SLVERR;
          end
          item.data = mem.exists(item.addr) ? mem[item.addr] : '0;
          reads_in_flight++;
          if (reads_in_flight > most_reads_in_flight) most_reads_in_flight = reads_in_flight;
        end
        dram_queue.push_back(item);
      end
      dn_rsp_valid <= 1'b0;
      foreach (dram_queue[i]) begin
        if (dram_queue[i].due <= cycle) begin
          dn_rsp_valid <= 1'b1;
          dn_rsp.tag   <= dram_queue[i].tag;
          dn_rsp.write <= dram_queue[i].write;
          dn_rsp.resp  <= dram_queue[i].resp;
          if (dram_queue[i].write) begin
            dn_rsp.beat <= 1'b0;
            dn_rsp.data <= '0;
            if (dram_queue[i].resp == RESP_OKAY) mem[dram_queue[i].addr] = dram_queue[i].data;
            dram_queue.delete(i);
          end else begin
            dn_rsp.beat <= 1'(dram_queue[i].beat);
            dn_rsp.data <= dram_queue[i].data[DATA_W*dram_queue[i].beat+:DATA_W];
            if (dram_queue[i].beat == 1) begin
              last_read_rsp[dram_queue[i].addr] = cycle;
              reads_in_flight--;
              dram_queue.delete(i);
            end else begin
              dram_queue[i].beat = 1;
              dram_queue[i].due  = cycle + $urandom_range(1, 3);
            end
          end
          break;
        end
      end
    end
  end

  // Walk responses and error events
  typedef struct {
    logic fail;
    level_t level;
    walk_op_e op;
    longint unsigned at;
  } result_t;

  result_t results[int];
  longint unsigned issued_at[int];
  err_evt_t err_seen[$];
  longint unsigned longest_walk = 0;
  longint unsigned longest_mixed_walk = 0;
  bit mixed_phase = 1'b0;
  int hazard_holds = 0;
  int overwrites = 0;
  int slot_overwrites = 0;
  int rsp_ready_percent = 100;

  always @(posedge clk) begin
    walk_rsp_ready <= rst_n && ($urandom_range(99) < rsp_ready_percent);
    if (walk_rsp_valid && walk_rsp_ready && rst_n) begin
      if (results.exists(walk_rsp.tag)) begin
        errors++;
        $error("second response for tag %0d", walk_rsp.tag);
      end
      results[walk_rsp.tag] = '{
          fail: walk_rsp.fail,
          level: walk_rsp.level,
          op: walk_rsp.op,
          at: cycle
      };
      if (issued_at.exists(walk_rsp.tag) && (cycle - issued_at[walk_rsp.tag] > longest_walk)) begin
        longest_walk = cycle - issued_at[walk_rsp.tag];
      end
      if (mixed_phase && issued_at.exists(
              walk_rsp.tag
          ) && (cycle - issued_at[walk_rsp.tag] > longest_mixed_walk)) begin
        longest_mixed_walk = cycle - issued_at[walk_rsp.tag];
      end
    end
    if (walker_err_valid) begin
      err_seen.push_back(walker_err);
    end
    if (u_walker.cache_rsp_valid && !u_walker.cache_rsp_hit && u_walker.miss_blocked &&
        (u_walker.rsp_kind inside {2'd0, 2'd1})) begin
      hazard_holds++;
    end
    for (int k = 0; k < 2; k++) begin
      if (u_walker.overwrite_valid[k] && u_walker.overwrite_level[k] == 3'd0) begin
        for (int s = 0; s < WALK_SLOTS; s++) begin
          if (u_walker.slot_r[s].state == 4'd3 && u_walker.slot_r[s].expected_valid &&
              u_walker.slot_r[s].index == u_walker.overwrite_index[k]) begin
            slot_overwrites++;
          end
        end
      end
      if (u_walker.overwrite_valid[k]) begin
        for (int e = 0; e < MSHRS; e++) begin
          if (u_walker.entry_r[e].valid && u_walker.entry_r[e].parent == 3'd4 &&
              u_walker.entry_r[e].level == u_walker.overwrite_level[k] &&
              u_walker.entry_r[e].index == NODE_IDX_W'(u_walker.overwrite_index[k])) begin
            overwrites++;
          end
        end
      end
    end
  end

  // Write-back traffic and the waits it causes
  int dirty_evictions = 0;
  int write_back_holds = 0;
  int fill_waits = 0;
  int fill_wait_run = 0;
  int longest_fill_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_walker.wb_push) dirty_evictions++;
      if (u_walker.cache_rsp_valid && !u_walker.cache_rsp_hit && u_walker.wb_query_hit &&
          (u_walker.rsp_kind inside {2'd0, 2'd1})) begin
        write_back_holds++;
      end
      if (u_walker.commit_fill_want && !u_walker.wb_credit) begin
        fill_waits++;
        fill_wait_run++;
        if (fill_wait_run > longest_fill_wait) longest_fill_wait = fill_wait_run;
      end else begin
        fill_wait_run = 0;
      end
    end
  end

  // Node checks held while an update write of level 6 waits for the
  // on-chip port, and root writes that go first. The specification allows
  // one cycle plus one for each root write that goes first, at most
  // (walk slots - 1) cycles.
  int top_hold_run = 0;
  int longest_top_hold = 0;
  int check_hold_run = 0;
  int longest_check_hold = 0;
  int roots_first = 0;
  int roots_first_on_check = 0;

  always @(posedge clk) begin
    bit top_hold;
    bit check_ready;
    if (!rst_n) begin
      top_hold_run   = 0;
      check_hold_run = 0;
    end else begin
      top_hold = (|u_walker.u_slots.top_below_root) && !u_walker.u_slots.update_valid_r &&
          !u_walker.u_slots.update_reserved_r && !u_walker.overwrite_valid[0];
      check_ready = 1'b0;
      for (int e = 0; e < MSHRS; e++) begin
        if (u_walker.entry_r[e].valid && u_walker.entry_r[e].result == 2'd0 &&
            u_walker.entry_r[e].parent == 3'd4 && u_walker.entry_r[e].mac_valid) begin
          check_ready = 1'b1;
        end
      end
      top_hold_run = top_hold ? top_hold_run + 1 : 0;
      if (top_hold_run > longest_top_hold) longest_top_hold = top_hold_run;
      check_hold_run = (top_hold && check_ready) ? check_hold_run + 1 : 0;
      if (check_hold_run > longest_check_hold) longest_check_hold = check_hold_run;
      if (top_hold && u_walker.u_slots.top_pick && u_walker.u_slots.top_root) begin
        roots_first++;
        if (check_ready) roots_first_on_check++;
      end
      if (check_hold_run > WALK_SLOTS - 1) begin
        errors++;
        $error("node check held %0d cycles behind on-chip update writes, bound %0d",
               check_hold_run, WALK_SLOTS - 1);
      end
    end
  end

  // Drivers
  int next_tag = 0;
  bit issuing = 1'b0;

  // Threads share the request port, so take turns
  task automatic issue(input walk_op_e op, input int ctr_index, input line_t block, output int tag);
    while (issuing) @(posedge clk);
    issuing = 1'b1;
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    results.delete(tag);
    @(posedge clk);
    walk_req_valid <= 1'b1;
    walk_req <= '{
        tag: JOB_W'(tag),
        op: op,
        index: ctr_idx_t'(ctr_index),
        block: ctr_line_t'(block)
    };
    do @(posedge clk); while (!walk_req_ready);
    issued_at[tag] = cycle;
    walk_req_valid <= 1'b0;
    issuing = 1'b0;
  endtask

  task automatic wait_result(input int tag, input int limit = MAX_WALK_CYCLES);
    longint unsigned start;
    start = cycle;
    while (!results.exists(
        tag
    )) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        errors++;
        $error("walk with tag %0d did not finish within %0d cycles", tag, limit);
        return;
      end
    end
  endtask

  task automatic expect_result(input string what, input int tag, input logic fail,
                               input level_t level = 0);
    wait_result(tag);
    if (!results.exists(tag)) return;
    if (results[tag].fail !== fail || (fail && results[tag].level !== level)) begin
      errors++;
      $error("%s: expected fail %0d level %0d, saw fail %0d level %0d", what, fail, level,
             results[tag].fail, results[tag].level);
    end
  endtask

  task automatic expect_error(input string what, input cause_e cause, input level_t level,
                              input logic [ADDR_W-1:0] addr);
    if (err_seen.size() == 0) begin
      errors++;
      $error("%s: no error event", what);
      return;
    end
    if (err_seen[0].cause != cause || err_seen[0].level != level || err_seen[0].addr != addr) begin
      errors++;
      $error("%s: error %s level %0d addr %h, expected %s level %0d addr %h", what,
             err_seen[0].cause.name(), err_seen[0].level, err_seen[0].addr, cause.name(), level,
             addr);
    end
    void'(err_seen.pop_front());
  endtask

  // Wait for the walker to go idle and check that its clock enable drops
  task automatic wait_idle(input string what);
    int low;
    low = 0;
    for (int i = 0; i < 20000 && low < 4; i++) begin
      @(posedge clk);
      low = clk_en ? 0 : low + 1;
    end
    if (low < 4) begin
      errors++;
      $error("%s: clock enable still high", what);
    end
  endtask

  task automatic check_clock_drop(input string what);
    int count;
    count = 0;
    while (clk_en && count < 16) begin
      @(posedge clk);
      count++;
    end
    if (clk_en) begin
      errors++;
      $error("%s: clock enable high 16 cycles after the last response", what);
    end
  endtask

  function automatic line_addr_t ctr_line(input int ctr_index);
    return line_addr_t'(ctr_addr[ctr_index] >> LINE_OFS_W);
  endfunction

  function automatic line_addr_t node_line(input int level, input int index);
    return line_addr_t'(node_address[node_key(level, index)] >> LINE_OFS_W);
  endfunction

  task automatic load_dram(input bit use_final);
    mem.delete();
    foreach (base_ctr[ctr_index]) begin
      mem[ctr_line(ctr_index)] = use_final ? final_ctr[ctr_index] : base_ctr[ctr_index];
    end
    foreach (base_node[key]) begin
      if (key / (1 << 20) <= TREE_DRAM_LEVELS) begin
        mem[line_addr_t'(node_address[key] >> LINE_OFS_W)] = use_final ? final_node[key] : base_node[key];
      end
    end
  endtask

  task automatic load_top(input bit use_final);
    for (int index = 0; index < L6_NODES; index++) begin
      @(posedge clk);
      init_valid <= 1'b1;
      init_level <= level_t'(ON_CHIP_LEVEL);
      init_index <= TOP_IDX_W'(index);
      if (base_node.exists(node_key(ON_CHIP_LEVEL, index))) begin
        init_node <= use_final ? final_node[node_key(ON_CHIP_LEVEL, index)] :
            base_node[node_key(ON_CHIP_LEVEL, index)];
      end else begin
        init_node <= '0;
      end
    end
    @(posedge clk);
    init_level <= '0;
    init_index <= '0;
    init_node  <= '0;
    for (int r = 0; r < ROOT_ENTRIES; r++) begin
      init_node.entry[r] <= mac_to_lanes(use_final ? final_root[r] : base_root[r]);
    end
    @(posedge clk);
    init_valid <= 1'b0;
  endtask

  task automatic walker_reset();
    wait_idle("before reset");
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_counts();
    reads.delete();
    writes.delete();
    most_reads_in_flight = 0;
  endtask

  function automatic int total_reads();
    int sum;
    sum = 0;
    foreach (reads[a]) sum += reads[a];
    return sum;
  endfunction

  function automatic int read_count(input line_addr_t addr);
    return reads.exists(addr) ? reads[addr] : 0;
  endfunction

  // Tree MAC of a child at its address
  function automatic mac_t tree_mac(input line_t data, input logic [ADDR_W-1:0] addr);
    block_t hash;
    hash = ghash4(
        tree_h,
        line_block(
            data, 0
        ),
        line_block(
            data, 1
        ),
        line_block(
            data, 2
        ),
        line_block(
            data, 3
        ),
        {
          64'd512, 64'd0
        }
    );
    return mac_t'(tree_aes(
        hash ^ {addr[ADDR_W-1:LINE_OFS_W], {(BLOCK_W - LINE_ADDR_W) {1'b0}}}
    ) >> (BLOCK_W - MAC_W));
  endfunction

  // Page entry of an initialized page, written to one half of a counter line
  function automatic line_t init_entry(input line_t line, input int sel, input major_t major,
                                       input key_id_t key_id);
    ctr_line_t ctr;
    ctr = ctr_line_t'(line);
    ctr.entry[sel] = '{written: '0, base: '0, key_id: key_id, major: major};
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      if (ctr.ext[j].high != '0 && ctr.ext[j].page == 1'(sel)) ctr.ext[j] = '0;
    end
    return line_t'(ctr);
  endfunction

  // Initialization of a region of pages as the engine does it: drop the
  // region's nodes, write new counter lines and inside nodes, then send the
  // MACs of children whose parent straddles the edge. The line before the
  // first inside line and the first inside line are updated first, so a
  // dirty straddling node and a dirty inside node are in the cache when the
  // drop comes. An edge line, which holds a region page and a page outside
  // the region, gets its new page entry and an update walk as the counter
  // cache's eviction would send.
  int region_count = 0;

  task automatic init_region(input int first, input int count);
    int end_page;
    int tag;
    int tags[$];
    int edges[$];
    mac_t macs[int];
    mac_t next_macs[int];
    int walks;
    major_t major;
    int lo;
    int hi;
    longint unsigned start;
    end_page = first + count;
    region_count++;
    major = major_t'(1000 + region_count);

    // Items inside the region, a level-k item covering 2 * 8^k pages
    for (int level = 0; level < 8; level++) begin
      longint step;
      step = longint'(2) << (3 * level);
      span.lo[level] = WIN_PAGES_W'((first + step - 1) / step);
      span.hi[level] = WIN_PAGES_W'((end_page == int'(win_pages)) ? (end_page + step - 1) / step :
                                    end_page / step);
    end
    $display("%s: initialization walks over pages %0d to %0d, counter lines %0d to %0d inside",
             NAME, first, end_page - 1, int'(span.lo[0]), int'(span.hi[0]) - 1);

    // Dirty a straddling node and an inside node
    lo = int'(span.lo[0]);
    hi = int'(span.hi[0]);
    if (lo > 0) begin
      final_ctr[lo-1] = final_ctr[lo-1] ^ (line_t'(1) << 200);
      issue(WALK_UPDATE, lo - 1, final_ctr[lo-1], tag);
      expect_result("update beside the region", tag, 1'b0);
    end
    issue(WALK_UPDATE, lo, final_ctr[lo], tag);
    expect_result("update inside the region", tag, 1'b0);

    // Drop the region's nodes
    clear_counts();
    @(posedge clk);
    inval <= 1'b1;
    start = cycle;
    while (!inval_done && cycle - start < MAX_WALK_CYCLES) @(posedge clk);
    if (!inval_done) begin
      errors++;
      $error("region drop did not finish");
    end
    inval <= 1'b0;
    @(posedge clk);
    foreach (writes[addr]) begin
      for (int index = span.lo[1]; index < span.hi[1]; index++) begin
        if (addr == node_line(1, index)) begin
          errors++;
          $error("region drop wrote back inside node %0d", index);
        end
      end
    end

    // New page entries of edge lines
    if (first % 2 == 1) edges.push_back(first / 2);
    if (end_page % 2 == 1 && end_page < int'(win_pages)) edges.push_back(end_page / 2);
    foreach (edges[i]) begin
      for (int sel = 0; sel < 2; sel++) begin
        if (2 * edges[i] + sel >= first && 2 * edges[i] + sel < end_page) begin
          final_ctr[edges[i]] = init_entry(final_ctr[edges[i]], sel, major,
                                           key_id_t'(2 * edges[i] + sel));
        end
      end
    end

    // New counter lines, inside nodes built bottom up
    for (int index = lo; index < hi; index++) begin
      final_ctr[index] = '0;
      for (int sel = 0; sel < 2; sel++) begin
        if (2 * index + sel < int'(win_pages)) begin
          final_ctr[index] = init_entry(final_ctr[index], sel, major, key_id_t'(2 * index + sel));
        end
      end
      mem[ctr_line(index)] = final_ctr[index];
      macs[index] = tree_mac(final_ctr[index], ctr_addr[index]);
    end
    walks = 0;
    for (int level = 1; level <= ON_CHIP_LEVEL; level++) begin
      next_macs.delete();
      for (int index = int'(span.lo[level]); index < int'(span.hi[level]); index++) begin
        line_t node;
        node = '0;
        for (int c = 0; c < 8; c++) begin
          if (macs.exists(8 * index + c)) node[64*c+:64] = mac_to_lanes(macs[8*index+c]);
        end
        if (level <= TREE_DRAM_LEVELS) begin
          mem[node_line(level, index)] = node;
        end else begin
          @(posedge clk);
          init_valid <= 1'b1;
          init_level <= level_t'(level);
          init_index <= TOP_IDX_W'(index);
          init_node  <= node;
          @(posedge clk);
          init_valid <= 1'b0;
        end
        next_macs[index] = tree_mac(node, node_address[node_key(level, index)]);
      end
      foreach (macs[index]) begin
        if (!next_macs.exists(index / 8)) begin
          @(posedge clk);
          init_walk_valid <= 1'b1;
          init_walk <= '{
              level: level_t'(level - 1),
              index: ctr_idx_t'(index),
              mac: macs[index]
          };
          do @(posedge clk); while (!init_walk_ready);
          init_walk_valid <= 1'b0;
          walks++;
        end
      end
      macs = next_macs;
    end

    // Carry inside level-6 nodes into their root entries
    foreach (macs[index]) begin
      @(posedge clk);
      init_walk_valid <= 1'b1;
      init_walk <= '{level: level_t'(ON_CHIP_LEVEL), index: ctr_idx_t'(index), mac: macs[index]};
      do @(posedge clk); while (!init_walk_ready);
      init_walk_valid <= 1'b0;
      walks++;
    end
    start = cycle;
    do @(posedge clk); while (init_busy && cycle - start < MAX_WALK_CYCLES);
    if (init_busy) begin
      errors++;
      $error("initialization walks did not finish");
    end
    $display("%s: %0d initialization walks, region drop and walks done", NAME, walks);

    // Write back the edge lines
    foreach (edges[i]) begin
      mem[ctr_line(edges[i])] = final_ctr[edges[i]];
      issue(WALK_UPDATE, edges[i], final_ctr[edges[i]], tag);
      expect_result("update of an edge line", tag, 1'b0);
    end
    if (edges.size() != 0) $display("%s: %0d edge lines updated", NAME, edges.size());

    // Region and neighbours verify warm, then cold after a flush
    for (int pass = 0; pass < 2; pass++) begin
      tags.delete();
      for (int index = lo - 1; index <= hi; index++) begin
        if (final_ctr.exists(index)) begin
          issue(WALK_VERIFY, index, final_ctr[index], tag);
          tags.push_back(tag);
        end
      end
      foreach (tags[i])
      expect_result(pass ? "cold verify of the region" : "verify of the region", tags[i], 1'b0);
      if (pass == 0) begin
        issue(WALK_FLUSH, 0, '0, tag);
        expect_result("flush after initialization", tag, 1'b0);
        walker_reset();
      end
    end
  endtask

  // Cases
  initial begin
    int tag;
    int tags[$];
    int ctr_index;
    line_t block;
    line_t current[int];
    int busy_index[int];
    int verify_tag;
    int first_tag;
    int old_tags;
    walk_op_e ops[$];
    bit update_out;
    bit verify_out;
    bit in_flight;

    load_image("dv/tests/cases/tree_base.hex", 1'b0);
    load_image("dv/tests/cases/tree_final.hex", 1'b1);
    load_updates("dv/tests/cases/tree_updates.hex");
    tree_h = aes128_encrypt(tree_key, '0);
    foreach (base_ctr[index]) if (index >= ctr_lines) far_lines.push_back(index);
    $display("%s: %0d pages, %0d counter lines from 0 and %0d far ones, %0d nodes, %0d updates loaded",
             NAME, win_pages, ctr_lines, far_lines.size(), base_node.size(), update_index.size());

    // State the DRAM's times to the bound checker: the model's longest
    // latency, the one delayed fetch below, and room for ready stalls and
    // responses queued behind others
    if (WRITE_SLOWDOWN > 1) begin
      u_walker.u_bound_props.set_dram_times(longint'(latency_max + 600 + 40),
                                            longint'(WRITE_SLOWDOWN * latency_max + 40));
    end

    repeat (4) @(posedge clk);
    cold_rst_n <= 1'b1;
    rst_n <= 1'b1;
    load_dram(1'b0);
    load_top(1'b0);

    // Verify a cold counter line up to the on-chip level
    $display("%s: verify walk to the on-chip level", NAME);
    clear_counts();
    latency_min = 60;
    latency_max = 60;
    issue(WALK_VERIFY, 100, base_ctr[100], tag);
    expect_result("cold verify", tag, 1'b0);
    check_clock_drop("cold verify");
    for (int level = 1; level <= 5; level++) begin
      if (read_count(node_line(level, 100 >> (3 * level))) != 1) begin
        errors++;
        $error("cold verify: level %0d node read %0d times", level, read_count(
               node_line(level, 100 >> (3 * level))));
      end
    end
    if (most_reads_in_flight < 5) begin
      errors++;
      $error("cold verify: ancestors fetched one at a time (%0d in flight)", most_reads_in_flight);
    end

    // Stop at a cached level-1 node
    $display("%s: verify walk stopping at a cached node", NAME);
    clear_counts();
    latency_min = 10;
    latency_max = 60;
    issue(WALK_VERIFY, 101, base_ctr[101], tag);
    expect_result("cached verify", tag, 1'b0);
    issue(WALK_VERIFY, 96, base_ctr[96], tag);
    expect_result("cached verify", tag, 1'b0);
    if (total_reads() != 0) begin
      errors++;
      $error("cached verify: %0d DRAM reads", total_reads());
    end
    check_clock_drop("cached verify");

    // Verify a far line, whose chain ends at level-6 node 3 and root entry 3,
    // then its sibling from the cached level-1 node
    $display("%s: verify walks under another level-6 node", NAME);
    clear_counts();
    issue(WALK_VERIFY, far_lines[0], base_ctr[far_lines[0]], tag);
    expect_result("far verify", tag, 1'b0);
    for (int level = 1; level <= TREE_DRAM_LEVELS; level++) begin
      if (read_count(node_line(level, far_lines[0] >> (3 * level))) != 1) begin
        errors++;
        $error("far verify: level %0d node read %0d times", level, read_count(
               node_line(level, far_lines[0] >> (3 * level))));
      end
    end
    issue(WALK_VERIFY, far_lines[1], base_ctr[far_lines[1]], tag);
    expect_result("far cached verify", tag, 1'b0);
    if (total_reads() != TREE_DRAM_LEVELS) begin
      errors++;
      $error("far verify: %0d DRAM reads, expected %0d", total_reads(), TREE_DRAM_LEVELS);
    end
    check_clock_drop("far verify");

    // Parallel walks merge on shared ancestors
    $display("%s: parallel walks merge", NAME);
    walker_reset();
    clear_counts();
    tags.delete();
    for (int i = 0; i < 6; i++) begin
      issue(WALK_VERIFY, 8 * i + 1, base_ctr[8*i+1], tag);
      tags.push_back(tag);
    end
    issue(WALK_VERIFY, 2, base_ctr[2], tag);
    tags.push_back(tag);
    foreach (tags[i]) expect_result("merged verify", tags[i], 1'b0);
    if (total_reads() != 10) begin
      errors++;
      $error("merged verify: %0d DRAM reads, expected 10", total_reads());
    end
    check_clock_drop("merged verify");

    // Tampered counter block
    $display("%s: tampered counter block", NAME);
    block = base_ctr[3];
    block[200] = !block[200];
    issue(WALK_VERIFY, 3, block, tag);
    expect_result("tampered block", tag, 1'b1, 3'd1);
    expect_error("tampered block", CAUSE_TREE_MAC, 3'd1, ctr_addr[3]);
    @(posedge clk);
    if (!locked || !log_valid || log_cause != CAUSE_TREE_MAC || log_addr != ctr_addr[3]) begin
      errors++;
      $error("tampered block: tree top did not lock and log");
    end

    // Tampered node two levels up
    $display("%s: tampered level-2 node", NAME);
    walker_reset();
    mem[node_line(2, 5)][77] = !mem[node_line(2, 5)][77];
    issue(WALK_VERIFY, 330, base_ctr[330], tag);
    tags.delete();
    tags.push_back(tag);
    issue(WALK_VERIFY, 331, base_ctr[331], tag);
    tags.push_back(tag);
    issue(WALK_VERIFY, 380, base_ctr[380], tag);
    tags.push_back(tag);
    foreach (tags[i]) expect_result("tampered node", tags[i], 1'b1, 3'd3);
    expect_error("tampered node", CAUSE_TREE_MAC, 3'd3, node_address[node_key(2, 5)]);
    // A later walk may fetch the bad node again and report it again
    while (err_seen.size() != 0) begin
      expect_error("tampered node again", CAUSE_TREE_MAC, 3'd3, node_address[node_key(2, 5)]);
    end
    mem[node_line(2, 5)] = base_node[node_key(2, 5)];
    check_clock_drop("tampered node");

    // Tampered level-5 node, caught against level-6 node 6
    $display("%s: tampered level-5 node under level-6 node 6", NAME);
    walker_reset();
    ctr_index = far_lines[2];
    mem[node_line(5, ctr_index >> 15)][300] = !mem[node_line(5, ctr_index >> 15)][300];
    issue(WALK_VERIFY, ctr_index, base_ctr[ctr_index], tag);
    expect_result("tampered level-5 node", tag, 1'b1, 3'd6);
    expect_error("tampered level-5 node", CAUSE_TREE_MAC, 3'd6,
                 node_address[node_key(5, ctr_index >> 15)]);
    while (err_seen.size() != 0) begin
      expect_error("tampered level-5 node again", CAUSE_TREE_MAC, 3'd6,
                   node_address[node_key(5, ctr_index >> 15)]);
    end
    mem[node_line(5, ctr_index >> 15)] = base_node[node_key(5, ctr_index >> 15)];
    check_clock_drop("tampered level-5 node");

    // Downstream read errors: one retried, one persistent
    $display("%s: downstream read errors", NAME);
    walker_reset();
    clear_counts();
    read_errors[node_line(3, 0)] = 1;
    issue(WALK_VERIFY, 200, base_ctr[200], tag);
    expect_result("retried read", tag, 1'b0);
    if (read_count(node_line(3, 0)) != 2) begin
      errors++;
      $error("retried read: level-3 node read %0d times", read_count(node_line(3, 0)));
    end
    read_errors[node_line(1, 260>>3)] = DN_RETRIES + 1;
    issue(WALK_VERIFY, 260, base_ctr[260], tag);
    expect_result("failed read", tag, 1'b1, 3'd1);
    if (err_seen.size() != 0) begin
      errors++;
      $error("failed read of a verify walk raised an error event: %s level %0d addr %h",
             err_seen[0].cause.name(), err_seen[0].level, err_seen[0].addr);
      err_seen.delete();
    end
    issue(WALK_VERIFY, 261, base_ctr[261], tag);
    expect_result("read after failed read", tag, 1'b0);
    check_clock_drop("downstream read errors");

    // Update walk whose node fetch fails past its retries, then a verify walk
    // in the same slot and entry
    $display("%s: update walk with a failing node fetch", NAME);
    walker_reset();
    err_seen.delete();
    read_errors[node_line(1, 300>>3)] = DN_RETRIES + 1;
    issue(WALK_UPDATE, 300, base_ctr[300], tag);
    wait_result(tag);
    if (results.exists(tag) && !results[tag].fail) begin
      errors++;
      $error("failed update fetch: update walk answered without a failure");
    end
    expect_error("failed update fetch", CAUSE_DN_FATAL, 3'd0, node_address[node_key(1, 300>>3)]);
    walker_reset();
    err_seen.delete();
    read_errors[node_line(1, 420>>3)] = DN_RETRIES + 1;
    issue(WALK_VERIFY, 420, base_ctr[420], tag);
    expect_result("failed verify fetch", tag, 1'b1, 3'd1);
    if (err_seen.size() != 0) begin
      errors++;
      $error("failed verify fetch: error event %s level %0d addr %h", err_seen[0].cause.name(),
             err_seen[0].level, err_seen[0].addr);
      err_seen.delete();
    end
    check_clock_drop("failing node fetches");

    // Replayed level-1 node, level-2 node and counter blocks, level 3 delayed
    $display("%s: replay with a delayed level-3 fetch", NAME);
    walker_reset();
    @(posedge clk);
    cold_rst_n <= 1'b0;
    @(posedge clk);
    cold_rst_n <= 1'b1;
    load_dram(1'b1);
    load_top(1'b1);
    mem[node_line(1, 1)] = base_node[node_key(1, 1)];
    mem[node_line(2, 0)] = base_node[node_key(2, 0)];
    mem[ctr_line(13)] = base_ctr[13];
    mem[ctr_line(14)] = base_ctr[14];
    read_delay[node_line(3, 0)] = 600;
    last_read_rsp.delete();
    err_seen.delete();
    issue(WALK_VERIFY, 13, base_ctr[13], tag);
    tags.delete();
    tags.push_back(tag);
    repeat (200) @(posedge clk);
    issue(WALK_VERIFY, 14, base_ctr[14], tag);
    tags.push_back(tag);
    foreach (tags[i]) begin
      expect_result("replay", tags[i], 1'b1, 3'd3);
      if (results.exists(
              tags[i]
          ) && last_read_rsp.exists(
              node_line(3, 0)
          ) && results[tags[i]].at <= last_read_rsp[node_line(
              3, 0
          )]) begin
        errors++;
        $error("replay: walk answered before its level-3 ancestor arrived");
      end
    end
    expect_error("replay", CAUSE_TREE_MAC, 3'd3, node_address[node_key(2, 0)]);
    read_delay.delete();
    check_clock_drop("replay");

    // Reset with walks, updates and fetches in flight. The updates rewrite
    // unchanged blocks, so the tree stays valid wherever the reset lands.
    $display("%s: reset in mid-traffic, then a walk in the first cycle", NAME);
    walker_reset();
    @(posedge clk);
    cold_rst_n <= 1'b0;
    @(posedge clk);
    cold_rst_n <= 1'b1;
    load_dram(1'b0);
    load_top(1'b0);
    err_seen.delete();
    tags.delete();
    ops.delete();
    first_tag = next_tag;
    fork
      begin
        for (int i = 0; i < 24; i++) begin
          ctr_index = (37 + 53 * i) % ctr_lines;
          issue((i % 3 == 2) ? WALK_UPDATE : WALK_VERIFY, ctr_index, base_ctr[ctr_index], tag);
          tags.push_back(tag);
          ops.push_back((i % 3 == 2) ? WALK_UPDATE : WALK_VERIFY);
        end
      end
    join_none
    repeat ($urandom_range(10, 80)) @(posedge clk);

    // Wait until a verify walk, an update walk and a node fetch are all open
    in_flight = 1'b0;
    for (int c = 0; c < 4000 && !in_flight; c++) begin
      @(posedge clk);
      update_out = 1'b0;
      verify_out = 1'b0;
      foreach (tags[i]) begin
        if (!results.exists(tags[i])) begin
          if (ops[i] == WALK_UPDATE) update_out = 1'b1;
          else verify_out = 1'b1;
        end
      end
      in_flight = update_out && verify_out && (reads_in_flight > 0);
    end
    if (!in_flight) begin
      errors++;
      $error("mid-traffic reset: walks, updates and fetches were never in flight together");
    end
    disable fork;
    old_tags = (next_tag - first_tag + 256) % 256;
    $display("%s: reset with %0d walks accepted and %0d node reads in flight", NAME, old_tags,
             reads_in_flight);

    // Hold reset for four cycles and check that no port offers a transfer
    rst_n <= 1'b0;
    walk_req_valid <= 1'b0;
    issuing = 1'b0;
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      if (walk_req_ready || top_wr_valid) begin
        errors++;
        $error("reset cycle %0d: walk request ready or tree top write asserted", c);
      end
      if ((c > 0) && (walk_rsp_valid || dn_req_valid || gh_req_valid || aes_req_valid ||
                      walker_err_valid)) begin
        errors++;
        $error("reset cycle %0d: a valid output is asserted", c);
      end
      @(posedge clk);
    end
    for (int i = 0; i < old_tags; i++) results.delete((first_tag + i) % 256);

    // Present a walk in the first cycle after reset
    ctr_index = 250;
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    rst_n <= 1'b1;
    walk_req_valid <= 1'b1;
    walk_req <= '{
        tag: JOB_W'(tag),
        op: WALK_VERIFY,
        index: ctr_idx_t'(ctr_index),
        block: ctr_line_t'(base_ctr[ctr_index])
    };
    do @(posedge clk); while (!walk_req_ready);
    issued_at[tag] = cycle;
    walk_req_valid <= 1'b0;
    expect_result("first walk after reset", tag, 1'b0);

    // Carry on with normal traffic
    tags.delete();
    for (int i = 0; i < 6; i++) begin
      ctr_index = (101 + 67 * i) % ctr_lines;
      issue((i % 2 == 1) ? WALK_UPDATE : WALK_VERIFY, ctr_index, base_ctr[ctr_index], tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) expect_result("walk after reset", tags[i], 1'b0);
    wait_idle("after mid-traffic reset");
    for (int i = 0; i < old_tags; i++) begin
      if (results.exists((first_tag + i) % 256)) begin
        errors++;
        $error("mid-traffic reset: walk with tag %0d answered after the reset",
               (first_tag + i) % 256);
      end
    end
    if (err_seen.size() != 0) begin
      errors++;
      $error("mid-traffic reset: error event %s level %0d addr %h", err_seen[0].cause.name(),
             err_seen[0].level, err_seen[0].addr);
      err_seen.delete();
    end

    // An update walk writes entry (N, c) while a verify walk waits to check
    // the new block against the old (N, c). The verify walk's MAC is held in
    // the AES model until the update has written N.
    $display("%s: update overwrites the expected MAC of a waiting verify walk", NAME);
    ctr_index = 212;
    issue(WALK_VERIFY, ctr_index ^ 1, base_ctr[ctr_index^1], tag);
    expect_result("overwrite setup", tag, 1'b0);
    wait_idle("overwrite setup");
    block = base_ctr[ctr_index];
    block[300] = !block[300];
    slot_overwrites = 0;
    aes_hold_next = 1'b1;
    issue(WALK_VERIFY, ctr_index, block, verify_tag);
    repeat (40) @(posedge clk);
    issue(WALK_UPDATE, ctr_index, block, tag);
    expect_result("overwriting update", tag, 1'b0);
    foreach (aes_queue[i]) aes_queue[i].held = 1'b0;
    expect_result("verify against the overwritten MAC", verify_tag, 1'b0);
    if (slot_overwrites == 0) begin
      errors++;
      $error("overwrite: the update did not meet a waiting verify walk");
    end
    issue(WALK_FLUSH, 0, '0, tag);
    expect_result("flush after the overwrite", tag, 1'b0);
    walker_reset();
    issue(WALK_VERIFY, ctr_index, block, tag);
    expect_result("cold verify of the new block", tag, 1'b0);
    issue(WALK_VERIFY, ctr_index, base_ctr[ctr_index], tag);
    expect_result("cold verify of the old block", tag, 1'b1, 3'd1);
    expect_error("old block", CAUSE_TREE_MAC, 3'd1, ctr_addr[ctr_index]);
    if (err_seen.size() != 0) begin
      errors++;
      $error("overwrite: error event %s level %0d addr %h", err_seen[0].cause.name(),
             err_seen[0].level, err_seen[0].addr);
      err_seen.delete();
    end
    check_clock_drop("overwrite");

    // Update walks racing verify walks, then a flush
    $display("%s: update walks with racing verify walks", NAME);
    mixed_phase = 1'b1;
    walker_reset();
    @(posedge clk);
    cold_rst_n <= 1'b0;
    @(posedge clk);
    cold_rst_n <= 1'b1;
    load_dram(1'b0);
    load_top(1'b0);
    err_seen.delete();
    results.delete();
    foreach (base_ctr[index_key]) current[index_key] = base_ctr[index_key];
    busy_index.delete();
    tags.delete();
    fork
      begin
        for (int u = 0; u < update_index.size(); u++) begin
          int waited;
          int ctr_index;
          ctr_index   = update_index[u];
          waited = 0;
          while (busy_index.exists(
              ctr_index
          ) && waited < MAX_WALK_CYCLES) begin
            @(posedge clk);
            waited++;
          end
          busy_index[ctr_index] = 1;
          mem[ctr_line(ctr_index)] = update_line[u];
          issue(WALK_UPDATE, ctr_index, update_line[u], tag);
          fork
            automatic int update_tag = tag;
            automatic int updated_index = ctr_index;
            automatic line_t new_block = update_line[u];
            begin
              int verify_tag;
              wait_result(update_tag);
              current[updated_index] = new_block;
              // Refetch the evicted block at once, as a counter cache miss would
              if ($urandom_range(1)) begin
                issue(WALK_VERIFY, updated_index, new_block, verify_tag);
                expect_result("refetch after update", verify_tag, 1'b0);
              end
              busy_index.delete(updated_index);
            end
          join_none
          repeat ($urandom_range(0, 12)) @(posedge clk);
        end
      end
      begin
        for (int v = 0; v < 60; v++) begin
          int verify_tag;
          int ctr_index;
          // Verify a sibling of a counter line under update, or any line
          ctr_index = $urandom_range(1) ? (update_index[$urandom_range(update_index.size()-1)] ^ 1) :
              $urandom_range(ctr_lines - 1);
          if (!busy_index.exists(ctr_index)) begin
            busy_index[ctr_index] = 1;
            issue(WALK_VERIFY, ctr_index, current[ctr_index], verify_tag);
            fork
              automatic int racing_tag = verify_tag;
              automatic int racing_index = ctr_index;
              begin
                expect_result("racing verify", racing_tag, 1'b0);
                busy_index.delete(racing_index);
              end
            join_none
          end
          repeat ($urandom_range(0, 20)) @(posedge clk);
        end
      end
    join
    wait fork;
    if (err_seen.size() != 0) begin
      errors++;
      $error("update walks: %0d error events, first %s level %0d addr %h", err_seen.size(),
             err_seen[0].cause.name(), err_seen[0].level, err_seen[0].addr);
      err_seen.delete();
    end

    mixed_phase = 1'b0;

    // A root write goes first while an update write of level 6 waits,
    // with a node check ready. The updates carry the lines' current content,
    // so the tree keeps its content.
    $display("%s: root write first while a lower on-chip update write waits", NAME);
    meet_mode = 1'b1;
    for (int attempt = 0; attempt < 12 && roots_first_on_check == 0; attempt++) begin
      int first_index;
      int second_index;
      int check_index;
      int first_tag;
      int second_tag;
      int check_tag;
      int waited;
      first_index  = update_index[(2*attempt)%update_index.size()];
      second_index = update_index[(2*attempt+1)%update_index.size()];
      check_index  = (first_index + 61 * (attempt + 1)) % ctr_lines;
      if (second_index == first_index || check_index == first_index || check_index == second_index) begin
        continue;
      end
      issue(WALK_UPDATE, first_index, current[first_index], first_tag);
      waited = 0;
      while (!root_held_below(
          WALK_SLOTS
      ) && waited < MAX_WALK_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      issue(WALK_UPDATE, second_index, current[second_index], second_tag);
      issue(WALK_VERIFY, check_index, current[check_index], check_tag);
      expect_result("first update", first_tag, 1'b0);
      expect_result("second update", second_tag, 1'b0);
      expect_result("check under the on-chip writes", check_tag, 1'b0);
      $display("%s: attempt %0d, %0d root writes first, %0d with a node check ready", NAME,
               attempt, roots_first, roots_first_on_check);
      foreach (err_seen[i]) begin
        $display("%s: attempt %0d error %s level %0d addr %h (lines %0d %0d check %0d)", NAME,
                 attempt, err_seen[i].cause.name(), err_seen[i].level, err_seen[i].addr,
                 first_index, second_index, check_index);
      end
      err_seen.delete();
    end
    meet_mode = 1'b0;
    wait_idle("root write first");
    if (WRITE_SLOWDOWN > 1 && (dirty_evictions == 0 || write_back_holds == 0 || fill_waits == 0)) begin
      errors++;
      $error(
          "slow writes: %0d dirty evictions, %0d fetches held behind a write-back, %0d fill waits",
          dirty_evictions, write_back_holds, fill_waits);
    end
    if (roots_first == 0) begin
      errors++;
      $error("no root write went first while a lower on-chip update write waited");
    end

    // Flush with one retried write-back error
    $display("%s: flush", NAME);
    write_errors[node_line(1, 13>>3)] = 1;
    issue(WALK_FLUSH, 0, '0, tag);
    expect_result("flush", tag, 1'b0);
    wait_idle("flush");
    foreach (final_node[key]) begin
      if (key / (1 << 20) <= TREE_DRAM_LEVELS) begin
        if (mem[line_addr_t'(node_address[key]>>LINE_OFS_W)] !== final_node[key]) begin
          errors++;
          $error("after flush: level %0d node %0d differs from the expected tree", key / (1 << 20),
                 key % (1 << 20));
        end
      end
    end
    for (int index = 0; index < L6_NODES; index++) begin
      tree_node_t expected;
      expected = final_node.exists(node_key(ON_CHIP_LEVEL, index)) ?
          final_node[node_key(ON_CHIP_LEVEL, index)] : '0;
      if (u_top.level6_r[index] !== expected) begin
        errors++;
        $error("after flush: on-chip level 6 node %0d differs", index);
      end
    end
    for (int r = 0; r < ROOT_ENTRIES; r++) begin
      if (u_top.root_r[r] !== final_root[r]) begin
        errors++;
        $error("after flush: root %0d is %h, expected %h", r, u_top.root_r[r], final_root[r]);
      end
    end

    // Every updated counter line verifies from DRAM with a cold cache
    $display("%s: cold verify of updated counter lines", NAME);
    walker_reset();
    tags.delete();
    for (int u = 0; u < 12; u++) begin
      issue(WALK_VERIFY, update_index[u], final_ctr[update_index[u]], tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) expect_result("verify after flush", tags[i], 1'b0);

    // Initialization walks: one counter line, a region across level-1 and
    // level-2 node boundaries with an edge line at each end, and the last
    // pages of the window, whose last line has one page
    init_region(400, 2);
    init_region(237, 44);
    init_region(int'(win_pages) - 23, 23);
    if (err_seen.size() != 0) begin
      errors++;
      $error("initialization walks: error event %s", err_seen[0].cause.name());
      err_seen.delete();
    end

    // Write-back that keeps failing
    $display("%s: write-back failing past its retries", NAME);
    issue(WALK_UPDATE, 77, final_ctr[77], tag);
    expect_result("rewrite update", tag, 1'b0);
    write_errors[node_line(1, 77>>3)] = DN_RETRIES + 1;
    issue(WALK_FLUSH, 0, '0, tag);
    expect_result("failing flush", tag, 1'b1, 3'd0);
    expect_error("failing flush", CAUSE_DN_FATAL, 3'd0, node_address[node_key(1, 77>>3)]);
    check_clock_drop("failing flush");
    @(posedge clk);
    if (!locked) begin
      errors++;
      $error("failing flush: no lock");
    end

    wait_idle("end");
    $display(
        "%s: longest walk %0d cycles, %0d with updates racing, DRAM latency up to %0d (one fetch +600)",
        NAME, longest_walk, longest_mixed_walk, latency_max);
    $display(
        "%s: %0d fetches held behind a write-back or an update, %0d waiting expected MACs overwritten",
        NAME, hazard_holds, overwrites + slot_overwrites);
    $display(
        "%s: %0d dirty node evictions, %0d fetches held behind a write-back, %0d cycles of fills waiting for a write-back place (longest %0d)",
        NAME, dirty_evictions, write_back_holds, fill_waits, longest_fill_wait);
    $display(
        "%s: %0d root writes first while a level-6 write waits (%0d with a node check ready), longest hold %0d cycles, longest node check hold %0d cycles, bound %0d",
        NAME, roots_first, roots_first_on_check, longest_top_hold, longest_check_hold,
        WALK_SLOTS - 1);
    $display("%s: %0d errors in %0d cycles", NAME, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
