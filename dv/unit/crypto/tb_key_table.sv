// Key table testbench with the AES pool and the GHASH unit

module tb_key_table;
  import ume_pkg::*;
  import tb_crypto_vectors_pkg::*;

  localparam int unsigned LANES = AES_LANES;
  localparam int unsigned CLIENTS = 4;
  localparam int unsigned TREE_CLIENT = 1;
  localparam int unsigned FLOWS_PER_CLIENT = 40;
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned FIRST_TREE = 8;
  localparam int unsigned SECOND_TREE = 9;
  localparam int unsigned RELOAD_KEY = 10;
  localparam int unsigned NO_KEY = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cold_rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle++;

  // Key load port and status
  logic key_valid = 1'b0;
  logic key_ready;
  key_id_t key_id;
  logic key_tree;
  key_t key_value;
  logic tree_valid = 1'b0;
  logic tree_key_valid;
  logic load_busy;
  logic key_refused;
  logic [NUM_KEYS-1:0] slot_valid;
  logic [NUM_KEYS-1:0] slot_hold;
  logic [NUM_KEYS-1:0] slot_busy;

  // AES pool
  logic [AES_CLIENTS-1:0] aes_req_valid;
  logic [AES_CLIENTS-1:0] aes_req_ready;
  aes_req_t [AES_CLIENTS-1:0] aes_req;
  logic [AES_CLIENTS-1:0][LANES-1:0] aes_rsp_valid;
  logic [AES_CLIENTS-1:0][LANES-1:0] aes_rsp_ready;
  aes_rsp_t [LANES-1:0] aes_rsp;
  logic aes_key_rd_valid;
  logic aes_key_rd_ready;
  key_sel_t aes_key_rd_sel;
  key_t aes_key;
  key_t aes_round_key;
  logic [LANES-1:0] lane_clk_en;

  // GHASH unit
  logic [GH_CLIENTS-1:0] gh_req_valid = '0;
  logic [GH_CLIENTS-1:0] gh_req_ready;
  gh_req_t [GH_CLIENTS-1:0] gh_req;
  logic [GH_CLIENTS-1:0] gh_rsp_valid;
  logic [GH_CLIENTS-1:0] gh_rsp_ready = '0;
  gh_rsp_t gh_rsp;
  logic pow_valid;
  logic pow_ready;
  block_t [3:0] pow_operand;
  logic pow_rsp_valid;
  logic pow_rsp_ready;
  block_t [1:0] pow_result;
  logic gh_key_rd_valid;
  logic gh_key_rd_ready;
  key_sel_t gh_key_rd_sel;
  block_t [NUM_POWERS-1:0] gh_powers;
  logic gh_clk_en;

  logic [CLIENTS-1:0] tb_aes_valid = '0;
  aes_req_t [CLIENTS-1:0] tb_aes_req;
  logic [CLIENTS-1:0][LANES-1:0] tb_aes_ready = '0;

  assign aes_req_valid[CLIENTS-1:0] = tb_aes_valid;
  assign aes_req[CLIENTS-1:0] = tb_aes_req;
  assign aes_rsp_ready[CLIENTS-1:0] = tb_aes_ready;

  ume_key_table u_keys (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cold_rst_n    (cold_rst_n),
      .i_key_valid     (key_valid),
      .o_key_ready     (key_ready),
      .i_key_id        (key_id),
      .i_key_tree      (key_tree),
      .i_key_value     (key_value),
      .i_tree_valid    (tree_valid),
      .o_tree_key_valid(tree_key_valid),
      .o_load_busy     (load_busy),
      .o_key_refused   (key_refused),
      .o_slot_valid    (slot_valid),
      .o_slot_hold     (slot_hold),
      .i_slot_busy     (slot_busy),
      .i_aes_rd_valid  (aes_key_rd_valid),
      .o_aes_rd_ready  (aes_key_rd_ready),
      .i_aes_rd_sel    (aes_key_rd_sel),
      .o_aes_key       (aes_key),
      .o_aes_round_key (aes_round_key),
      .i_gh_rd_valid   (gh_key_rd_valid),
      .o_gh_rd_ready   (gh_key_rd_ready),
      .i_gh_rd_sel     (gh_key_rd_sel),
      .o_gh_powers     (gh_powers),
      .o_aes_req_valid (aes_req_valid[AES_CL_KEYS]),
      .i_aes_req_ready (aes_req_ready[AES_CL_KEYS]),
      .o_aes_req       (aes_req[AES_CL_KEYS]),
      .i_aes_rsp_valid (aes_rsp_valid[AES_CL_KEYS]),
      .o_aes_rsp_ready (aes_rsp_ready[AES_CL_KEYS]),
      .i_aes_rsp       (aes_rsp),
      .o_pow_valid     (pow_valid),
      .i_pow_ready     (pow_ready),
      .o_pow_operand   (pow_operand),
      .i_pow_rsp_valid (pow_rsp_valid),
      .o_pow_rsp_ready (pow_rsp_ready),
      .i_pow_result    (pow_result)
  );

  ume_aes_pool u_pool (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (1'b0),
      .i_req_valid   (aes_req_valid),
      .o_req_ready   (aes_req_ready),
      .i_req         (aes_req),
      .o_rsp_valid   (aes_rsp_valid),
      .i_rsp_ready   (aes_rsp_ready),
      .o_rsp         (aes_rsp),
      .o_key_rd_valid(aes_key_rd_valid),
      .i_key_rd_ready(aes_key_rd_ready),
      .o_key_rd_sel  (aes_key_rd_sel),
      .i_key         (aes_key),
      .i_round_key   (aes_round_key),
      .o_lane_clk_en (lane_clk_en)
  );

  ume_ghash u_ghash (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (1'b0),
      .i_req_valid    (gh_req_valid),
      .o_req_ready    (gh_req_ready),
      .i_req          (gh_req),
      .o_rsp_valid    (gh_rsp_valid),
      .i_rsp_ready    (gh_rsp_ready),
      .o_rsp          (gh_rsp),
      .i_pow_valid    (pow_valid),
      .o_pow_ready    (pow_ready),
      .i_pow_operand  (pow_operand),
      .o_pow_rsp_valid(pow_rsp_valid),
      .i_pow_rsp_ready(pow_rsp_ready),
      .o_pow_result   (pow_result),
      .o_key_rd_valid (gh_key_rd_valid),
      .i_key_rd_ready (gh_key_rd_ready),
      .o_key_rd_sel   (gh_key_rd_sel),
      .i_powers       (gh_powers),
      .o_clk_en       (gh_clk_en)
  );

  // Which vector key each slot and the tree hold now
  int slot_key[NUM_KEYS];
  int tree_key = NO_KEY;
  int slot_users[NUM_KEYS];
  int tree_users = 0;
  logic traffic = 1'b0;
  logic tree_traffic = 1'b0;
  int flows = 0;
  int line_flows = 0;
  int tree_flows = 0;
  int key_reads = 0;
  int power_reads = 0;

  always_comb begin
    for (int s = 0; s < NUM_KEYS; s++) slot_busy[s] = (slot_users[s] != 0);
  end

  // Collect results by client and job
  block_t aes_got[CLIENTS][int];
  block_t gh_got [CLIENTS][int];

  always @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (aes_rsp_valid[c][l] && aes_rsp_ready[c][l]) begin
          aes_got[c][int'(aes_rsp[l].job)*8+int'(aes_rsp[l].counter)] = aes_rsp[l].result;
        end
      end
      if (gh_rsp_valid[c] && gh_rsp_ready[c]) gh_got[c][int'(gh_rsp.job)] = gh_rsp.hash;
    end
  end

  // Throttle results at random
  always @(negedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      for (int l = 0; l < LANES; l++) tb_aes_ready[c][l] <= ($urandom_range(0, 9) < 7);
      gh_rsp_ready[c] <= ($urandom_range(0, 9) < 7);
    end
  end

  task automatic send_aes(int c, aes_req_t job);
    @(negedge clk);
    tb_aes_req[c]   = job;
    tb_aes_valid[c] = 1'b1;
    do @(posedge clk); while (!aes_req_ready[c]);
    @(negedge clk);
    tb_aes_valid[c] = 1'b0;
  endtask

  task automatic send_ghash(int c, gh_req_t pass);
    @(negedge clk);
    gh_req[c] = pass;
    gh_req_valid[c] = 1'b1;
    do @(posedge clk); while (!gh_req_ready[c]);
    @(negedge clk);
    gh_req_valid[c] = 1'b0;
  endtask

  task automatic wait_aes(int c, int id);
    while (!aes_got[c].exists(id)) @(posedge clk);
  endtask

  task automatic wait_ghash(int c, int id);
    while (!gh_got[c].exists(id)) @(posedge clk);
  endtask

  // Run a data line, four pads and the mask, then the tag over the ciphertext
  task automatic line_flow(int c, int job_id, int index, int slot);
    aes_req_t job;
    gh_req_t pass;
    block_t pads[4];
    block_t mask;
    logic [511:0] cipher;
    job = '0;
    job.job = JOB_W'(job_id);
    job.key.slot = KEY_ID_W'(slot);
    job.mask = '1;
    job.data = {lines[index].iv, 32'd0};
    send_aes(c, job);
    for (int n = 1; n <= BLOCKS_PER_LINE + 1; n++) wait_aes(c, job_id * 8 + n);
    mask = aes_got[c][job_id*8+1];
    for (int j = 0; j < 4; j++) pads[j] = aes_got[c][job_id*8+j+2];
    for (int n = 1; n <= BLOCKS_PER_LINE + 1; n++) aes_got[c].delete(job_id * 8 + n);
    if (mask !== lines[index].mask) begin
      errors++;
      $error("client %0d line %0d slot %0d: tag mask %h, expected %h", c, index, slot, mask,
             lines[index].mask);
    end
    cipher = lines[index].plain ^ blocks_to_line({pads[3], pads[2], pads[1], pads[0]});
    if (cipher !== lines[index].cipher) begin
      errors++;
      $error("client %0d line %0d slot %0d: ciphertext differs from AESGCM", c, index, slot);
    end

    pass = '0;
    pass.job = JOB_W'(job_id);
    pass.key.slot = KEY_ID_W'(slot);
    pass.mode = GH_MODE_LINE;
    pass.data = cipher;
    send_ghash(c, pass);
    wait_ghash(c, job_id);
    if ((gh_got[c][job_id] ^ mask) >> 64 !== 128'(lines[index].tag)) begin
      errors++;
      $error("client %0d line %0d slot %0d: tag %h, expected %h", c, index, slot,
             64'((gh_got[c][job_id] ^ mask) >> 64), lines[index].tag);
    end
    gh_got[c].delete(job_id);
    line_flows++;
  endtask

  // Hash a child under the tree key, bind its address and encrypt the result
  task automatic tree_flow(int c, int job_id, int index);
    aes_req_t job;
    gh_req_t  pass;
    block_t   x;
    pass = '0;
    pass.job = JOB_W'(job_id);
    pass.key.tree = 1'b1;
    pass.mode = GH_MODE_NODE;
    pass.data = nodes[index].child;
    send_ghash(c, pass);
    wait_ghash(c, job_id);
    x = gh_got[c][job_id];
    gh_got[c].delete(job_id);
    if (x !== nodes[index].ghash) begin
      errors++;
      $error("client %0d node %0d: hash %h, expected %h", c, index, x, nodes[index].ghash);
    end

    job = '0;
    job.job = JOB_W'(job_id);
    job.key.tree = 1'b1;
    job.raw = 1'b1;
    job.data = x ^ {nodes[index].addr[39:6], 94'd0};
    send_aes(c, job);
    wait_aes(c, job_id * 8);
    if (aes_got[c][job_id*8][127:64] !== nodes[index].mac) begin
      errors++;
      $error("client %0d node %0d: tree MAC %h, expected %h", c, index,
             aes_got[c][job_id*8][127:64], nodes[index].mac);
    end
    aes_got[c].delete(job_id * 8);
    tree_flows++;
  endtask

  // Pick a vector whose key is loaded in a slot that is usable now
  function automatic int pick_line(output int slot);
    for (int tries = 0; tries < 64; tries++) begin
      automatic int index = $urandom_range(0, lines.size() - 1);
      slot = keys[lines[index].key].slot;
      if (slot_valid[slot] && !slot_hold[slot] && slot_key[slot] == lines[index].key) return index;
    end
    return -1;
  endfunction

  function automatic int pick_node();
    for (int tries = 0; tries < 64; tries++) begin
      automatic int index = $urandom_range(0, nodes.size() - 1);
      if (nodes[index].key == tree_key) return index;
    end
    return -1;
  endfunction

  // Each client runs one flow at a time, all clients at once
  int done_flows[CLIENTS];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    initial begin
      int job_id;
      job_id = 0;
      forever begin
        @(negedge clk);
        if (c == TREE_CLIENT && tree_traffic && tree_key_valid && tree_valid) begin
          automatic int index = pick_node();
          if (index >= 0) begin
            tree_users++;
            tree_flow(c, job_id, index);
            tree_users--;
            job_id = (job_id + 1) % 32;
            done_flows[c]++;
          end
        end else if (c != TREE_CLIENT && traffic) begin
          automatic int slot;
          automatic int index = pick_line(slot);
          if (index >= 0) begin
            slot_users[slot]++;
            line_flow(c, job_id, index, slot);
            slot_users[slot]--;
            job_id = (job_id + 1) % 32;
            done_flows[c]++;
          end
        end
      end
    end
  end

  // Load one key and wait for the table to finish
  task automatic load_key(int index, bit tree, output bit refused);
    @(negedge clk);
    key_valid = 1'b1;
    key_id = KEY_ID_W'(keys[index].slot);
    key_tree = tree;
    key_value = keys[index].key;
    do @(posedge clk); while (!key_ready);
    @(negedge clk);
    key_valid = 1'b0;
    refused   = key_refused;
    while (load_busy) @(posedge clk);
    @(negedge clk);
    if (!refused) begin
      if (tree) tree_key = index;
      else slot_key[keys[index].slot] = index;
    end
    $display("tb_key_table: key %0d %s %s at cycle %0d", index, tree ? "tree" : "slot",
             refused ? "refused" : "loaded", cycle);
  endtask

  // Offer a load and return once it is taken
  task automatic start_load(int index, bit tree);
    @(negedge clk);
    key_valid = 1'b1;
    key_id = KEY_ID_W'(keys[index].slot);
    key_tree = tree;
    key_value = keys[index].key;
    do @(posedge clk); while (!key_ready);
    @(negedge clk);
    key_valid = 1'b0;
  endtask

  // Warm reset part way through a load, with a new load offered in the first cycle after it
  task automatic reset_during_load(int index, bit tree, int delay);
    bit refused;
    start_load(index, tree);
    repeat (delay) @(negedge clk);
    if (!load_busy) begin
      errors++;
      $error("tb_key_table: load finished before the reset");
    end
    rst_n = 1'b0;
    key_valid = 1'b1;
    key_id = KEY_ID_W'(keys[index].slot);
    key_tree = tree;
    key_value = keys[index].key;
    repeat (3) begin
      @(posedge clk);
      if (key_ready) begin
        errors++;
        $error("tb_key_table: key port ready in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    if (tree ? tree_key_valid : slot_valid[keys[index].slot]) begin
      errors++;
      $error("tb_key_table: key %0d valid after its load was cut short", index);
    end
    @(posedge clk);
    if (!key_ready) begin
      errors++;
      $error("tb_key_table: load not taken in the first cycle after reset");
    end
    @(negedge clk);
    key_valid = 1'b0;
    while (load_busy) @(posedge clk);
    if (tree ? !tree_key_valid : !slot_valid[keys[index].slot]) begin
      errors++;
      $error("tb_key_table: key %0d not valid after the load that followed the reset", index);
    end
    if (tree) tree_key = index;
    else slot_key[keys[index].slot] = index;
    $display("tb_key_table: key %0d reloaded after a warm reset %0d cycles into its load", index,
             delay);
  endtask

  // Keep reading the tree powers while a tree key load runs, the monitor checks what comes back
  task automatic probe_tree_powers();
    gh_req_t pass;
    int probes = 0;
    wait (load_busy);
    while (load_busy) begin
      pass = '0;
      pass.job = JOB_W'(probes % 32);
      pass.key.tree = 1'b1;
      pass.mode = GH_MODE_NODE;
      pass.data = nodes[probes%nodes.size()].child;
      send_ghash(TREE_CLIENT, pass);
      wait_ghash(TREE_CLIENT, probes % 32);
      gh_got[TREE_CLIENT].delete(probes % 32);
      probes++;
    end
    $display("tb_key_table: %0d tree power reads during the tree key load", probes);
  endtask

  task automatic check_idle();
    int idle = 0;
    while ((lane_clk_en != '0 || gh_clk_en) && idle <= IDLE_LIMIT) begin
      @(posedge clk);
      idle++;
    end
    if (lane_clk_en != '0 || gh_clk_en) begin
      errors++;
      $error("tb_key_table: clock enables still high after %0d idle cycles", idle);
    end else begin
      $display("tb_key_table: lane and GHASH clock enables low %0d cycles after the last result",
               idle);
    end
  endtask

  task automatic wait_flows(int count);
    int start = done_flows.sum();
    while (done_flows.sum() < start + count) @(posedge clk);
  endtask

  task automatic stop_traffic();
    traffic = 1'b0;
    tree_traffic = 1'b0;
    while (tree_users != 0 || slot_users.sum() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  initial begin
    bit refused;

    load();
    for (int s = 0; s < NUM_KEYS; s++) slot_key[s] = NO_KEY;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    cold_rst_n = 1'b1;
    $display("tb_key_table: reset released");

    // Load every data key and the first tree key
    for (int i = 0; i < FIRST_TREE; i++) load_key(i, 1'b0, refused);
    load_key(FIRST_TREE, 1'b1, refused);
    for (int i = 0; i < FIRST_TREE; i++) begin
      if (!slot_valid[keys[i].slot]) begin
        errors++;
        $error("tb_key_table: slot %0d not valid after its load", keys[i].slot);
      end
    end
    if (!tree_key_valid || $countones(slot_valid) != FIRST_TREE) begin
      errors++;
      $error("tb_key_table: %0d slots valid, tree key valid %b", $countones(slot_valid),
             tree_key_valid);
    end

    // Mixed traffic, then a reload of one slot in the middle of it
    tree_valid = 1'b1;
    traffic = 1'b1;
    tree_traffic = 1'b1;
    wait_flows(FLOWS_PER_CLIENT);
    while (slot_users[keys[RELOAD_KEY].slot] == 0) @(posedge clk);
    $display("tb_key_table: reloading slot %0d while %0d flows use it", keys[RELOAD_KEY].slot,
             slot_users[keys[RELOAD_KEY].slot]);
    load_key(RELOAD_KEY, 1'b0, refused);
    wait_flows(FLOWS_PER_CLIENT);

    // A tree key load while the tree is valid is refused and changes nothing
    load_key(SECOND_TREE, 1'b1, refused);
    if (!refused || tree_key != FIRST_TREE) begin
      errors++;
      $error("tb_key_table: tree key load was not refused");
    end
    wait_flows(FLOWS_PER_CLIENT);

    // Replace the tree key once no tree is valid
    tree_traffic = 1'b0;
    while (tree_users != 0) @(posedge clk);
    tree_valid = 1'b0;
    fork
      load_key(SECOND_TREE, 1'b1, refused);
      probe_tree_powers();
    join
    tree_valid   = 1'b1;
    tree_traffic = 1'b1;
    wait_flows(FLOWS_PER_CLIENT);
    stop_traffic();
    $display("tb_key_table: %0d line flows and %0d tree flows checked", line_flows, tree_flows);
    check_idle();

    // A warm reset drops the data keys and keeps the tree key and its powers
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < NUM_KEYS; s++) slot_key[s] = NO_KEY;
    if (slot_valid != '0 || !tree_key_valid) begin
      errors++;
      $error("tb_key_table: after a warm reset slots %h tree key valid %b", slot_valid,
             tree_key_valid);
    end
    $display("tb_key_table: warm reset done");
    load_key(0, 1'b0, refused);
    traffic = 1'b1;
    tree_traffic = 1'b1;
    wait_flows(CLIENTS * 4);
    stop_traffic();
    check_idle();

    // A cold reset drops the tree key too
    @(negedge clk);
    rst_n = 1'b0;
    cold_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cold_rst_n = 1'b1;
    if (slot_valid != '0 || tree_key_valid) begin
      errors++;
      $error("tb_key_table: after a cold reset slots %h tree key valid %b", slot_valid,
             tree_key_valid);
    end
    for (int s = 0; s < NUM_KEYS; s++) slot_key[s] = NO_KEY;
    tree_key   = NO_KEY;
    tree_valid = 1'b0;

    // Warm resets in the middle of a slot load and of a tree key load
    reset_during_load(1, 1'b0, 12);
    reset_during_load(FIRST_TREE, 1'b1, 8);
    tree_valid = 1'b1;
    traffic = 1'b1;
    tree_traffic = 1'b1;
    wait_flows(CLIENTS * 4);
    stop_traffic();
    check_idle();

    $display("tb_key_table: %0d key reads and %0d power reads checked", key_reads, power_reads);
    $display("tb_key_table: %0d line flows, %0d tree flows, %0d errors", line_flows, tree_flows,
             errors);
    if (errors == 0 && tree_flows > 0 && line_flows > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Check every key and power read against the key the slot or tree holds
  logic aes_read_r = 1'b0;
  logic gh_read_r = 1'b0;
  int   aes_expect;
  int   gh_expect;
  int   loading_key = NO_KEY;
  bit   loading_tree;

  // Note the key of each accepted load from its value, refused loads change nothing
  always @(posedge clk) begin
    if (rst_n && key_valid && key_ready && !(key_tree && tree_valid)) begin
      foreach (keys[k]) begin
        if (keys[k].key == key_value) loading_key <= k;
      end
      loading_tree <= key_tree;
    end
  end

  // The key setup job reads the new key of the slot it loads
  function automatic int key_in(key_sel_t sel);
    if (load_busy && loading_key != NO_KEY && sel.tree == loading_tree
        && (sel.tree || sel.slot == KEY_ID_W'(keys[loading_key].slot))) begin
      return loading_key;
    end
    return sel.tree ? tree_key : slot_key[sel.slot];
  endfunction

  // The tree powers change only when a tree load finishes, so a read during the load sees the old set
  logic gh_tree_read_r = 1'b0;

  function automatic int tree_powers_key();
    if (tree_key_valid && loading_tree && loading_key != NO_KEY) return loading_key;
    return tree_key;
  endfunction

  always @(posedge clk) begin
    if (gh_read_r && gh_tree_read_r) gh_expect = tree_powers_key();
    if (aes_read_r && aes_expect != NO_KEY) begin
      key_reads++;
      if (aes_key !== keys[aes_expect].key) begin
        errors++;
        $error("tb_key_table: key read gave %h, expected key %0d", aes_key, aes_expect);
      end
    end
    if (gh_read_r && gh_expect != NO_KEY) begin
      power_reads++;
      for (int p = 0; p < NUM_POWERS; p++) begin
        if (gh_powers[p] !== keys[gh_expect].power[p]) begin
          errors++;
          $error("tb_key_table: power read gave H^%0d %h, expected key %0d", p + 1, gh_powers[p],
                 gh_expect);
        end
      end
    end
    aes_read_r <= rst_n && aes_key_rd_valid && aes_key_rd_ready;
    gh_read_r <= rst_n && gh_key_rd_valid && gh_key_rd_ready;
    aes_expect <= key_in(aes_key_rd_sel);
    gh_expect <= gh_key_rd_sel.tree ? NO_KEY : slot_key[gh_key_rd_sel.slot];
    gh_tree_read_r <= gh_key_rd_sel.tree;
  end

  // Report refusals as they happen
  always @(posedge clk) begin
    if (rst_n && key_refused) $display("tb_key_table: refused load flagged at cycle %0d", cycle);
  end

  initial begin
    #2000000;
    $error("tb_key_table: timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
