// GHASH unit testbench

module tb_ghash;
  import ume_pkg::*;
  import tb_crypto_vectors_pkg::*;

  localparam int unsigned PORTS = GH_CLIENTS + 1;
  localparam int unsigned POW_PORT = GH_CLIENTS;
  localparam int unsigned RANDOM_PASSES = 400;
  localparam int unsigned FLOOD_CYCLES = 400;
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned TREE_KEY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  logic [GH_CLIENTS-1:0] req_valid = '0;
  logic [GH_CLIENTS-1:0] req_ready;
  gh_req_t [GH_CLIENTS-1:0] req;
  logic [GH_CLIENTS-1:0] rsp_valid;
  logic [GH_CLIENTS-1:0] rsp_ready = '0;
  gh_rsp_t rsp;
  logic pow_valid = 1'b0;
  logic pow_ready;
  block_t [3:0] pow_operand;
  logic pow_rsp_valid;
  logic pow_rsp_ready = 1'b0;
  block_t [1:0] pow_result;
  logic key_rd_valid;
  logic key_rd_ready = 1'b1;
  key_sel_t key_rd_sel;
  block_t [NUM_POWERS-1:0] powers;
  logic clk_en;

  ume_ghash u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (1'b0),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req          (req),
      .o_rsp_valid    (rsp_valid),
      .i_rsp_ready    (rsp_ready),
      .o_rsp          (rsp),
      .i_pow_valid    (pow_valid),
      .o_pow_ready    (pow_ready),
      .i_pow_operand  (pow_operand),
      .o_pow_rsp_valid(pow_rsp_valid),
      .i_pow_rsp_ready(pow_rsp_ready),
      .o_pow_result   (pow_result),
      .o_key_rd_valid (key_rd_valid),
      .i_key_rd_ready (key_rd_ready),
      .o_key_rd_sel   (key_rd_sel),
      .i_powers       (powers),
      .o_clk_en       (clk_en)
  );

  // Model the key table, powers one cycle after the read and held until the next
  int slot_index[NUM_KEYS];

  always @(posedge clk) begin
    if (key_rd_valid && key_rd_ready) begin
      automatic int index = key_rd_sel.tree ? TREE_KEY : slot_index[key_rd_sel.slot];
      for (int p = 0; p < NUM_POWERS; p++) powers[p] <= keys[index].power[p];
    end
  end

  // Scoreboard by port and job, power passes in order
  block_t expected[GH_CLIENTS][int];
  block_t pow_expected[$];
  int next_job[PORTS];
  int accepted[PORTS];
  int results = 0;
  int expected_total = 0;
  logic [PORTS-1:0] taken = '0;
  logic throttle = 1'b1;
  logic flood = 1'b0;
  logic halt = 1'b0;

  function automatic gh_req_t make_pass(int client);
    gh_req_t pass;
    int job_id = next_job[client];
    pass = '0;
    pass.job = JOB_W'(job_id);
    if ($urandom_range(0, 1) == 0) begin
      automatic int index = $urandom_range(0, lines.size() - 1);
      while (lines[index].key > TREE_KEY) index = $urandom_range(0, lines.size() - 1);
      pass.key.slot = KEY_ID_W'(keys[lines[index].key].slot);
      pass.mode = GH_MODE_LINE;
      pass.data = lines[index].cipher;
      expected[client][job_id] = lines[index].ghash;
    end else begin
      automatic int index = $urandom_range(0, nodes.size() - 1);
      while (nodes[index].key != TREE_KEY) index = $urandom_range(0, nodes.size() - 1);
      pass.key.tree = 1'b1;
      pass.key.slot = KEY_ID_W'($urandom);
      pass.mode = GH_MODE_NODE;
      pass.data = nodes[index].child;
      expected[client][job_id] = nodes[index].ghash;
    end
    expected_total++;
    next_job[client] = (job_id + 1) % (2 ** JOB_W);
    return pass;
  endfunction

  // Pick two products H^(i+1) * H^(j+1) that stay within H^5
  task automatic make_power_pass();
    int index = $urandom_range(0, keys.size() - 1);
    for (int r = 0; r < 2; r++) begin
      automatic int i = $urandom_range(0, 3);
      automatic int j = $urandom_range(0, 3 - i);
      pow_operand[2*r]   = keys[index].power[i];
      pow_operand[2*r+1] = keys[index].power[j];
      pow_expected.push_back(keys[index].power[i+j+1]);
    end
    expected_total += 2;
  endtask

  always @(posedge clk) taken <= {pow_valid & pow_ready, req_valid & req_ready};

  // Drive the clients and the power port
  for (genvar c = 0; c < GH_CLIENTS; c++) begin : g_client
    initial begin
      wait (rst_n);
      forever begin
        @(negedge clk);
        if (taken[c]) accepted[c]++;
        if (halt) begin
          req_valid[c] = 1'b0;
        end else if (!req_valid[c] || taken[c]) begin
          bit wants;
          wants = flood || (accepted[c] < RANDOM_PASSES / PORTS && $urandom_range(0, 3) == 0);
          req_valid[c] = 1'b0;
          if (wants && !expected[c].exists(next_job[c])) begin
            req[c] = make_pass(c);
            req_valid[c] = 1'b1;
          end
        end
      end
    end
  end

  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (taken[POW_PORT]) accepted[POW_PORT]++;
      if (halt) begin
        pow_valid = 1'b0;
      end else if (!pow_valid || taken[POW_PORT]) begin
        bit wants;
        wants = flood || accepted[POW_PORT] < RANDOM_PASSES / PORTS;
        pow_valid = 1'b0;
        if (wants && $urandom_range(0, 3) == 0) begin
          make_power_pass();
          pow_valid = 1'b1;
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < GH_CLIENTS; c++) rsp_ready[c] <= !throttle || ($urandom_range(0, 9) < 6);
    pow_rsp_ready <= !throttle || ($urandom_range(0, 9) < 6);
    key_rd_ready  <= !throttle || ($urandom_range(0, 9) < 8);
  end

  // Check results
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < GH_CLIENTS; c++) begin
        if (rsp_valid[c] && rsp_ready[c]) begin
          if (!expected[c].exists(int'(rsp.job))) begin
            errors++;
            $error("client %0d: unexpected job %0d", c, rsp.job);
          end else begin
            if (rsp.hash !== expected[c][int'(rsp.job)]) begin
              errors++;
              $error("client %0d job %0d: expected %h seen %h", c, rsp.job,
                     expected[c][int'(rsp.job)], rsp.hash);
            end
            expected[c].delete(int'(rsp.job));
          end
          results++;
          if (results % 100 == 0) $display("tb_ghash: %0d results checked", results);
        end
      end
      if (pow_rsp_valid && pow_rsp_ready) begin
        for (int r = 0; r < 2; r++) begin
          automatic block_t want = pow_expected.pop_front();
          if (pow_result[r] !== want) begin
            errors++;
            $error("power pass product %0d: expected %h seen %h", r, want, pow_result[r]);
          end
          results++;
        end
      end
    end
  end

  function automatic int open_total();
    int total = pow_expected.size();
    for (int c = 0; c < GH_CLIENTS; c++) total += expected[c].size();
    return total;
  endfunction

  task automatic wait_drained();
    int guard = 0;
    while ((req_valid != '0 || pow_valid || open_total() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard == 20000) begin
      errors++;
      $error("tb_ghash: %0d results never arrived", open_total());
    end
  endtask

  // Reset with passes in flight, and offer a pass in the first cycle after it
  task automatic reset_in_traffic();
    int dropped;
    throttle = 1'b0;
    flood = 1'b1;
    while (open_total() < 3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    halt = 1'b1;
    dropped = open_total();
    for (int c = 0; c < GH_CLIENTS; c++) expected[c].delete();
    pow_expected.delete();
    expected_total -= dropped;
    repeat (2) @(negedge clk);
    halt = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (req_ready == '0 && !pow_ready) begin
      errors++;
      $error("tb_ghash: no pass taken in the first cycle after reset");
    end
    flood = 1'b0;
    $display("tb_ghash: reset dropped %0d results in flight", dropped);
  endtask

  // Nothing is taken or read while in reset
  always @(posedge clk) begin
    if (!rst_n && (req_ready != '0 || pow_ready || key_rd_valid)) begin
      errors++;
      $error("tb_ghash: port active in reset");
    end
  end

  task automatic check_idle();
    int idle = 0;
    while (clk_en && idle <= IDLE_LIMIT) begin
      @(posedge clk);
      idle++;
    end
    if (clk_en) begin
      errors++;
      $error("tb_ghash: clock enable still high after %0d idle cycles", idle);
    end else begin
      $display("tb_ghash: clock enable low %0d cycles after the last result", idle);
    end
    repeat (20) begin
      @(posedge clk);
      if (clk_en) begin
        errors++;
        $error("tb_ghash: clock enable high while idle");
      end
    end
  endtask

  initial begin
    int passes;

    load();
    for (int i = 0; i < TREE_KEY; i++) slot_index[keys[i].slot] = i;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_ghash: reset released");

    // Random line, node and power passes under backpressure
    while (accepted.sum() < (RANDOM_PASSES / PORTS) * PORTS) @(posedge clk);
    wait_drained();
    $display("tb_ghash: random phase done, %0d results", results);
    check_idle();

    // Every port asks at once, one pass per cycle
    passes = accepted.sum();
    throttle = 1'b0;
    flood = 1'b1;
    repeat (FLOOD_CYCLES) @(posedge clk);
    flood  = 1'b0;
    passes = accepted.sum() - passes;
    $display("tb_ghash: %0d passes in %0d cycles", passes, FLOOD_CYCLES);
    if (passes < FLOOD_CYCLES * 9 / 10) begin
      errors++;
      $error("tb_ghash: below one pass per cycle");
    end
    wait_drained();
    check_idle();

    reset_in_traffic();
    wait_drained();
    check_idle();

    $display("tb_ghash: %0d of %0d results checked, %0d errors", results, expected_total, errors);
    if (errors == 0 && results == expected_total) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #400000;
    $error("tb_ghash: timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
