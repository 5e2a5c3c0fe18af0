// Wrapper testbench

module tb_wrappers;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;

  always #1 clk = ~clk;

  // Small flop RAM, tiled macro RAM and register-file RAM
  localparam int unsigned SMALL_DEPTH = 16;
  localparam int unsigned SMALL_WIDTH = 32;
  localparam int unsigned BIG_DEPTH = 512;
  localparam int unsigned BIG_WIDTH = 512;
  localparam int unsigned MID_DEPTH = 32;
  localparam int unsigned RF_DEPTH = 128;
  localparam int unsigned RF_WIDTH = 100;

  logic small_en, small_we;
  logic [$clog2(SMALL_DEPTH)-1:0] small_addr;
  logic [SMALL_WIDTH-1:0] small_wdata, small_rdata;
  logic big_en, big_we;
  logic [$clog2(BIG_DEPTH)-1:0] big_addr;
  logic [BIG_WIDTH-1:0] big_wdata, big_rdata;
  logic mid_en, mid_we;
  logic [$clog2(MID_DEPTH)-1:0] mid_addr;
  logic [BIG_WIDTH-1:0] mid_wdata, mid_rdata;
  logic rf_we, rf_re;
  logic [$clog2(RF_DEPTH)-1:0] rf_waddr, rf_raddr;
  logic [RF_WIDTH-1:0] rf_wdata, rf_rdata;

  ume_ram_1p #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SMALL_WIDTH)
  ) u_small (
      .i_clk  (clk),
      .i_en   (small_en),
      .i_we   (small_we),
      .i_addr (small_addr),
      .i_wdata(small_wdata),
      .o_rdata(small_rdata)
  );

  ume_ram_1p #(
      .DEPTH(BIG_DEPTH),
      .WIDTH(BIG_WIDTH)
  ) u_big (
      .i_clk  (clk),
      .i_en   (big_en),
      .i_we   (big_we),
      .i_addr (big_addr),
      .i_wdata(big_wdata),
      .o_rdata(big_rdata)
  );

  // Macro RAM shallower than the macro
  ume_ram_1p #(
      .DEPTH(MID_DEPTH),
      .WIDTH(BIG_WIDTH)
  ) u_mid (
      .i_clk  (clk),
      .i_en   (mid_en),
      .i_we   (mid_we),
      .i_addr (mid_addr),
      .i_wdata(mid_wdata),
      .o_rdata(mid_rdata)
  );

  ume_ram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .i_clk  (clk),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata)
  );

  // Clock gate and synchronizer
  logic gate_en, gclk, sync_in, sync_out;
  int gated_edges = 0;

  ume_clock_gate u_gate (
      .i_clk    (clk),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  ume_sync_2ff #(
      .RESET_VALUE(1'b1)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (sync_in),
      .o_q    (sync_out)
  );

  always @(posedge gclk) gated_edges++;

  // Reference contents
  logic [SMALL_WIDTH-1:0] small_ref[SMALL_DEPTH];
  logic [BIG_WIDTH-1:0] big_ref[BIG_DEPTH];
  logic [BIG_WIDTH-1:0] mid_ref[MID_DEPTH];
  logic [RF_WIDTH-1:0] rf_ref[RF_DEPTH];

  function automatic logic [BIG_WIDTH-1:0] random_wide();
    logic [BIG_WIDTH-1:0] value;
    for (int i = 0; i < BIG_WIDTH / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  task automatic check(input string what, input logic [BIG_WIDTH-1:0] seen,
                       input logic [BIG_WIDTH-1:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("%s: expected %h seen %h", what, expected, seen);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    {small_en, small_we, big_en, big_we, mid_en, mid_we, rf_we, rf_re, gate_en} = '0;
    sync_in = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    $display("tb_wrappers: fill");

    // Fill every word of each RAM
    for (int i = 0; i < BIG_DEPTH; i++) begin
      @(negedge clk);
      big_en = 1'b1;
      big_we = 1'b1;
      big_addr = i[8:0];
      big_wdata = random_wide();
      big_ref[i] = big_wdata;
      small_en = (i < SMALL_DEPTH);
      small_we = 1'b1;
      small_addr = i[3:0];
      small_wdata = $urandom;
      if (i < SMALL_DEPTH) small_ref[i] = small_wdata;
      mid_en = (i < MID_DEPTH);
      mid_we = 1'b1;
      mid_addr = i[4:0];
      mid_wdata = random_wide();
      if (i < MID_DEPTH) mid_ref[i] = mid_wdata;
      rf_we = (i < RF_DEPTH);
      rf_waddr = i[6:0];
      rf_wdata = random_wide();
      if (i < RF_DEPTH) rf_ref[i] = rf_wdata;
    end
    @(negedge clk);
    {small_en, small_we, big_en, big_we, mid_en, mid_we, rf_we} = '0;

    // Read back in random order
    $display("tb_wrappers: random reads");
    for (int n = 0; n < 2000; n++) begin
      int unsigned big_index, small_index, mid_index, rf_index;
      big_index = $urandom_range(BIG_DEPTH - 1);
      mid_index = $urandom_range(MID_DEPTH - 1);
      small_index = $urandom_range(SMALL_DEPTH - 1);
      rf_index = $urandom_range(RF_DEPTH - 1);
      @(negedge clk);
      big_en = 1'b1;
      big_we = 1'b0;
      big_addr = big_index[8:0];
      mid_en = 1'b1;
      mid_we = 1'b0;
      mid_addr = mid_index[4:0];
      small_en = 1'b1;
      small_we = 1'b0;
      small_addr = small_index[3:0];
      rf_re = 1'b1;
      rf_raddr = rf_index[6:0];
      @(negedge clk);
      big_en = 1'b0;
      small_en = 1'b0;
      mid_en = 1'b0;
      rf_re = 1'b0;
      check("shallow macro ram", mid_rdata, mid_ref[mid_index]);
      check("big ram", big_rdata, big_ref[big_index]);
      check("small ram", BIG_WIDTH'(small_rdata), BIG_WIDTH'(small_ref[small_index]));
      check("register file", BIG_WIDTH'(rf_rdata), BIG_WIDTH'(rf_ref[rf_index]));
    end

    // Count gated edges over ten enabled cycles
    $display("tb_wrappers: clock gate and synchronizer");
    @(negedge clk);
    gated_edges = 0;
    gate_en = 1'b1;
    repeat (10) @(negedge clk);
    gate_en = 1'b0;
    repeat (10) @(negedge clk);
    if (gated_edges != 10) begin
      errors++;
      $error("clock gate passed %0d edges, expected 10", gated_edges);
    end
    if (sync_out !== 1'b0) begin
      errors++;
      $error("synchronizer output %b after low input", sync_out);
    end
    sync_in = 1'b1;
    @(posedge clk);
    #0.1;
    if (sync_out !== 1'b0) begin
      errors++;
      $error("synchronizer passed its input in one cycle");
    end
    @(posedge clk);
    #0.1;
    if (sync_out !== 1'b1) begin
      errors++;
      $error("synchronizer output not set after two cycles");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
