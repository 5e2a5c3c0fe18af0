// Q-channel controller testbench

module tb_qchannel;
  import ume_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  logic qreq_n = 1'b1;
  logic qaccept_n;
  logic qdeny;
  logic qreq_n_sync;
  logic init_busy = 1'b0;
  logic locked = 1'b0;
  logic drained = 1'b0;
  logic walker_busy = 1'b0;
  logic stop;
  logic busy;
  logic quiesced;
  logic clean_set;
  logic ctr_flush_valid, ctr_flush_ready, ctr_flush_done;
  logic ctr_drop_valid, ctr_drop_ready, ctr_drop_done;
  logic node_flush_valid, node_flush_ready, node_flush_done;
  logic node_drop;
  logic node_drop_done = 1'b0;
  logic node_drop_seen = 1'b0;
  logic mac_flush_valid, mac_flush_ready, mac_flush_done;
  logic mac_drop_valid, mac_drop_ready, mac_drop_done;

  ume_qchannel u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_qreq_n          (qreq_n),
      .o_qaccept_n       (qaccept_n),
      .o_qdeny           (qdeny),
      .o_qreq_n_sync     (qreq_n_sync),
      .i_init_busy       (init_busy),
      .i_locked          (locked),
      .i_drained         (drained),
      .i_walker_busy     (walker_busy),
      .o_stop            (stop),
      .o_busy            (busy),
      .o_quiesced        (quiesced),
      .o_clean_set       (clean_set),
      .o_ctr_flush_valid (ctr_flush_valid),
      .i_ctr_flush_ready (ctr_flush_ready),
      .i_ctr_flush_done  (ctr_flush_done),
      .o_ctr_drop_valid  (ctr_drop_valid),
      .i_ctr_drop_ready  (ctr_drop_ready),
      .i_ctr_drop_done   (ctr_drop_done),
      .o_node_flush_valid(node_flush_valid),
      .i_node_flush_ready(node_flush_ready),
      .i_node_flush_done (node_flush_done),
      .o_node_drop       (node_drop),
      .i_node_drop_done  (node_drop_done),
      .o_mac_flush_valid (mac_flush_valid),
      .i_mac_flush_ready (mac_flush_ready),
      .i_mac_flush_done  (mac_flush_done),
      .o_mac_drop_valid  (mac_drop_valid),
      .i_mac_drop_ready  (mac_drop_ready),
      .i_mac_drop_done   (mac_drop_done)
  );

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // Command responders: random ready, done a few cycles after the command
  string order[$];
  int unsigned clean_pulses = 0;
  int unsigned node_drops = 0;

  task automatic respond(input string name, ref logic valid, ref logic ready, ref logic done);
    forever begin
      @(negedge clk);
      done  = 1'b0;
      ready = ($urandom_range(0, 2) != 0);
      if (valid && ready) begin
        order.push_back(name);
        @(negedge clk);
        ready = 1'b0;
        repeat ($urandom_range(0, 12)) begin
          if (valid) fail($sformatf("%s command held after it was taken", name));
          @(negedge clk);
        end
        done = 1'b1;
      end
    end
  endtask

  // Both drops are taken together, so one responder gives both readies
  initial begin
    {ctr_drop_ready, mac_drop_ready, ctr_drop_done, mac_drop_done} = '0;
    forever begin
      @(negedge clk);
      {ctr_drop_done, mac_drop_done} = '0;
      ctr_drop_ready = ($urandom_range(0, 2) != 0);
      mac_drop_ready = ($urandom_range(0, 2) != 0);
      #0.1;
      if (ctr_drop_valid !== mac_drop_valid) fail("counter and MAC drops not sent together");
      if (ctr_drop_valid && ctr_drop_ready && mac_drop_ready) begin
        order.push_back("drop");
        @(negedge clk);
        {ctr_drop_ready, mac_drop_ready} = '0;
        repeat ($urandom_range(0, 6)) @(negedge clk);
        ctr_drop_done = 1'b1;
        repeat ($urandom_range(0, 6)) begin
          @(negedge clk);
          ctr_drop_done = 1'b0;
        end
        mac_drop_done = 1'b1;
      end
    end
  end

  initial begin
    {ctr_flush_ready, ctr_flush_done} = '0;
    respond("ctr", ctr_flush_valid, ctr_flush_ready, ctr_flush_done);
  end

  initial begin
    {node_flush_ready, node_flush_done} = '0;
    respond("node", node_flush_valid, node_flush_ready, node_flush_done);
  end

  initial begin
    {mac_flush_ready, mac_flush_done} = '0;
    respond("mac", mac_flush_valid, mac_flush_ready, mac_flush_done);
  end

  always @(posedge clk) begin
    if (rst_n && clean_set) clean_pulses++;
    if (rst_n && node_drop && !node_drop_seen) begin
      node_drops++;
      if (walker_busy) fail("node drop while the walker is busy");
    end
    node_drop_seen <= rst_n && node_drop;
  end

  // Finish each node drop a few cycles after it starts
  always @(negedge clk) begin
    node_drop_done = node_drop && ($urandom_range(0, 3) == 0);
  end

  // Walker stays busy for a while after each flush
  always @(negedge clk) begin
    if (node_flush_valid) walker_busy = 1'b1;
    else if ($urandom_range(0, 3) == 0) walker_busy = 1'b0;
  end

  task automatic wait_for(input string what, ref logic signal, input logic value,
                          input int unsigned limit = 400);
    int unsigned waited = 0;
    while (signal !== value && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (signal !== value) fail($sformatf("%s not seen within %0d cycles", what, limit));
  endtask

  task automatic check_order(input string label, input string expected[$]);
    if (order != expected) begin
      fail($sformatf("%s: commands %p, expected %p", label, order, expected));
    end
    order.delete();
  endtask

  // Request, wait for the grant, then leave the stopped state
  task automatic quiesce(input string label, input string expected[$], input bit expect_clean);
    int unsigned clean_before;
    clean_before = clean_pulses;
    order.delete();
    node_drops = 0;
    qreq_n = 1'b0;
    wait_for({label, ": stop"}, stop, 1'b1);
    if (qdeny) fail({label, ": denied"});
    wait_for({label, ": grant"}, qaccept_n, 1'b0, 2000);
    if (!quiesced || !stop || busy) fail({label, ": stopped state outputs"});
    check_order(label, expected);
    if (node_drops != 1) fail($sformatf("%s: %0d node drops", label, node_drops));
    repeat (10) @(negedge clk);
    if ((clean_pulses - clean_before) != (expect_clean ? 1 : 0)) begin
      fail($sformatf("%s: %0d CLEAN sets", label, clean_pulses - clean_before));
    end
    if (qaccept_n || qdeny) fail({label, ": grant not held"});
    qreq_n = 1'b1;
    wait_for({label, ": exit"}, qaccept_n, 1'b1);
    @(negedge clk);
    if (stop || quiesced || busy) fail({label, ": run state outputs"});
  endtask

  initial begin
    static string full[$] = '{"ctr", "node", "mac", "drop"};
    static string locked_only[$] = '{"drop"};
    static string lock_after_ctr[$] = '{"ctr", "drop"};

    $display("tb_qchannel: reset follows QREQn");
    qreq_n = 1'b0;
    repeat (4) @(negedge clk);
    if (qaccept_n !== 1'b0) fail("QACCEPTn does not follow a low QREQn in reset");
    if (qdeny !== 1'b0) fail("QDENY high in reset");
    rst_n = 1'b1;
    @(negedge clk);
    if (!quiesced || !stop || qaccept_n) fail("not in the stopped state after reset");
    qreq_n = 1'b1;
    wait_for("exit after reset", qaccept_n, 1'b1);
    @(negedge clk);
    if (stop || quiesced) fail("still stopped after QREQn rose");
    if (order.size() != 0) fail("commands sent by a reset into the stopped state");

    $display("tb_qchannel: deny while initialization runs");
    init_busy = 1'b1;
    qreq_n = 1'b0;
    wait_for("deny", qdeny, 1'b1);
    init_busy = 1'b0;
    repeat (20) @(negedge clk);
    if (!qdeny || !qaccept_n || stop) fail("deny not held while QREQn stays low");
    qreq_n = 1'b1;
    wait_for("deny release", qdeny, 1'b0);
    if (order.size() != 0) fail("commands sent for a denied request");

    $display("tb_qchannel: drain, then flush counters, nodes, MAC lines and drop");
    drained = 1'b0;
    fork
      quiesce("quiesce", full, 1'b1);
      begin
        repeat (30) @(negedge clk);
        if (order.size() != 0 || !busy) fail("flush started before the drain");
        drained = 1'b1;
      end
    join

    $display("tb_qchannel: back-to-back quiesces");
    for (int n = 0; n < 5; n++) quiesce("repeat", full, 1'b1);

    $display("tb_qchannel: locked engine drops without write-back");
    locked = 1'b1;
    quiesce("locked", locked_only, 1'b0);
    locked = 1'b0;

    $display("tb_qchannel: lock during the counter flush");
    fork
      quiesce("lock in flush", lock_after_ctr, 1'b0);
      begin
        wait_for("counter flush", ctr_flush_valid, 1'b1);
        locked = 1'b1;
      end
    join
    locked = 1'b0;

    $display("tb_qchannel: warm reset while stopped");
    qreq_n = 1'b0;
    wait_for("grant", qaccept_n, 1'b0, 2000);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (qaccept_n !== 1'b0) fail("grant dropped in reset with QREQn low");
    rst_n = 1'b1;
    @(negedge clk);
    if (!quiesced || qaccept_n) fail("not stopped after a reset with QREQn low");
    qreq_n = 1'b1;
    wait_for("exit", qaccept_n, 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
