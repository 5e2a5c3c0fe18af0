// AES pool testbench

module tb_aes_pool;
  import ume_pkg::*;
  import tb_crypto_vectors_pkg::*;

  localparam int unsigned LANES = AES_LANES;
  localparam int unsigned RANDOM_JOBS = 300;
  localparam int unsigned FLOOD_CYCLES = 640;
  localparam int unsigned SLOT_PERIOD = 8;
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned TREE_KEY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  logic [AES_CLIENTS-1:0] req_valid = '0;
  logic [AES_CLIENTS-1:0] req_ready;
  aes_req_t [AES_CLIENTS-1:0] req;
  logic [AES_CLIENTS-1:0][LANES-1:0] rsp_valid;
  logic [AES_CLIENTS-1:0][LANES-1:0] rsp_ready = '0;
  aes_rsp_t [LANES-1:0] rsp;
  logic key_rd_valid;
  logic key_rd_ready = 1'b1;
  key_sel_t key_rd_sel;
  key_t key;
  key_t round_key;
  logic [LANES-1:0] lane_clk_en;

  ume_aes_pool u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (1'b0),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req         (req),
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (rsp_ready),
      .o_rsp         (rsp),
      .o_key_rd_valid(key_rd_valid),
      .i_key_rd_ready(key_rd_ready),
      .o_key_rd_sel  (key_rd_sel),
      .i_key         (key),
      .i_round_key   (round_key),
      .o_lane_clk_en (lane_clk_en)
  );

  // Model the key table, data one cycle after the read and held until the next
  key_t slot_key[NUM_KEYS];
  key_t slot_round_key[NUM_KEYS];
  key_t tree_key;
  key_t tree_round_key;

  always @(posedge clk) begin
    if (key_rd_valid && key_rd_ready) begin
      key <= key_rd_sel.tree ? tree_key : slot_key[key_rd_sel.slot];
      round_key <= key_rd_sel.tree ? tree_round_key : slot_round_key[key_rd_sel.slot];
    end
  end

  // Expect results by client, job and counter
  block_t expected[AES_CLIENTS][int];
  int blocks_open[AES_CLIENTS][2 ** JOB_W];
  int next_job[AES_CLIENTS];
  int accepted[AES_CLIENTS];
  int lane_results[LANES];
  int results = 0;
  int all_lane_cycles = 0;
  int low_slot_grants = 0;
  int expected_total = 0;
  logic [AES_CLIENTS-1:0] taken = '0;
  logic throttle = 1'b1;
  logic flood = 1'b0;
  logic lines_only = 1'b0;
  logic halt = 1'b0;

  function automatic int slot_of(int index);
    return keys[index].slot;
  endfunction

  // Build a job from the vectors and record what it must return
  function automatic aes_req_t make_job(int client);
    aes_req_t job;
    int job_id = next_job[client];
    int count = 0;
    job = '0;
    job.job = JOB_W'(job_id);
    if (!lines_only && $urandom_range(0, 1) == 0) begin
      automatic int index;
      do index = $urandom_range(0, blocks.size() - 1); while (blocks[index].key > TREE_KEY);
      job.raw = 1'b1;
      job.key.tree = keys[blocks[index].key].tree;
      job.key.slot = KEY_ID_W'(slot_of(blocks[index].key));
      job.data = blocks[index].plain;
      expected[client][job_id*8] = blocks[index].cipher;
      count = 1;
    end else begin
      automatic int index = $urandom_range(0, lines.size() - 1);
      while (lines[index].key > TREE_KEY) index = $urandom_range(0, lines.size() - 1);
      job.key.slot = KEY_ID_W'(slot_of(lines[index].key));
      job.mask = (BLOCKS_PER_LINE + 1)'($urandom_range(1, 31));
      if (lines_only || $urandom_range(0, 2) == 0) job.mask = '1;
      job.data = {lines[index].iv, 32'd0};
      for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
        if (job.mask[n]) begin
          expected[client][job_id*8+n+1] = (n == 0) ? lines[index].mask : lines[index].pad[n-1];
          count++;
        end
      end
    end
    blocks_open[client][job_id] = count;
    expected_total += count;
    next_job[client] = (job_id + 1) % (2 ** JOB_W);
    return job;
  endfunction

  // Count cycles in which every lane takes a block, and lower clients served past the tracker
  always @(posedge clk) begin
    if (rst_n) begin
      if (&u_dut.lane_in_valid) all_lane_cycles++;
      if (req_valid[AES_CL_TRACKER] && (req_ready & ~AES_CLIENTS'(1)) != '0) low_slot_grants++;
    end
  end

  // Remember which requests the last edge took
  always @(posedge clk) taken <= req_valid & req_ready;

  // Time every job from its handshake to its first result
  longint cycle = 0;
  longint job_cycle[AES_CLIENTS][2 ** JOB_W];
  longint shortest = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < AES_CLIENTS; c++) begin
      if (rst_n && req_valid[c] && req_ready[c]) job_cycle[c][req[c].job] = cycle;
    end
  end

  // Drive each client
  for (genvar c = 0; c < AES_CLIENTS; c++) begin : g_client
    initial begin
      wait (rst_n);
      forever begin
        @(negedge clk);
        if (taken[c]) accepted[c]++;
        if (halt) begin
          req_valid[c] = 1'b0;
        end else if (!req_valid[c] || taken[c]) begin
          bit wants;
          wants = flood && (c == 0 || !lines_only);
          wants = wants || (accepted[c] < RANDOM_JOBS / AES_CLIENTS && $urandom_range(0, 3) == 0);
          req_valid[c] = 1'b0;
          if (wants && blocks_open[c][next_job[c]] == 0) begin
            req[c] = make_job(c);
            req_valid[c] = 1'b1;
          end
        end
      end
    end
  end

  // Throttle results and key reads at random
  always @(negedge clk) begin
    for (int c = 0; c < AES_CLIENTS; c++) begin
      for (int l = 0; l < LANES; l++) begin
        rsp_ready[c][l] <= !throttle || ($urandom_range(0, 9) < 6);
      end
    end
    key_rd_ready <= !throttle || ($urandom_range(0, 9) < 8);
  end

  // Check every result against the vectors
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < AES_CLIENTS; c++) begin
        for (int l = 0; l < LANES; l++) begin
          if (rsp_valid[c][l] && rsp_ready[c][l]) begin
            automatic int id = int'(rsp[l].job) * 8 + int'(rsp[l].counter);
            automatic longint latency = cycle - job_cycle[c][rsp[l].job];
            if (shortest < 0 || latency < shortest) shortest = latency;
            if (!expected[c].exists(id)) begin
              errors++;
              $error("client %0d lane %0d: unexpected result job %0d counter %0d", c, l,
                     rsp[l].job, rsp[l].counter);
            end else begin
              if (rsp[l].result !== expected[c][id]) begin
                errors++;
                $error("client %0d job %0d counter %0d: expected %h seen %h", c, rsp[l].job,
                       rsp[l].counter, expected[c][id], rsp[l].result);
              end
              expected[c].delete(id);
              blocks_open[c][rsp[l].job]--;
            end
            lane_results[l]++;
            results++;
            if (results % 200 == 0) $display("tb_aes_pool: %0d results checked", results);
          end
        end
      end
    end
  end

  function automatic int open_total();
    int total = 0;
    for (int c = 0; c < AES_CLIENTS; c++) total += expected[c].size();
    return total;
  endfunction

  task automatic wait_drained();
    int guard = 0;
    while ((req_valid != '0 || open_total() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 20000) begin
      errors++;
      $error("tb_aes_pool: %0d results never arrived", open_total());
    end
  endtask

  // Reset with jobs in flight, and offer a job in the first cycle after it
  task automatic reset_in_traffic();
    int dropped;
    throttle = 1'b0;
    flood = 1'b1;
    while (open_total() < 20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    halt = 1'b1;
    dropped = open_total();
    for (int c = 0; c < AES_CLIENTS; c++) begin
      expected[c].delete();
      for (int j = 0; j < 2 ** JOB_W; j++) blocks_open[c][j] = 0;
    end
    expected_total -= dropped;
    repeat (2) @(negedge clk);
    halt = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (req_ready == '0) begin
      errors++;
      $error("tb_aes_pool: no job taken in the first cycle after reset");
    end
    flood = 1'b0;
    $display("tb_aes_pool: reset dropped %0d results in flight, first job taken %b", dropped,
             req_ready);
  endtask

  // Nothing is taken or read while in reset
  always @(posedge clk) begin
    if (!rst_n && (req_ready != '0 || key_rd_valid)) begin
      errors++;
      $error("tb_aes_pool: port active in reset");
    end
  end

  task automatic check_idle();
    int idle = 0;
    while (lane_clk_en != '0 && idle <= IDLE_LIMIT) begin
      @(posedge clk);
      idle++;
    end
    if (lane_clk_en != '0) begin
      errors++;
      $error("tb_aes_pool: lane clock enables %b still high after %0d idle cycles", lane_clk_en,
             idle);
    end else begin
      $display("tb_aes_pool: lane clock enables low %0d cycles after the last result", idle);
    end
    repeat (20) begin
      @(posedge clk);
      if (lane_clk_en != '0) begin
        errors++;
        $error("tb_aes_pool: lane clock enable high while idle");
      end
    end
  endtask

  initial begin
    int accepted_before[AES_CLIENTS];
    int grants;

    load();
    tree_key = keys[TREE_KEY].key;
    tree_round_key = keys[TREE_KEY].round_key;
    for (int i = 0; i < TREE_KEY; i++) begin
      slot_key[keys[i].slot] = keys[i].key;
      slot_round_key[keys[i].slot] = keys[i].round_key;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_aes_pool: reset released");

    // Random jobs from every client under backpressure
    wait_drained();
    while (accepted.sum() < (RANDOM_JOBS / AES_CLIENTS) * AES_CLIENTS) @(posedge clk);
    wait_drained();
    $display("tb_aes_pool: random phase done, %0d results, per lane %0d %0d %0d", results,
             lane_results[0], lane_results[1], lane_results[2]);
    check_idle();

    // Every client asks at once with no backpressure
    accepted_before = accepted;
    throttle = 1'b0;
    flood = 1'b1;
    repeat (FLOOD_CYCLES) @(posedge clk);
    flood  = 1'b0;
    grants = accepted.sum() - accepted_before.sum();
    for (int c = 1; c < AES_CLIENTS; c++) begin
      automatic int share = accepted[c] - accepted_before[c];
      $display("tb_aes_pool: flood gave client %0d %0d of %0d grants", c, share, grants);
      if (share < grants / (SLOT_PERIOD * (AES_CLIENTS - 1)) - 1) begin
        errors++;
        $error("tb_aes_pool: client %0d starved", c);
      end
    end
    wait_drained();
    check_idle();

    // Full lines from the tracker alone must reach one line every two cycles
    accepted_before = accepted;
    lines_only = 1'b1;
    flood = 1'b1;
    repeat (FLOOD_CYCLES) @(posedge clk);
    flood  = 1'b0;
    grants = accepted[0] - accepted_before[0];
    $display("tb_aes_pool: tracker alone got %0d lines in %0d cycles", grants, FLOOD_CYCLES);
    if (grants < FLOOD_CYCLES / 2) begin
      errors++;
      $error("tb_aes_pool: below one line every two cycles");
    end
    wait_drained();
    lines_only = 1'b0;

    reset_in_traffic();
    wait_drained();
    check_idle();

    $display(
        "tb_aes_pool: %0d cycles with every lane taking a block, %0d slot grants past the tracker",
        all_lane_cycles, low_slot_grants);
    if (all_lane_cycles == 0 || low_slot_grants == 0) begin
      errors++;
      $error("tb_aes_pool: all-lane issue or the lower-class slot never seen");
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_results[l] == 0) begin
        errors++;
        $error("tb_aes_pool: lane %0d never used", l);
      end
    end
    $display("tb_aes_pool: shortest latency %0d cycles from a job's handshake to a result",
             shortest);
    $display("tb_aes_pool: %0d of %0d results checked, %0d errors", results, expected_total,
             errors);
    if (errors == 0 && results == expected_total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #400000;
    $error("tb_aes_pool: timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
