// Tree top testbench

module tb_tree_top;
  import ume_pkg::*;

  localparam int unsigned SOURCES = 3;
  localparam int unsigned MARKS = 2;
  localparam int unsigned TOP_IDX_W = $clog2(L6_NODES);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cold_rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = !clk;

  level_t rd_level = 3'd6;
  logic [TOP_IDX_W-1:0] rd_index = '0;
  tree_node_t rd_node;
  logic wr_valid = 1'b0;
  level_t wr_level = '0;
  logic [TOP_IDX_W-1:0] wr_index = '0;
  logic [2:0] wr_entry = '0;
  mac_t wr_mac = '0;
  logic init_valid = 1'b0;
  level_t init_level = '0;
  logic [TOP_IDX_W-1:0] init_index = '0;
  tree_node_t init_node = '0;
  logic [MARKS-1:0] hwm_valid = '0;
  major_t [MARKS-1:0] hwm_value = '0;
  major_t hwm;
  logic tv_set = 1'b0;
  logic tv_clear = 1'b0;
  logic clean_set = 1'b0;
  logic clean_clear = 1'b0;
  logic tree_valid;
  logic clean;
  logic locked;
  logic [SOURCES-1:0] err_valid = '0;
  err_evt_t [SOURCES-1:0] err = '0;
  logic err_clear = 1'b0;
  logic log_valid;
  cause_e log_cause;
  level_t log_level;
  logic [ADDR_W-1:0] log_addr;

  ume_tree_top #(
      .ERR_SOURCES (SOURCES),
      .MARK_SOURCES(MARKS)
  ) u_top (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cold_rst_n      (cold_rst_n),
      .i_rd_level        (rd_level),
      .i_rd_index        (rd_index),
      .o_rd_node         (rd_node),
      .i_wr_valid        (wr_valid),
      .i_wr_level        (wr_level),
      .i_wr_index        (wr_index),
      .i_wr_entry        (wr_entry),
      .i_wr_mac          (wr_mac),
      .i_init_valid      (init_valid),
      .i_init_level      (init_level),
      .i_init_index      (init_index),
      .i_init_node       (init_node),
      .i_hwm_valid       (hwm_valid),
      .i_hwm_value       (hwm_value),
      .o_hwm             (hwm),
      .i_tree_valid_set  (tv_set),
      .i_tree_valid_clear(tv_clear),
      .i_clean_set       (clean_set),
      .i_clean_clear     (clean_clear),
      .o_tree_valid      (tree_valid),
      .o_clean           (clean),
      .o_locked          (locked),
      .i_err_valid       (err_valid),
      .i_err             (err),
      .i_err_clear       (err_clear),
      .o_err_valid       (log_valid),
      .o_err_cause       (log_cause),
      .o_err_level       (log_level),
      .o_err_addr        (log_addr)
  );

  // Reference copy of the on-chip levels
  tree_node_t ref_level6[L6_NODES];
  mac_t ref_root[ROOT_ENTRIES];

  function automatic logic [63:0] lanes(input mac_t mac);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = mac[63-8*b-:8];
    return value;
  endfunction

  task automatic check(input string what, input logic condition);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic init_write(input int level, input int index, input tree_node_t node);
    @(posedge clk);
    init_valid <= 1'b1;
    init_level <= level_t'(level);
    init_index <= TOP_IDX_W'(index);
    init_node  <= node;
    @(posedge clk);
    init_valid <= 1'b0;
    if (level == 6) ref_level6[index] = node;
    else for (int r = 0; r < ROOT_ENTRIES; r++) ref_root[r] = {<<8{node.entry[r]}};
  endtask

  task automatic entry_write(input int level, input int index, input int entry, input mac_t mac);
    @(posedge clk);
    wr_valid <= 1'b1;
    wr_level <= level_t'(level);
    wr_index <= TOP_IDX_W'(index);
    wr_entry <= 3'(entry);
    wr_mac   <= mac;
    @(posedge clk);
    wr_valid <= 1'b0;
    if (level == 6) ref_level6[index].entry[entry] = lanes(mac);
    else ref_root[entry] = mac;
  endtask

  task automatic check_levels(input string what);
    for (int i = 0; i < L6_NODES; i++) begin
      rd_level <= 3'd6;
      rd_index <= TOP_IDX_W'(i);
      @(posedge clk);
      check($sformatf("%s: level 6 node %0d", what, i), rd_node === ref_level6[i]);
    end
    rd_level <= 3'd0;
    @(posedge clk);
    for (int r = 0; r < ROOT_ENTRIES; r++) begin
      check($sformatf("%s: root %0d", what, r), rd_node.entry[r] === lanes(ref_root[r]));
    end
  endtask

  task automatic raise(input int source, input cause_e cause, input int level,
                       input logic [ADDR_W-1:0] addr);
    @(posedge clk);
    err_valid[source] <= 1'b1;
    err[source] <= '{cause: cause, level: level_t'(level), addr: addr};
    @(posedge clk);
    err_valid <= '0;
  endtask

  task automatic raise_two(input major_t first, input major_t second);
    @(posedge clk);
    hwm_valid <= '1;
    hwm_value[0] <= first;
    hwm_value[1] <= second;
    @(posedge clk);
    hwm_valid <= '0;
    @(posedge clk);
  endtask

  task automatic raise_one(input int source, input major_t value);
    @(posedge clk);
    hwm_valid[source] <= 1'b1;
    hwm_value[source] <= value;
    @(posedge clk);
    hwm_valid <= '0;
    @(posedge clk);
  endtask

  task automatic pulse_flags(input logic set_valid, input logic set_clean, input logic clear_log);
    @(posedge clk);
    tv_set <= set_valid;
    clean_set <= set_clean;
    err_clear <= clear_log;
    @(posedge clk);
    tv_set <= 1'b0;
    clean_set <= 1'b0;
    err_clear <= 1'b0;
  endtask

  initial begin
    tree_node_t node;

    repeat (3) @(posedge clk);
    check("cold reset leaves flags low",
          !tree_valid && !clean && !locked && !log_valid && hwm == '0);

    // Writes in the first cycle after reset
    $display("tb_tree_top: node writes after cold reset");
    cold_rst_n <= 1'b1;
    rst_n <= 1'b1;
    for (int i = 0; i < L6_NODES; i++) begin
      for (int e = 0; e < TREE_ARITY; e++) node.entry[e] = {$urandom, $urandom};
      init_write(6, i, node);
    end
    for (int r = 0; r < ROOT_ENTRIES; r++) node.entry[r] = {$urandom, $urandom};
    init_write(0, 0, node);
    check_levels("after initialization");

    $display("tb_tree_top: walker entry writes");
    for (int k = 0; k < 40; k++) begin
      int level;
      level = $urandom_range(1) == 0 ? 0 : 6;
      entry_write(level, $urandom_range(L6_NODES - 1), $urandom_range(7), {$urandom, $urandom});
    end
    check_levels("after entry writes");

    // An entry write lands on top of a node write of the same cycle
    $display("tb_tree_top: entry and node write in one cycle");
    @(posedge clk);
    node = '1;
    init_valid <= 1'b1;
    init_level <= 3'd6;
    init_index <= 3'd5;
    init_node <= node;
    wr_valid <= 1'b1;
    wr_level <= 3'd6;
    wr_index <= 3'd5;
    wr_entry <= 3'd2;
    wr_mac <= 64'h0123_4567_89ab_cdef;
    @(posedge clk);
    init_valid <= 1'b0;
    wr_valid   <= 1'b0;
    ref_level6[5] = node;
    ref_level6[5].entry[2] = lanes(64'h0123_4567_89ab_cdef);
    check_levels("after a same-cycle write");

    $display("tb_tree_top: high-water mark");
    @(posedge clk);
    hwm_valid[0] <= 1'b1;
    hwm_value[0] <= 55'd1000;
    @(posedge clk);
    hwm_value[0] <= 55'd10;
    @(posedge clk);
    hwm_valid <= '0;
    @(posedge clk);
    check("high-water mark keeps the maximum", hwm == 55'd1000);

    // Raise two marks in one cycle
    raise_two(55'd1200, 55'd1500);
    check("high-water mark takes the higher second mark", hwm == 55'd1500);
    raise_two(55'd1700, 55'd1600);
    check("high-water mark takes the higher first mark", hwm == 55'd1700);
    raise_two(55'd1800, 55'd1800);
    check("high-water mark takes two equal marks", hwm == 55'd1800);
    raise_two(55'd5, 55'd1799);
    check("high-water mark keeps the maximum over two marks", hwm == 55'd1800);

    // Every source alone: a lower major leaves the mark, a higher one raises it
    for (int m = 0; m < MARKS; m++) begin
      major_t held;
      held = hwm;
      raise_one(m, held - 55'd1);
      check($sformatf("source %0d below the mark leaves it", m), hwm == held);
      raise_one(m, 55'd0);
      check($sformatf("source %0d at zero leaves the mark", m), hwm == held);
      raise_one(m, held);
      check($sformatf("source %0d equal to the mark leaves it", m), hwm == held);
      raise_one(m, held + 55'd7);
      check($sformatf("source %0d above the mark raises it", m), hwm == held + 55'd7);
    end

    // A lower major beside a higher one, from either source
    raise_two(55'd1900, 55'd2);
    check("higher first mark beside a low second", hwm == 55'd1900);
    raise_two(55'd3, 55'd1950);
    check("higher second mark beside a low first", hwm == 55'd1950);
    raise_two(55'd1940, 55'd1945);
    check("two marks below the held one leave it", hwm == 55'd1950);

    $display("tb_tree_top: flags");
    pulse_flags(1'b1, 1'b1, 1'b0);
    @(posedge clk);
    check("tree-valid and clean set", tree_valid && clean);
    @(posedge clk);
    clean_set   <= 1'b1;
    clean_clear <= 1'b1;
    @(posedge clk);
    clean_set   <= 1'b0;
    clean_clear <= 1'b0;
    @(posedge clk);
    check("clean clear wins over set", !clean);

    $display("tb_tree_top: error log and lock");
    @(posedge clk);
    err_valid <= 3'b110;
    err[1] <= '{cause: CAUSE_TREE_MAC, level: 3'd3, addr: 40'h12_3456_7880};
    err[2] <= '{cause: CAUSE_DATA_TAG, level: 3'd0, addr: 40'h00_0000_1000};
    @(posedge clk);
    err_valid <= '0;
    @(posedge clk);
    check("first source logged",
          log_valid && log_cause == CAUSE_TREE_MAC && log_level == 3'd3 &&
          log_addr == 40'h12_3456_7880);
    check("tree mismatch locks", locked);
    raise(0, CAUSE_DN_FATAL, 1, 40'h99_0000_0040);
    @(posedge clk);
    check("log keeps the first error", log_cause == CAUSE_TREE_MAC);
    pulse_flags(1'b0, 1'b0, 1'b1);
    @(posedge clk);
    check("clear empties the log", !log_valid && locked);
    raise(2, CAUSE_NONE, 0, 40'h1);
    @(posedge clk);
    check("event without a locking cause is logged", log_valid && log_cause == CAUSE_NONE);

    // Error and clear in one cycle: the new error is kept
    @(posedge clk);
    err_clear <= 1'b1;
    err_valid[0] <= 1'b1;
    err[0] <= '{cause: CAUSE_REENC_TAG, level: 3'd0, addr: 40'h2000};
    @(posedge clk);
    err_clear <= 1'b0;
    err_valid <= '0;
    @(posedge clk);
    check("error in the clear cycle is logged", log_valid && log_cause == CAUSE_REENC_TAG);

    $display("tb_tree_top: warm reset keeps retained state");
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check("warm reset without clean drops tree-valid", !tree_valid);
    check("warm reset keeps lock, log and mark", locked && log_valid && hwm == 55'd1950);
    check_levels("after warm reset");
    pulse_flags(1'b1, 1'b1, 1'b0);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check("warm reset after clean keeps tree-valid", tree_valid && clean);

    $display("tb_tree_top: cold reset");
    @(posedge clk);
    cold_rst_n <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    cold_rst_n <= 1'b1;
    rst_n <= 1'b1;
    raise(1, CAUSE_DATA_TAG, 0, 40'h4000);
    @(posedge clk);
    check("log works in the first cycle after cold reset",
          log_valid && log_addr == 40'h4000 && locked);
    check("cold reset cleared flags and mark", !tree_valid && !clean && hwm == '0);

    $display("tb_tree_top: %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
