// Register block testbench

module tb_regs;
  import ume_pkg::*;

  localparam int unsigned STATS = int'(STAT_COUNT);
  localparam int unsigned SMALL_STAT_W = 8;
  localparam logic [31:0] SHARE_RESET = 32'h0000_0413;

  logic clk = 1'b0;
  logic rst_n;
  logic cold_rst_n;
  int   errors = 0;

  always #1 clk = ~clk;

  logic psel, penable, pwrite, pready, pslverr, pready_small, pslverr_small;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata, prdata, prdata_small;
  logic [3:0] pstrb;
  cfg_t cfg, cfg_small;
  logic tree_valid, locked, clean, tree_key_valid, key_load_busy, reenc_busy;
  logic init_valid, init_ready, init_busy, init_done, init_refused, init_failed;
  page_idx_t init_page;
  logic [WIN_PAGES_W-1:0] init_pages;
  key_id_t init_key_id;
  logic err_clear;
  logic [NUM_KEYS-1:0] slot_valid;
  cause_e err_cause;
  level_t err_level;
  logic [ADDR_W-1:0] err_addr;
  logic [4:0] int_event;
  logic irq;
  logic [STATS-1:0][2:0] stat_event;
  logic qreq_n_sync, quiesced;
  chan_setting_t chan;

  // Two channels at 512 B, as the straps would set them
  assign chan = '{two: 1'b1, granule: 2'd2};

  ume_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cold_rst_n    (cold_rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr),
      .o_cfg           (cfg),
      .i_tree_valid    (tree_valid),
      .i_locked        (locked),
      .i_clean         (clean),
      .i_tree_key_valid(tree_key_valid),
      .i_key_load_busy (key_load_busy),
      .i_reenc_busy    (reenc_busy),
      .i_slot_valid    (slot_valid),
      .o_init_valid    (init_valid),
      .i_init_ready    (init_ready),
      .o_init_page     (init_page),
      .o_init_pages    (init_pages),
      .o_init_key_id   (init_key_id),
      .i_init_busy     (init_busy),
      .i_init_done     (init_done),
      .i_init_refused  (init_refused),
      .i_init_failed   (init_failed),
      .i_err_cause     (err_cause),
      .i_err_level     (err_level),
      .i_err_addr      (err_addr),
      .o_err_clear     (err_clear),
      .i_int_event     (int_event),
      .o_irq           (irq),
      .i_stat_event    (stat_event),
      .i_qreq_n_sync   (qreq_n_sync),
      .i_quiesced      (quiesced),
      .i_chan          (chan)
  );

  // Error log clear pulses only after an accepted write of 1 to ERR_CLEAR
  logic clear_expected;
  int   clear_pulses = 0;

  always @(posedge clk) begin
    clear_expected <= rst_n && psel && penable && pwrite && pready && !pslverr &&
        (paddr == REG_ERR_CLEAR) && pstrb[0] && pwdata[0];
  end

  always @(negedge clk) begin
    if (err_clear !== clear_expected) begin
      fail($sformatf(
           "error clear %b while %0s, expected %b",
           err_clear,
           rst_n ? "running" : "in reset",
           clear_expected
           ));
    end
    if (err_clear === 1'b1) clear_pulses++;
  end

  // Narrow counters to reach saturation quickly
  ume_regs #(
      .STAT_W(SMALL_STAT_W)
  ) u_small (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cold_rst_n    (cold_rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_pready        (pready_small),
      .o_prdata        (prdata_small),
      .o_pslverr       (pslverr_small),
      .o_cfg           (cfg_small),
      .i_tree_valid    (tree_valid),
      .i_locked        (locked),
      .i_clean         (clean),
      .i_tree_key_valid(tree_key_valid),
      .i_key_load_busy (key_load_busy),
      .i_reenc_busy    (reenc_busy),
      .i_slot_valid    (slot_valid),
      .o_init_valid    (),
      .i_init_ready    (init_ready),
      .o_init_page     (),
      .o_init_pages    (),
      .o_init_key_id   (),
      .i_init_busy     (init_busy),
      .i_init_done     (init_done),
      .i_init_refused  (init_refused),
      .i_init_failed   (init_failed),
      .i_err_cause     (err_cause),
      .i_err_level     (err_level),
      .i_err_addr      (err_addr),
      .o_err_clear     (),
      .i_int_event     (int_event),
      .o_irq           (),
      .i_stat_event    (stat_event),
      .i_qreq_n_sync   (qreq_n_sync),
      .i_quiesced      (quiesced),
      .i_chan          (chan)
  );

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // APB transfers with a setup and an access phase
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     output logic [31:0] rdata_small);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    rdata_small = prdata_small;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata, rdata_small;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err, rdata_small);
    if (err !== expect_err) fail($sformatf("write %h: pslverr %b", addr, err));
  endtask

  task automatic check_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata, rdata_small;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err, rdata_small);
    if (err !== expect_err) fail($sformatf("read %h: pslverr %b", addr, err));
    if (rdata !== expected) fail($sformatf("read %h: expected %h seen %h", addr, expected, rdata));
  endtask

  task automatic read_small(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err, value);
  endtask

  function automatic logic [APB_ADDR_W-1:0] stat_addr(input int index);
    return REG_STAT_BASE + APB_ADDR_W'(4 * index);
  endfunction

  task automatic pulse_stats(input int index, input int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      stat_event[index] = 2'd1;
    end
    @(negedge clk);
    stat_event = '0;
  endtask

  task automatic check_reset_values();
    check_reg(REG_ID, ID_VALUE);
    check_reg(REG_STATUS, 32'h0);
    check_reg(REG_WIN_BASE_LO, 32'h0);
    check_reg(REG_WIN_BASE_HI, 32'h0);
    check_reg(REG_WIN_PAGES, 32'h0);
    check_reg(REG_META_BASE_LO, 32'h0);
    check_reg(REG_META_BASE_HI, 32'h0);
    check_reg(REG_INIT_PAGE, 32'h0);
    check_reg(REG_INIT_PAGES, 32'h0);
    check_reg(REG_INIT_CMD, 32'h0);
    check_reg(REG_ERR_INFO, 32'h0);
    check_reg(REG_ERR_ADDR_LO, 32'h0);
    check_reg(REG_ERR_ADDR_HI, 32'h0);
    check_reg(REG_ERR_CLEAR, 32'h0);
    check_reg(REG_INT_STATUS, 32'h0);
    check_reg(REG_INT_ENABLE, 32'h0);
    check_reg(REG_ARB_SHARE, SHARE_RESET);
    check_reg(REG_CHANNELS, 32'h0000_0005);
    for (int s = 0; s < STATS; s++) check_reg(stat_addr(s), 32'h0);
  endtask

  initial begin
    logic [31:0] value;
    static
    logic [APB_ADDR_W-1:0]
    unmapped[7] = '{12'h01C, 12'h02C, 12'h050, 12'h07C, 12'h0D4, 12'h0FC, 12'hFFC};
    static
    logic [APB_ADDR_W-1:0]
    read_only[5] = '{REG_ID, REG_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI};
    {psel, penable, pwrite} = '0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    {tree_valid, locked, clean, tree_key_valid, key_load_busy, reenc_busy} = '0;
    {init_ready, init_busy, init_done, init_refused, init_failed} = '0;
    slot_valid = '0;
    err_cause = CAUSE_NONE;
    err_level = '0;
    err_addr = '0;
    int_event = '0;
    stat_event = '0;
    qreq_n_sync = 1'b1;
    quiesced = 1'b0;
    rst_n = 1'b0;
    cold_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    if (pready) fail("pready high in reset");
    rst_n = 1'b1;
    cold_rst_n = 1'b1;

    $display("tb_regs: reset values");
    check_reset_values();

    $display("tb_regs: read and write rules");
    write_reg(REG_WIN_BASE_LO, 32'hFFFF_FFFF);
    write_reg(REG_WIN_BASE_HI, 32'hFFFF_FFFF);
    write_reg(REG_WIN_PAGES, 32'h0040_0000);
    write_reg(REG_META_BASE_LO, 32'hFFFF_FFFF);
    write_reg(REG_META_BASE_HI, 32'hFFFF_FFFF);
    write_reg(REG_INIT_PAGE, 32'hFFFF_FFFF);
    write_reg(REG_INIT_PAGES, 32'hFFFF_FFFF);
    write_reg(REG_INT_ENABLE, 32'hFFFF_FFFF);
    write_reg(REG_ARB_SHARE, 32'hFFFF_FFFF);
    write_reg(REG_INIT_CMD, 32'hFFFF_FFFE);
    write_reg(REG_ERR_CLEAR, 32'hFFFF_FFFE);
    check_reg(REG_WIN_BASE_LO, 32'hFFFF_F000);
    check_reg(REG_WIN_BASE_HI, 32'h0000_00FF);
    check_reg(REG_WIN_PAGES, 32'h0040_0000);
    check_reg(REG_META_BASE_LO, 32'hFFFF_F000);
    check_reg(REG_META_BASE_HI, 32'h0000_00FF);
    check_reg(REG_INIT_PAGE, 32'h003F_FFFF);
    check_reg(REG_INIT_PAGES, 32'h007F_FFFF);
    check_reg(REG_INT_ENABLE, 32'h0000_001F);
    check_reg(REG_ARB_SHARE, 32'h0000_1FFF);
    check_reg(REG_INIT_CMD, 32'h0000_0000);
    check_reg(REG_ERR_CLEAR, 32'h0);

    // Window sizes above 16 GiB are dropped without an error
    write_reg(REG_WIN_PAGES, 32'h0040_0001);
    write_reg(REG_WIN_PAGES, 32'hFFFF_FFFF);
    check_reg(REG_WIN_PAGES, 32'h0040_0000);

    // Byte strobes
    write_reg(REG_WIN_BASE_LO, 32'h1234_5678, 4'b0100);
    check_reg(REG_WIN_BASE_LO, 32'hFF34_F000);
    write_reg(REG_WIN_BASE_LO, 32'h0004_0000);
    write_reg(REG_WIN_BASE_HI, 32'h0000_0012);
    write_reg(REG_WIN_PAGES, 32'h0000_0040);
    write_reg(REG_META_BASE_LO, 32'h8000_0000);
    write_reg(REG_META_BASE_HI, 32'h0000_0001);
    write_reg(REG_ARB_SHARE, 32'h0000_0531);
    if (cfg.win_base != 28'h1200040 || cfg.win_pages != 23'd64 || cfg.meta_base != 28'h0180000 ||
        cfg.arb_data_weight != 4'd1 || cfg.arb_meta_weight != 4'd3 || cfg.arb_meta_credits != 5'd5)
      fail("configuration outputs");

    // Writes to read-only registers are ignored without an error
    foreach (read_only[i]) write_reg(read_only[i], 32'hFFFF_FFFF);
    check_reg(REG_ID, ID_VALUE);
    check_reg(REG_STATUS, 32'h0);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      check_reg(unmapped[i], 32'h0, 1'b1);
      write_reg(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end

    $display("tb_regs: status and error log view");
    {tree_valid, locked, clean, tree_key_valid, key_load_busy, reenc_busy} = 6'b111111;
    check_reg(REG_STATUS, 32'h0000_007B);
    {locked, clean, tree_key_valid, key_load_busy, reenc_busy} = '0;
    err_cause = CAUSE_TREE_MAC;
    err_level = 3'd3;
    err_addr = 40'hAB_CDEF_1240;
    check_reg(REG_ERR_INFO, 32'h0000_0321);
    check_reg(REG_ERR_ADDR_LO, 32'hCDEF_1240);
    check_reg(REG_ERR_ADDR_HI, 32'h0000_00AB);
    err_cause = CAUSE_DN_FATAL;
    err_level = '0;
    check_reg(REG_ERR_INFO, 32'h0000_0041);
    fork
      write_reg(REG_ERR_CLEAR, 32'h1);
      begin
        automatic int pulses = 0;
        repeat (6) begin
          @(posedge clk);
          if (err_clear) pulses++;
        end
        if (pulses != 1) fail($sformatf("error clear pulsed %0d times", pulses));
      end
    join
    write_reg(REG_ERR_CLEAR, 32'h1, 4'b0010);
    repeat (3) @(posedge clk);
    if (err_clear) fail("error clear without its strobe");

    // Writes that must not clear the log
    begin
      automatic int pulses_before = clear_pulses;
      write_reg(REG_ERR_CLEAR, 32'h0);
      write_reg(REG_ERR_CLEAR, 32'hFFFF_FFFE);
      write_reg(REG_ERR_CLEAR, 32'h0000_0100, 4'b0010);
      write_reg(REG_INT_STATUS, 32'h1);
      check_reg(REG_ERR_CLEAR, 32'h0);
      repeat (2) @(posedge clk);
      if (clear_pulses != pulses_before)
        fail($sformatf(
             "%0d error clears from writes that do not clear", clear_pulses - pulses_before));
    end
    err_cause = CAUSE_NONE;
    err_level = '0;
    err_addr  = '0;

    // Layout registers are frozen while a tree is valid or being built
    write_reg(REG_WIN_BASE_LO, 32'h0000_0000);
    write_reg(REG_WIN_PAGES, 32'h0000_0001);
    write_reg(REG_META_BASE_HI, 32'h0000_0000);
    write_reg(REG_ARB_SHARE, 32'h0000_0142);
    check_reg(REG_WIN_BASE_LO, 32'h0004_0000);
    check_reg(REG_WIN_PAGES, 32'h0000_0040);
    check_reg(REG_META_BASE_HI, 32'h0000_0001);
    check_reg(REG_ARB_SHARE, 32'h0000_0142);
    tree_valid = 1'b0;
    init_busy  = 1'b1;
    write_reg(REG_WIN_PAGES, 32'h0000_0001);
    check_reg(REG_WIN_PAGES, 32'h0000_0040);
    check_reg(REG_STATUS, 32'h0000_0004);
    init_busy = 1'b0;

    $display("tb_regs: warm reset keeps configuration");
    int_event = 5'b10000;
    @(negedge clk);
    int_event = '0;
    begin
      automatic int pulses_before = clear_pulses;
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.1 rst_n = 1'b1;
      repeat (2) @(negedge clk);
      if (clear_pulses != pulses_before) fail("error log cleared by a warm reset");
    end
    check_reg(REG_WIN_BASE_LO, 32'h0004_0000);
    check_reg(REG_WIN_PAGES, 32'h0000_0040);
    check_reg(REG_ARB_SHARE, 32'h0000_0142);
    check_reg(REG_INT_ENABLE, 32'h0000_001F);
    check_reg(REG_INIT_PAGE, 32'h0);
    check_reg(REG_INIT_CMD, 32'h0);
    check_reg(REG_INT_STATUS, 32'h0);

    $display("tb_regs: interrupts");
    write_reg(REG_INT_ENABLE, 32'h0000_0008);
    int_event = 5'b11000;
    @(negedge clk);
    int_event = '0;
    if (!irq) fail("irq low in the cycle after an enabled event");
    check_reg(REG_INT_STATUS, 32'h0000_0018);
    write_reg(REG_INT_STATUS, 32'h0000_0008);
    check_reg(REG_INT_STATUS, 32'h0000_0010);
    if (irq) fail("irq high with only a masked bit set");
    write_reg(REG_INT_STATUS, 32'h0000_0010, 4'b0010);
    check_reg(REG_INT_STATUS, 32'h0000_0010);

    // An event in the clearing cycle stays set
    fork
      write_reg(REG_INT_STATUS, 32'h0000_0010);
      begin
        @(negedge clk);
        @(negedge clk);
        int_event = 5'b10000;
        @(negedge clk);
        int_event = '0;
      end
    join
    check_reg(REG_INT_STATUS, 32'h0000_0010);
    write_reg(REG_INT_ENABLE, 32'h0000_0003);
    int_event = 5'b00011;
    @(negedge clk);
    int_event = '0;
    check_reg(REG_INT_STATUS, 32'h0000_0013);
    if (!irq) fail("irq low after integrity and downstream-fatal events");
    write_reg(REG_INT_STATUS, 32'h0000_001F);
    check_reg(REG_INT_STATUS, 32'h0000_0000);
    write_reg(REG_INT_ENABLE, 32'h0);

    $display("tb_regs: initialization command");
    write_reg(REG_INIT_PAGE, 32'h0000_0000);
    write_reg(REG_INIT_PAGES, 32'h0000_0040);

    // Refused starts
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    check_reg(REG_INT_STATUS, 32'h0000_0004);
    check_reg(REG_STATUS, 32'h0000_0000);
    if (init_valid) fail("refused start offered to the engine");
    tree_key_valid = 1'b1;
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    slot_valid[6'h25] = 1'b1;
    locked = 1'b1;
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    locked = 1'b0;
    qreq_n_sync = 1'b0;
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    qreq_n_sync = 1'b1;
    write_reg(REG_INIT_PAGE, 32'h0000_0001);
    write_reg(REG_INIT_PAGES, 32'h0000_003F);
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    tree_valid = 1'b1;
    write_reg(REG_INIT_PAGES, 32'h0000_0040);
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    write_reg(REG_INIT_PAGE, 32'h0000_0000);
    write_reg(REG_INIT_PAGES, 32'h0000_0000);
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    tree_valid = 1'b0;
    write_reg(REG_INT_STATUS, 32'h0000_001F);

    // Accepted start over the whole window
    write_reg(REG_INIT_PAGE, 32'h0000_0000);
    write_reg(REG_INIT_PAGES, 32'h0000_0040);
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    if (!init_valid || init_page != 22'd0 || init_pages != 23'd64 || init_key_id != 6'h25)
      fail("initialization command outputs");
    check_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_STATUS, 32'h0000_0014);

    // A start while busy is ignored without an error and keeps the key ID
    write_reg(REG_INIT_CMD, 32'h0000_0101);
    check_reg(REG_INIT_CMD, 32'h0000_2501);
    init_ready = 1'b1;
    @(negedge clk);
    init_ready = 1'b0;
    init_busy  = 1'b1;
    @(negedge clk);
    if (init_valid) fail("command still offered after acceptance");
    write_reg(REG_INIT_CMD, 32'h0000_0101);
    if (init_valid) fail("start while busy offered to the engine");
    check_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INT_STATUS, 32'h0000_0000);

    // End the command in the access phase of a start set up while busy
    fork
      write_reg(REG_INIT_CMD, 32'h0000_1201);
      begin
        @(negedge clk);
        @(negedge clk);
        init_busy = 1'b0;
        init_done = 1'b1;
        @(negedge clk);
        init_done = 1'b0;
      end
    join
    if (init_valid) fail("start in the last busy cycle offered to the engine");
    check_reg(REG_INIT_CMD, 32'h0000_2502);
    check_reg(REG_INT_STATUS, 32'h0000_0004);

    // The engine may still refuse or fail a command
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2501);
    init_ready = 1'b1;
    @(negedge clk);
    init_ready   = 1'b0;
    init_refused = 1'b1;
    @(negedge clk);
    init_refused = 1'b0;
    check_reg(REG_INIT_CMD, 32'h0000_2504);
    write_reg(REG_INIT_CMD, 32'h0000_2501);
    check_reg(REG_INIT_CMD, 32'h0000_2501);
    init_ready = 1'b1;
    @(negedge clk);
    init_ready  = 1'b0;
    init_failed = 1'b1;
    @(negedge clk);
    init_failed = 1'b0;
    check_reg(REG_INIT_CMD, 32'h0000_2508);

    // A refused start clears the last result and takes its key ID
    write_reg(REG_INIT_PAGES, 32'h0000_0000);
    write_reg(REG_INIT_CMD, 32'h0000_3F01);
    check_reg(REG_INIT_CMD, 32'h0000_3F04);
    write_reg(REG_INT_STATUS, 32'h0000_001F);

    $display("tb_regs: statistics");
    for (int s = 0; s < STATS; s++) begin
      @(negedge clk);
      stat_event = '0;
      stat_event[s] = 3'(s % 4);
    end
    @(negedge clk);
    stat_event = '0;
    for (int s = 0; s < STATS; s++) check_reg(stat_addr(s), 32'(s % 4));
    pulse_stats(STAT_META_RD_LINES, 300);
    check_reg(stat_addr(STAT_META_RD_LINES), 32'd301);
    read_small(stat_addr(STAT_META_RD_LINES), value);
    if (value != 32'd255) fail($sformatf("narrow counter did not saturate: %0d", value));
    write_reg(stat_addr(STAT_META_RD_LINES), 32'h0, 4'b0001);
    check_reg(stat_addr(STAT_META_RD_LINES), 32'h100);
    write_reg(stat_addr(STAT_META_RD_LINES), 32'h0);
    check_reg(stat_addr(STAT_META_RD_LINES), 32'd0);
    check_reg(stat_addr(STAT_META_WR_LINES), 32'd2);

    // Clear a counter while events arrive in setup, access and the cycle after
    fork
      write_reg(stat_addr(STAT_OVF_LIMIT), 32'h0);
      begin
        @(negedge clk);
        stat_event[STAT_OVF_LIMIT] = 2'd1;
        @(negedge clk);
        stat_event[STAT_OVF_LIMIT] = 2'd2;
        @(negedge clk);
        stat_event[STAT_OVF_LIMIT] = 2'd3;
        @(negedge clk);
        stat_event = '0;
      end
    join
    check_reg(stat_addr(STAT_OVF_LIMIT), 32'd3);

    // Find the counter statistics at their documented offsets
    $display("tb_regs: counter statistics at 0x0B4 to 0x0C0");
    if (STATS != 21) fail($sformatf("%0d statistics, expected 21", STATS));
    for (int s = 0; s < STATS; s++) write_reg(stat_addr(s), 32'h0);
    pulse_stats(STAT_OVF_LIMIT, 1);
    pulse_stats(STAT_OVF_FULL, 2);
    pulse_stats(STAT_REBASES, 3);
    pulse_stats(STAT_UNEVEN, 4);
    repeat (2) @(negedge clk);
    check_reg(12'h0B0, 32'd0);
    check_reg(12'h0B4, 32'd1);
    check_reg(12'h0B8, 32'd2);
    check_reg(12'h0BC, 32'd3);
    check_reg(12'h0C0, 32'd4);
    write_reg(12'h0C0, 32'h0);
    check_reg(12'h0C0, 32'd0);
    check_reg(12'h0BC, 32'd3);

    // Find the channel statistics after them
    $display("tb_regs: channel statistics at 0x0C4 to 0x0D0");
    pulse_stats(STAT_CH0_RD_LINES, 1);
    pulse_stats(STAT_CH0_WR_LINES, 2);
    pulse_stats(STAT_CH1_RD_LINES, 3);
    pulse_stats(STAT_CH1_WR_LINES, 4);
    repeat (2) @(negedge clk);
    check_reg(12'h0C4, 32'd1);
    check_reg(12'h0C8, 32'd2);
    check_reg(12'h0CC, 32'd3);
    check_reg(12'h0D0, 32'd4);
    check_reg(12'h0D4, 32'h0, 1'b1);

    $display("tb_regs: quiesced status");
    quiesced = 1'b1;
    check_reg(REG_STATUS, 32'h0000_0090);
    quiesced = 1'b0;

    $display("tb_regs: cold reset in mid-access and an access right after");
    tree_key_valid = 1'b0;
    slot_valid = '0;
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = REG_INT_ENABLE;
    pwdata = 32'h1F;
    pstrb = 4'hF;
    rst_n = 1'b0;
    cold_rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (pready) fail("pready high in reset");
    rst_n = 1'b1;
    cold_rst_n = 1'b1;
    begin
      automatic int waits = 0;
      do begin
        @(posedge clk);
        waits++;
      end while (!pready && waits < 10);
      if (!pready || pslverr) fail("transfer held over reset did not finish");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_reg(REG_INT_ENABLE, 32'h0000_001F);
    write_reg(REG_INT_ENABLE, 32'h0);
    check_reset_values();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
