// Tracker error report testbench

module tb_tracker_errors;
  import ume_pkg::*;

  localparam int unsigned CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tag_fail = 1'b0;
  line_addr_t tag_fail_addr = '0;
  logic dn_fatal = 1'b0;
  line_addr_t dn_fatal_addr = '0;
  logic mac_fatal = 1'b0;
  line_addr_t mac_fatal_addr = '0;
  logic err_valid;
  err_evt_t err;

  int errors = 0;
  int reports = 0;
  int merged = 0;
  int failures = 0;

  always #1.3 clk = !clk;

  ume_tracker_errors u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tag_fail      (tag_fail),
      .i_tag_fail_addr (tag_fail_addr),
      .i_dn_fatal      (dn_fatal),
      .i_dn_fatal_addr (dn_fatal_addr),
      .i_mac_fatal     (mac_fatal),
      .i_mac_fatal_addr(mac_fatal_addr),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  // Expected reports, one slot per cycle
  typedef struct {
    logic valid;
    cause_e cause;
    line_addr_t addr;
    int count;
  } expect_t;

  expect_t due[$];
  logic dn_seen_r = 1'b0;
  line_addr_t dn_seen_addr_r;
  logic mac_seen_r = 1'b0;
  line_addr_t mac_seen_addr_r;

  // Compare this cycle's report, then build the one due next cycle
  always @(posedge clk) begin
    expect_t want;
    expect_t next;
    if (rst_n && due.size() > 0) begin
      want = due.pop_front();
      if (err_valid !== want.valid) begin
        errors++;
        $error("cycle %0t: report valid %b, expected %b", $time, err_valid, want.valid);
      end else if (want.valid) begin
        reports++;
        if (want.count > 1) merged++;
        if (err.cause !== want.cause || err.addr !== {want.addr, {LINE_OFS_W{1'b0}}}) begin
          errors++;
          $error("cycle %0t: report %0d at %h, expected %0d at %h", $time, err.cause, err.addr,
                 want.cause, {want.addr, {LINE_OFS_W{1'b0}}});
        end
      end
    end

    if (rst_n) begin
      next.valid = tag_fail || dn_seen_r || mac_seen_r;
      next.count = int'(tag_fail) + int'(dn_seen_r) + int'(mac_seen_r);
      next.cause = tag_fail ? CAUSE_DATA_TAG : CAUSE_DN_FATAL;
      next.addr  = tag_fail ? tag_fail_addr : (dn_seen_r ? dn_seen_addr_r : mac_seen_addr_r);
      due.push_back(next);
      failures += next.count;
    end
    dn_seen_r <= rst_n && dn_fatal;
    dn_seen_addr_r <= dn_fatal_addr;
    mac_seen_r <= rst_n && mac_fatal;
    mac_seen_addr_r <= mac_fatal_addr;
  end

  // Drive one cycle of failures
  task automatic drive(input logic tag, input logic dn, input logic mac);
    tag_fail  <= tag;
    dn_fatal  <= dn;
    mac_fatal <= mac;
    tag_fail_addr  <= line_addr_t'($urandom);
    dn_fatal_addr  <= line_addr_t'($urandom);
    mac_fatal_addr <= line_addr_t'($urandom);
    @(posedge clk);
  endtask

  task automatic quiet(input int cycles);
    repeat (cycles) drive(1'b0, 1'b0, 1'b0);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    quiet(4);

    // Run three or four failures that meet within two cycles
    $display("tb_tracker_errors: failures that meet within two cycles");
    drive(1'b0, 1'b1, 1'b1);
    drive(1'b0, 1'b1, 1'b1);
    quiet(6);
    drive(1'b1, 1'b1, 1'b1);
    drive(1'b0, 1'b0, 1'b1);
    quiet(6);
    drive(1'b1, 1'b0, 1'b1);
    drive(1'b0, 1'b1, 1'b1);
    quiet(6);
    drive(1'b0, 1'b1, 1'b0);
    drive(1'b0, 1'b1, 1'b0);
    drive(1'b0, 1'b1, 1'b0);
    quiet(6);

    // Run random failures at a high rate
    $display("tb_tracker_errors: %0d random cycles", CYCLES);
    repeat (CYCLES) begin
      drive(($urandom % 4) == 0, ($urandom % 3) == 0, ($urandom % 3) == 0);
    end
    quiet(8);

    $display("tb_tracker_errors: %0d failures, %0d reports, %0d of them for several failures, %0d errors",
             failures, reports, merged, errors);
    if (errors == 0 && reports > 1000 && merged > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
