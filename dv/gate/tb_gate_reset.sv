// Netlist reset from unknown state

module tb_gate_reset;
  import ume_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROLS = 22;
  localparam int unsigned PORTS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst_n = 1'b0;
  logic [CONTROLS-1:0] controls;
  int unsigned cycle = 0;
  int unsigned unknown_cycles = 0;
  int unsigned reset_cycles = 0;
  int unsigned port1_cycles = 0;

  // Straps, held from time 0 as the board ties them
  logic strap_channels;
  logic [1:0] strap_granule;

  // Outputs that only carry data
  logic [ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic [ID_W-1:0] s_rid;
  logic [DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic [M_ID_W-1:0] m_awid[PORTS];
  logic [ADDR_W-1:0] m_awaddr[PORTS];
  logic [7:0] m_awlen[PORTS];
  logic [2:0] m_awsize[PORTS];
  logic [1:0] m_awburst[PORTS];
  logic [3:0] m_awcache[PORTS];
  logic [2:0] m_awprot[PORTS];
  logic [DATA_W-1:0] m_wdata[PORTS];
  logic [STRB_W-1:0] m_wstrb[PORTS];
  logic m_wlast[PORTS];
  logic [M_ID_W-1:0] m_arid[PORTS];
  logic [ADDR_W-1:0] m_araddr[PORTS];
  logic [7:0] m_arlen[PORTS];
  logic [2:0] m_arsize[PORTS];
  logic [1:0] m_arburst[PORTS];
  logic [3:0] m_arcache[PORTS];
  logic [2:0] m_arprot[PORTS];
  logic [APB_DATA_W-1:0] prdata;

  always #1.3 clk = !clk;

  // Hold every handshake idle and leave every data input unknown
  ume_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_warm_rst_n    (warm_rst_n),
      .i_strap_channels(strap_channels),
      .i_strap_granule (strap_granule),
      .i_s_awvalid     (1'b0),
      .o_s_awready     (controls[0]),
      .i_s_awid        ('x),
      .i_s_awaddr      ('x),
      .i_s_awlen       ('x),
      .i_s_awsize      ('x),
      .i_s_awburst     ('x),
      .i_s_awlock      ('x),
      .i_s_awcache     ('x),
      .i_s_awprot      ('x),
      .i_s_awqos       ('x),
      .i_s_awuser      ('x),
      .i_s_wvalid      (1'b0),
      .o_s_wready      (controls[1]),
      .i_s_wdata       ('x),
      .i_s_wstrb       ('x),
      .i_s_wlast       ('x),
      .o_s_bvalid      (controls[2]),
      .i_s_bready      (1'b1),
      .o_s_bid         (s_bid),
      .o_s_bresp       (s_bresp),
      .i_s_arvalid     (1'b0),
      .o_s_arready     (controls[3]),
      .i_s_arid        ('x),
      .i_s_araddr      ('x),
      .i_s_arlen       ('x),
      .i_s_arsize      ('x),
      .i_s_arburst     ('x),
      .i_s_arlock      ('x),
      .i_s_arcache     ('x),
      .i_s_arprot      ('x),
      .i_s_arqos       ('x),
      .i_s_aruser      ('x),
      .o_s_rvalid      (controls[4]),
      .i_s_rready      (1'b1),
      .o_s_rid         (s_rid),
      .o_s_rdata       (s_rdata),
      .o_s_rresp       (s_rresp),
      .o_s_rlast       (s_rlast),
      .o_m0_awvalid    (controls[5]),
      .i_m0_awready    (1'b1),
      .o_m0_awid       (m_awid[0]),
      .o_m0_awaddr     (m_awaddr[0]),
      .o_m0_awlen      (m_awlen[0]),
      .o_m0_awsize     (m_awsize[0]),
      .o_m0_awburst    (m_awburst[0]),
      .o_m0_awcache    (m_awcache[0]),
      .o_m0_awprot     (m_awprot[0]),
      .o_m0_wvalid     (controls[6]),
      .i_m0_wready     (1'b1),
      .o_m0_wdata      (m_wdata[0]),
      .o_m0_wstrb      (m_wstrb[0]),
      .o_m0_wlast      (m_wlast[0]),
      .i_m0_bvalid     (1'b0),
      .o_m0_bready     (controls[7]),
      .i_m0_bid        ('x),
      .i_m0_bresp      ('x),
      .o_m0_arvalid    (controls[8]),
      .i_m0_arready    (1'b1),
      .o_m0_arid       (m_arid[0]),
      .o_m0_araddr     (m_araddr[0]),
      .o_m0_arlen      (m_arlen[0]),
      .o_m0_arsize     (m_arsize[0]),
      .o_m0_arburst    (m_arburst[0]),
      .o_m0_arcache    (m_arcache[0]),
      .o_m0_arprot     (m_arprot[0]),
      .i_m0_rvalid     (1'b0),
      .o_m0_rready     (controls[9]),
      .i_m0_rid        ('x),
      .i_m0_rdata      ('x),
      .i_m0_rresp      ('x),
      .i_m0_rlast      ('x),
      .o_m1_awvalid    (controls[17]),
      .i_m1_awready    (1'b1),
      .o_m1_awid       (m_awid[1]),
      .o_m1_awaddr     (m_awaddr[1]),
      .o_m1_awlen      (m_awlen[1]),
      .o_m1_awsize     (m_awsize[1]),
      .o_m1_awburst    (m_awburst[1]),
      .o_m1_awcache    (m_awcache[1]),
      .o_m1_awprot     (m_awprot[1]),
      .o_m1_wvalid     (controls[18]),
      .i_m1_wready     (1'b1),
      .o_m1_wdata      (m_wdata[1]),
      .o_m1_wstrb      (m_wstrb[1]),
      .o_m1_wlast      (m_wlast[1]),
      .i_m1_bvalid     (1'b0),
      .o_m1_bready     (controls[19]),
      .i_m1_bid        ('x),
      .i_m1_bresp      ('x),
      .o_m1_arvalid    (controls[20]),
      .i_m1_arready    (1'b1),
      .o_m1_arid       (m_arid[1]),
      .o_m1_araddr     (m_araddr[1]),
      .o_m1_arlen      (m_arlen[1]),
      .o_m1_arsize     (m_arsize[1]),
      .o_m1_arburst    (m_arburst[1]),
      .o_m1_arcache    (m_arcache[1]),
      .o_m1_arprot     (m_arprot[1]),
      .i_m1_rvalid     (1'b0),
      .o_m1_rready     (controls[21]),
      .i_m1_rid        ('x),
      .i_m1_rdata      ('x),
      .i_m1_rresp      ('x),
      .i_m1_rlast      ('x),
      .i_psel          (1'b0),
      .i_penable       (1'b0),
      .i_pwrite        ('x),
      .i_paddr         ('x),
      .i_pwdata        ('x),
      .i_pstrb         ('x),
      .i_pprot         ('x),
      .o_pready        (controls[10]),
      .o_prdata        (prdata),
      .o_pslverr       (controls[11]),
      .i_key_valid     (1'b0),
      .o_key_ready     (controls[12]),
      .i_key_id        ('x),
      .i_key_tree      ('x),
      .i_key_value     ('x),
      .i_qreq_n        (1'b1),
      .o_qaccept_n     (controls[13]),
      .o_qdeny         (controls[14]),
      .o_qactive       (controls[15]),
      .o_irq           (controls[16]),
      .i_test_en       (1'b0)
  );

  function automatic string unknown_names(input logic [CONTROLS-1:0] value);
    string names[CONTROLS] = '{
        "o_s_awready",
        "o_s_wready",
        "o_s_bvalid",
        "o_s_arready",
        "o_s_rvalid",
        "o_m0_awvalid",
        "o_m0_wvalid",
        "o_m0_bready",
        "o_m0_arvalid",
        "o_m0_rready",
        "o_pready",
        "o_pslverr",
        "o_key_ready",
        "o_qaccept_n",
        "o_qdeny",
        "o_qactive",
        "o_irq",
        "o_m1_awvalid",
        "o_m1_wvalid",
        "o_m1_bready",
        "o_m1_arvalid",
        "o_m1_rready"
    };
    string text = "";
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(value[i])) text = {text, " ", names[i]};
    end
    return text;
  endfunction

  // Port 1 raises no request in one-channel mode from the second reset cycle on
  always @(negedge clk) begin
    if (!(rst_n && warm_rst_n)) reset_cycles++;
    if (!strap_channels && reset_cycles > 1 && {controls[20], controls[18:17]} !== 3'b000) begin
      port1_cycles++;
      if (port1_cycles <= 5) begin
        $error("port 1 not silent in one-channel mode: AWVALID %b WVALID %b ARVALID %b",
               controls[17], controls[18], controls[20]);
      end
    end
  end

  // Sample the controls just before each rising edge
  always @(negedge clk) begin
    if (rst_n && warm_rst_n) begin
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $error("cycle %0d after reset: unknown%s", cycle, unknown_names(controls));
        end
      end
      cycle++;
    end
  end

  initial begin
    int unsigned channels;
    int unsigned granule;
    channels = 1;
    granule  = 1;
    void'($value$plusargs("channels=%d", channels));
    void'($value$plusargs("granule=%d", granule));
    strap_channels = channels == 2;
    strap_granule  = 2'(granule);
    if (strap_channels) begin
      $display("gate reset: two channels, granule code %0d", strap_granule);
    end else begin
      $display("gate reset: one channel, port 1 must stay silent");
    end
    $display("gate reset: both resets low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);

    // Release on the falling edge, so that no assertion sees the reset change at its clock edge
    @(negedge clk);
    rst_n = 1'b1;
    warm_rst_n = 1'b1;
    $display("gate reset: resets released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    if (unknown_cycles == 0) begin
      $display("gate reset: every control output known for %0d cycles", CHECK_CYCLES);
    end else begin
      $display("gate reset: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               CHECK_CYCLES);
    end
    if (!strap_channels) begin
      $display("gate reset: port 1 raised or left unknown a request in %0d cycles", port1_cycles);
    end
    if (unknown_cycles == 0 && port1_cycles == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
