// Top-level testbench

// Clock-gate enables at their documented paths under the DUT
`ifdef UME_TB_GATE_PATHS
`ifndef UME_TB_AES_LANE_EN
`define UME_TB_AES_LANE_EN u_dut.u_aes_pool.o_lane_clk_en
`endif
`define UME_TB_AES_EN (|`UME_TB_AES_LANE_EN)
`ifndef UME_TB_GHASH_EN
`define UME_TB_GHASH_EN u_dut.u_ghash.o_clk_en
`endif
`ifndef UME_TB_WALKER_EN
`define UME_TB_WALKER_EN u_dut.u_walker.o_clk_en
`endif
`ifndef UME_TB_INIT_EN
`define UME_TB_INIT_EN u_dut.init_clk_en
`endif
`ifndef UME_TB_REENC_EN
`define UME_TB_REENC_EN u_dut.u_reenc.o_clk_en
`endif
`ifndef UME_TB_TREE_TOP_EN
`define UME_TB_TREE_TOP_EN u_dut.tree_top_clk_en
`endif
`ifndef UME_TB_CH1_EN
`define UME_TB_CH1_EN u_dut.u_dn.o_ch1_clk_en
`endif
// Writes of the register banks outside the RAM wrappers, whose inserted
// clock gates follow these enables
`ifndef UME_TB_STORE_WE
`define UME_TB_STORE_WE \
  (u_dut.u_ctr_cache.inst_write || u_dut.u_mac_cache.inst_write || \
   u_dut.u_tree_top.i_init_valid || u_dut.u_tree_top.i_wr_valid || \
   u_dut.u_reenc_line.i_ctr_req_fire)
`endif
`endif

module tb_top;
  import ume_pkg::*;
  import ume_tb_top_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.60ns;
  localparam int unsigned GATE_IDLE_LIMIT = 16;
  localparam int unsigned REPORT_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst_n = 1'b0;
  logic master_rst_n = 1'b0;
  logic dut_rst_n;
  longint cycle = 0;
  int unsigned assert_hits[8] = '{default: 0};
  int unsigned tb_errors = 0;
  longint tb_progress = 0;
  int unsigned watchdog_limit = 20000;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The memory model and the port checks follow either reset
  assign dut_rst_n = rst_n && warm_rst_n;

  // Upstream AXI4
  logic s_awvalid, s_awready;
  logic [ID_W-1:0] s_awid;
  logic [ADDR_W-1:0] s_awaddr;
  logic [7:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic s_awlock;
  logic [KEY_ID_W-1:0] s_awuser;
  logic s_wvalid, s_wready;
  logic [DATA_W-1:0] s_wdata;
  logic [STRB_W-1:0] s_wstrb;
  logic s_wlast;
  logic s_bvalid, s_bready;
  logic [ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid, s_arready;
  logic [ID_W-1:0] s_arid;
  logic [ADDR_W-1:0] s_araddr;
  logic [7:0] s_arlen;
  logic [2:0] s_arsize;
  logic [1:0] s_arburst;
  logic s_arlock;
  logic [KEY_ID_W-1:0] s_aruser;
  logic s_rvalid, s_rready;
  logic [ID_W-1:0] s_rid;
  logic [DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  // Downstream AXI4, one port per channel
  localparam int unsigned PORTS = 2;

  logic [PORTS-1:0] m_awvalid, m_awready;
  logic [M_ID_W-1:0] m_awid[PORTS];
  logic [ADDR_W-1:0] m_awaddr[PORTS];
  logic [7:0] m_awlen[PORTS];
  logic [2:0] m_awsize[PORTS];
  logic [1:0] m_awburst[PORTS];
  logic [3:0] m_awcache[PORTS];
  logic [2:0] m_awprot[PORTS];
  logic [PORTS-1:0] m_wvalid, m_wready;
  logic [DATA_W-1:0] m_wdata[PORTS];
  logic [STRB_W-1:0] m_wstrb[PORTS];
  logic [PORTS-1:0] m_wlast;
  logic [PORTS-1:0] m_bvalid, m_bready;
  logic [M_ID_W-1:0] m_bid[PORTS];
  logic [1:0] m_bresp[PORTS];
  logic [PORTS-1:0] m_arvalid, m_arready;
  logic [M_ID_W-1:0] m_arid[PORTS];
  logic [ADDR_W-1:0] m_araddr[PORTS];
  logic [7:0] m_arlen[PORTS];
  logic [2:0] m_arsize[PORTS];
  logic [1:0] m_arburst[PORTS];
  logic [3:0] m_arcache[PORTS];
  logic [2:0] m_arprot[PORTS];
  logic [PORTS-1:0] m_rvalid, m_rready;
  logic [M_ID_W-1:0] m_rid[PORTS];
  logic [DATA_W-1:0] m_rdata[PORTS];
  logic [1:0] m_rresp[PORTS];
  logic [PORTS-1:0] m_rlast;

  // Straps from the plusargs, and the setting captured at the last cold reset
  logic strap_channels;
  logic [1:0] strap_granule;
  logic chan_two;
  logic [1:0] chan_granule;

  initial begin
    int unsigned channels;
    int unsigned granule;
    channels = 1;
    granule  = 1;
    void'($value$plusargs("channels=%d", channels));
    void'($value$plusargs("granule=%d", granule));
    strap_drive(channels, granule);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_two <= strap_channels;
      chan_granule <= captured_granule(strap_granule);
    end
  end

  // APB, keys, Q-channel and interrupt
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic key_valid = 1'b0;
  logic key_ready;
  logic [KEY_ID_W-1:0] key_id = '0;
  logic key_tree = 1'b0;
  logic [KEY_W-1:0] key_value = '0;
  logic qreq_n = 1'b1;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic irq;

  ume_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_warm_rst_n    (warm_rst_n),
      .i_s_awvalid     (s_awvalid),
      .o_s_awready     (s_awready),
      .i_s_awid        (s_awid),
      .i_s_awaddr      (s_awaddr),
      .i_s_awlen       (s_awlen),
      .i_s_awsize      (s_awsize),
      .i_s_awburst     (s_awburst),
      .i_s_awlock      (s_awlock),
      .i_s_awcache     (4'b0011),
      .i_s_awprot      (3'b000),
      .i_s_awqos       (4'd0),
      .i_s_awuser      (s_awuser),
      .i_s_wvalid      (s_wvalid),
      .o_s_wready      (s_wready),
      .i_s_wdata       (s_wdata),
      .i_s_wstrb       (s_wstrb),
      .i_s_wlast       (s_wlast),
      .o_s_bvalid      (s_bvalid),
      .i_s_bready      (s_bready),
      .o_s_bid         (s_bid),
      .o_s_bresp       (s_bresp),
      .i_s_arvalid     (s_arvalid),
      .o_s_arready     (s_arready),
      .i_s_arid        (s_arid),
      .i_s_araddr      (s_araddr),
      .i_s_arlen       (s_arlen),
      .i_s_arsize      (s_arsize),
      .i_s_arburst     (s_arburst),
      .i_s_arlock      (s_arlock),
      .i_s_arcache     (4'b0011),
      .i_s_arprot      (3'b000),
      .i_s_arqos       (4'd0),
      .i_s_aruser      (s_aruser),
      .o_s_rvalid      (s_rvalid),
      .i_s_rready      (s_rready),
      .o_s_rid         (s_rid),
      .o_s_rdata       (s_rdata),
      .o_s_rresp       (s_rresp),
      .o_s_rlast       (s_rlast),
      .i_strap_channels(strap_channels),
      .i_strap_granule (strap_granule),
      .o_m0_awvalid    (m_awvalid[0]),
      .i_m0_awready    (m_awready[0]),
      .o_m0_awid       (m_awid[0]),
      .o_m0_awaddr     (m_awaddr[0]),
      .o_m0_awlen      (m_awlen[0]),
      .o_m0_awsize     (m_awsize[0]),
      .o_m0_awburst    (m_awburst[0]),
      .o_m0_awcache    (m_awcache[0]),
      .o_m0_awprot     (m_awprot[0]),
      .o_m0_wvalid     (m_wvalid[0]),
      .i_m0_wready     (m_wready[0]),
      .o_m0_wdata      (m_wdata[0]),
      .o_m0_wstrb      (m_wstrb[0]),
      .o_m0_wlast      (m_wlast[0]),
      .i_m0_bvalid     (m_bvalid[0]),
      .o_m0_bready     (m_bready[0]),
      .i_m0_bid        (m_bid[0]),
      .i_m0_bresp      (m_bresp[0]),
      .o_m0_arvalid    (m_arvalid[0]),
      .i_m0_arready    (m_arready[0]),
      .o_m0_arid       (m_arid[0]),
      .o_m0_araddr     (m_araddr[0]),
      .o_m0_arlen      (m_arlen[0]),
      .o_m0_arsize     (m_arsize[0]),
      .o_m0_arburst    (m_arburst[0]),
      .o_m0_arcache    (m_arcache[0]),
      .o_m0_arprot     (m_arprot[0]),
      .i_m0_rvalid     (m_rvalid[0]),
      .o_m0_rready     (m_rready[0]),
      .i_m0_rid        (m_rid[0]),
      .i_m0_rdata      (m_rdata[0]),
      .i_m0_rresp      (m_rresp[0]),
      .i_m0_rlast      (m_rlast[0]),
      .o_m1_awvalid    (m_awvalid[1]),
      .i_m1_awready    (m_awready[1]),
      .o_m1_awid       (m_awid[1]),
      .o_m1_awaddr     (m_awaddr[1]),
      .o_m1_awlen      (m_awlen[1]),
      .o_m1_awsize     (m_awsize[1]),
      .o_m1_awburst    (m_awburst[1]),
      .o_m1_awcache    (m_awcache[1]),
      .o_m1_awprot     (m_awprot[1]),
      .o_m1_wvalid     (m_wvalid[1]),
      .i_m1_wready     (m_wready[1]),
      .o_m1_wdata      (m_wdata[1]),
      .o_m1_wstrb      (m_wstrb[1]),
      .o_m1_wlast      (m_wlast[1]),
      .i_m1_bvalid     (m_bvalid[1]),
      .o_m1_bready     (m_bready[1]),
      .i_m1_bid        (m_bid[1]),
      .i_m1_bresp      (m_bresp[1]),
      .o_m1_arvalid    (m_arvalid[1]),
      .i_m1_arready    (m_arready[1]),
      .o_m1_arid       (m_arid[1]),
      .o_m1_araddr     (m_araddr[1]),
      .o_m1_arlen      (m_arlen[1]),
      .o_m1_arsize     (m_arsize[1]),
      .o_m1_arburst    (m_arburst[1]),
      .o_m1_arcache    (m_arcache[1]),
      .o_m1_arprot     (m_arprot[1]),
      .i_m1_rvalid     (m_rvalid[1]),
      .o_m1_rready     (m_rready[1]),
      .i_m1_rid        (m_rid[1]),
      .i_m1_rdata      (m_rdata[1]),
      .i_m1_rresp      (m_rresp[1]),
      .i_m1_rlast      (m_rlast[1]),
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
      .i_key_valid     (key_valid),
      .o_key_ready     (key_ready),
      .i_key_id        (key_id),
      .i_key_tree      (key_tree),
      .i_key_value     (key_value),
      .i_qreq_n        (qreq_n),
      .o_qaccept_n     (qaccept_n),
      .o_qdeny         (qdeny),
      .o_qactive       (qactive),
      .o_irq           (irq),
      .i_test_en       (1'b0)
  );

  tb_axi_master u_master (
      .i_clk    (clk),
      .i_rst_n  (master_rst_n),
      .i_cycle  (cycle),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_awid   (s_awid),
      .o_awaddr (s_awaddr),
      .o_awlen  (s_awlen),
      .o_awsize (s_awsize),
      .o_awburst(s_awburst),
      .o_awlock (s_awlock),
      .o_awuser (s_awuser),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .o_wlast  (s_wlast),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .i_bid    (s_bid),
      .i_bresp  (s_bresp),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .o_arid   (s_arid),
      .o_araddr (s_araddr),
      .o_arlen  (s_arlen),
      .o_arsize (s_arsize),
      .o_arburst(s_arburst),
      .o_arlock (s_arlock),
      .o_aruser (s_aruser),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready),
      .i_rid    (s_rid),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rlast  (s_rlast)
  );

  // One memory model per channel over one image
  dram_image image = new();

  initial begin
    u_dram0.image = image;
    u_dram1.image = image;
  end

  tb_dram #(
      .ID_W   (M_ID_W),
      .CHANNEL(1'b0)
  ) u_dram0 (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_cycle  (cycle),
      .i_two    (chan_two),
      .i_granule(chan_granule),
      .i_awvalid(m_awvalid[0]),
      .o_awready(m_awready[0]),
      .i_awid   (m_awid[0]),
      .i_awaddr (m_awaddr[0]),
      .i_awlen  (m_awlen[0]),
      .i_awsize (m_awsize[0]),
      .i_awburst(m_awburst[0]),
      .i_wvalid (m_wvalid[0]),
      .o_wready (m_wready[0]),
      .i_wdata  (m_wdata[0]),
      .i_wstrb  (m_wstrb[0]),
      .i_wlast  (m_wlast[0]),
      .o_bvalid (m_bvalid[0]),
      .i_bready (m_bready[0]),
      .o_bid    (m_bid[0]),
      .o_bresp  (m_bresp[0]),
      .i_arvalid(m_arvalid[0]),
      .o_arready(m_arready[0]),
      .i_arid   (m_arid[0]),
      .i_araddr (m_araddr[0]),
      .i_arlen  (m_arlen[0]),
      .i_arsize (m_arsize[0]),
      .i_arburst(m_arburst[0]),
      .o_rvalid (m_rvalid[0]),
      .i_rready (m_rready[0]),
      .o_rid    (m_rid[0]),
      .o_rdata  (m_rdata[0]),
      .o_rresp  (m_rresp[0]),
      .o_rlast  (m_rlast[0])
  );

  tb_dram #(
      .ID_W   (M_ID_W),
      .CHANNEL(1'b1)
  ) u_dram1 (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_cycle  (cycle),
      .i_two    (chan_two),
      .i_granule(chan_granule),
      .i_awvalid(m_awvalid[1]),
      .o_awready(m_awready[1]),
      .i_awid   (m_awid[1]),
      .i_awaddr (m_awaddr[1]),
      .i_awlen  (m_awlen[1]),
      .i_awsize (m_awsize[1]),
      .i_awburst(m_awburst[1]),
      .i_wvalid (m_wvalid[1]),
      .o_wready (m_wready[1]),
      .i_wdata  (m_wdata[1]),
      .i_wstrb  (m_wstrb[1]),
      .i_wlast  (m_wlast[1]),
      .o_bvalid (m_bvalid[1]),
      .i_bready (m_bready[1]),
      .o_bid    (m_bid[1]),
      .o_bresp  (m_bresp[1]),
      .i_arvalid(m_arvalid[1]),
      .o_arready(m_arready[1]),
      .i_arid   (m_arid[1]),
      .i_araddr (m_araddr[1]),
      .i_arlen  (m_arlen[1]),
      .i_arsize (m_arsize[1]),
      .i_arburst(m_arburst[1]),
      .o_rvalid (m_rvalid[1]),
      .i_rready (m_rready[1]),
      .o_rid    (m_rid[1]),
      .o_rdata  (m_rdata[1]),
      .o_rresp  (m_rresp[1]),
      .o_rlast  (m_rlast[1])
  );

  // Handshake rules on every channel
  tb_handshake_check #(
      .NAME ("upstream AR"),
      .WIDTH(ID_W + ADDR_W + 8 + 3 + 2 + 1 + KEY_ID_W)
  ) u_check_s_ar (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (s_arvalid),
      .i_ready  (s_arready),
      .i_payload({s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_aruser})
  );

  tb_handshake_check #(
      .NAME ("upstream AW"),
      .WIDTH(ID_W + ADDR_W + 8 + 3 + 2 + 1 + KEY_ID_W)
  ) u_check_s_aw (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (s_awvalid),
      .i_ready  (s_awready),
      .i_payload({s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awuser})
  );

  tb_handshake_check #(
      .NAME ("upstream W"),
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_check_s_w (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (s_wvalid),
      .i_ready  (s_wready),
      .i_payload({s_wdata, s_wstrb, s_wlast})
  );

  tb_handshake_check #(
      .NAME ("upstream R"),
      .WIDTH(ID_W + DATA_W + 2 + 1)
  ) u_check_s_r (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (s_rvalid),
      .i_ready  (s_rready),
      .i_payload({s_rid, s_rdata, s_rresp, s_rlast})
  );

  tb_handshake_check #(
      .NAME ("upstream B"),
      .WIDTH(ID_W + 2)
  ) u_check_s_b (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (s_bvalid),
      .i_ready  (s_bready),
      .i_payload({s_bid, s_bresp})
  );

  tb_handshake_check #(
      .NAME ("key load"),
      .WIDTH(KEY_ID_W + 1 + KEY_W)
  ) u_check_key (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_valid  (key_valid),
      .i_ready  (key_ready),
      .i_payload({key_id, key_tree, key_value})
  );

  tb_apb_check u_check_apb (
      .i_clk    (clk),
      .i_rst_n  (dut_rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  // Port rules of each downstream port
  for (genvar c = 0; c < PORTS; c++) begin : g_port
    localparam string PORT = c == 0 ? "downstream 0" : "downstream 1";

    int unsigned hits[2] = '{0, 0};

    tb_handshake_check #(
        .NAME (c == 0 ? "downstream 0 AR" : "downstream 1 AR"),
        .WIDTH(M_ID_W + ADDR_W + 8 + 3 + 2 + 4 + 3)
    ) u_check_ar (
        .i_clk    (clk),
        .i_rst_n  (dut_rst_n),
        .i_valid  (m_arvalid[c]),
        .i_ready  (m_arready[c]),
        .i_payload({m_arid[c], m_araddr[c], m_arlen[c], m_arsize[c], m_arburst[c], m_arcache[c],
                    m_arprot[c]})
    );

    tb_handshake_check #(
        .NAME (c == 0 ? "downstream 0 AW" : "downstream 1 AW"),
        .WIDTH(M_ID_W + ADDR_W + 8 + 3 + 2 + 4 + 3)
    ) u_check_aw (
        .i_clk    (clk),
        .i_rst_n  (dut_rst_n),
        .i_valid  (m_awvalid[c]),
        .i_ready  (m_awready[c]),
        .i_payload({m_awid[c], m_awaddr[c], m_awlen[c], m_awsize[c], m_awburst[c], m_awcache[c],
                    m_awprot[c]})
    );

    tb_handshake_check #(
        .NAME (c == 0 ? "downstream 0 W" : "downstream 1 W"),
        .WIDTH(DATA_W + STRB_W + 1)
    ) u_check_w (
        .i_clk    (clk),
        .i_rst_n  (dut_rst_n),
        .i_valid  (m_wvalid[c]),
        .i_ready  (m_wready[c]),
        .i_payload({m_wdata[c], m_wstrb[c], m_wlast[c]})
    );

    tb_handshake_check #(
        .NAME (c == 0 ? "downstream 0 R" : "downstream 1 R"),
        .WIDTH(M_ID_W + DATA_W + 2 + 1)
    ) u_check_r (
        .i_clk    (clk),
        .i_rst_n  (dut_rst_n),
        .i_valid  (m_rvalid[c]),
        .i_ready  (m_rready[c]),
        .i_payload({m_rid[c], m_rdata[c], m_rresp[c], m_rlast[c]})
    );

    tb_handshake_check #(
        .NAME (c == 0 ? "downstream 0 B" : "downstream 1 B"),
        .WIDTH(M_ID_W + 2)
    ) u_check_b (
        .i_clk    (clk),
        .i_rst_n  (dut_rst_n),
        .i_valid  (m_bvalid[c]),
        .i_ready  (m_bready[c]),
        .i_payload({m_bid[c], m_bresp[c]})
    );

    // Downstream transfers are whole lines
    assert property (@(posedge clk) disable iff (!dut_rst_n)
                     m_arvalid[c] |-> m_arlen[c] == 8'd1 && m_arsize[c] == 3'd5 &&
                     m_arburst[c] == 2'b01 && m_araddr[c][5:0] == 6'd0 &&
                     m_arcache[c] == 4'b0011 && m_arprot[c] == 3'b000)
    else begin
      tb_errors++;
      hits[0]++;
      if (hits[0] <= REPORT_LIMIT)
        $error(
            "%s AR is not one line: addr %h len %0d size %0d burst %0d cache %h prot %h",
            PORT,
            m_araddr[c],
            m_arlen[c],
            m_arsize[c],
            m_arburst[c],
            m_arcache[c],
            m_arprot[c]
        );
    end

    assert property (@(posedge clk) disable iff (!dut_rst_n)
                     m_awvalid[c] |-> m_awlen[c] == 8'd1 && m_awsize[c] == 3'd5 &&
                     m_awburst[c] == 2'b01 && m_awaddr[c][5:0] == 6'd0 &&
                     m_awcache[c] == 4'b0011 && m_awprot[c] == 3'b000)
    else begin
      tb_errors++;
      hits[1]++;
      if (hits[1] <= REPORT_LIMIT)
        $error(
            "%s AW is not one line: addr %h len %0d size %0d burst %0d cache %h prot %h",
            PORT,
            m_awaddr[c],
            m_awlen[c],
            m_awsize[c],
            m_awburst[c],
            m_awcache[c],
            m_awprot[c]
        );
    end
  end

  // Port 1 never raises a request in one-channel mode, in reset either
  assert property (@(posedge clk) cycle > 1 && !chan_two |-> !(m_awvalid[1] || m_wvalid[1] ||
                                                                m_arvalid[1]))
  else begin
    tb_errors++;
    assert_hits[0]++;
    if (assert_hits[0] <= REPORT_LIMIT)
      $error("downstream 1 AWVALID %b WVALID %b ARVALID %b in one-channel mode", m_awvalid[1],
             m_wvalid[1], m_arvalid[1]);
  end

  // Downstream B is never refused, and R only for a cycle while the merge holds a beat, which
  // needs two channels. Port 1 keeps these rules in one-channel mode too.
  localparam int unsigned RREADY_LOW_LIMIT = 1;

  bit dut_rst_n_past = 1'b0;
  int unsigned rready_low_run[PORTS] = '{0, 0};
  int unsigned rready_low_longest[PORTS] = '{0, 0};
  int unsigned rready_low_cycles[PORTS] = '{0, 0};
  longint r_beats[PORTS] = '{0, 0};
  int unsigned ready_errors = 0;

  always @(posedge clk) begin
    for (int c = 0; c < PORTS; c++) begin
      if (dut_rst_n && m_rvalid[c] && m_rready[c]) r_beats[c]++;
      if (dut_rst_n && dut_rst_n_past) begin
        if (m_bready[c] !== 1'b1) begin
          tb_errors++;
          ready_errors++;
          if (ready_errors <= REPORT_LIMIT) $error("downstream %0d BREADY low outside reset", c);
        end
        if (m_rready[c] !== 1'b1) begin
          rready_low_run[c]++;
          rready_low_cycles[c]++;
          if (rready_low_run[c] > rready_low_longest[c]) rready_low_longest[c] = rready_low_run[c];
          if (!chan_two || rready_low_run[c] > RREADY_LOW_LIMIT) begin
            tb_errors++;
            ready_errors++;
            if (ready_errors <= REPORT_LIMIT)
              $error("downstream %0d RREADY low for %0d cycles in %s mode, limit %0d", c,
                     rready_low_run[c], chan_two ? "two-channel" : "one-channel",
                     chan_two ? RREADY_LOW_LIMIT : 0);
          end
        end else begin
          rready_low_run[c] = 0;
        end
      end else begin
        rready_low_run[c] = 0;
      end
    end
    dut_rst_n_past = dut_rst_n;
  end

  // Every valid and ready output is low from the second cycle of either reset
  assert property (@(posedge clk) cycle > 1 && !dut_rst_n && $past(
      !dut_rst_n
  ) |-> !(s_bvalid || s_rvalid || (|m_awvalid) || (|m_wvalid) || (|m_arvalid) || s_awready ||
          s_wready || s_arready || (|m_bready) || (|m_rready) || pready || key_ready || irq ||
          qdeny))
  else begin
    tb_errors++;
    assert_hits[3]++;
    if (assert_hits[3] <= REPORT_LIMIT) $error("an output is active in reset");
  end

  // Write data is taken only for accepted addresses
  int unsigned aw_accepted = 0;
  int unsigned w_last_accepted = 0;

  always @(posedge clk) begin
    if (!dut_rst_n) begin
      aw_accepted = 0;
      w_last_accepted = 0;
    end else begin
      if (s_awvalid && s_awready) aw_accepted++;
      if (s_wvalid && s_wready && s_wlast) w_last_accepted++;
    end
  end

  assert property (@(posedge clk) disable iff (!dut_rst_n)
                   s_wready |-> aw_accepted + 32'(s_awvalid && s_awready) > w_last_accepted)
  else begin
    tb_errors++;
    assert_hits[4]++;
    if (assert_hits[4] <= REPORT_LIMIT) $error("WREADY high with no accepted AW waiting for data");
  end

  // Both memory models together
  function automatic int unsigned dram_outstanding();
    return u_dram0.outstanding + u_dram1.outstanding;
  endfunction

  function automatic longint dram_last_progress();
    return u_dram0.last_progress > u_dram1.last_progress ? u_dram0.last_progress :
        u_dram1.last_progress;
  endfunction

  // Bytes moved on one channel, or on both with channel 2
  function automatic longint dram_bytes(input int unsigned channel, input bit meta,
                                        input bit write);
    longint bytes[PORTS];
    bytes[0] = meta ? (write ? u_dram0.meta_write_bytes : u_dram0.meta_read_bytes) :
        (write ? u_dram0.data_write_bytes : u_dram0.data_read_bytes);
    bytes[1] = meta ? (write ? u_dram1.meta_write_bytes : u_dram1.meta_read_bytes) :
        (write ? u_dram1.data_write_bytes : u_dram1.data_read_bytes);
    return channel >= PORTS ? bytes[0] + bytes[1] : bytes[channel];
  endfunction

  // Progress watchdog
  always @(posedge clk) begin
    longint progress;
    progress = tb_progress;
    if (u_master.last_progress > progress) progress = u_master.last_progress;
    if (dram_last_progress() > progress) progress = dram_last_progress();
    if (cycle - progress > longint'(watchdog_limit)) begin
      $error(
          "watchdog: no progress for %0d cycles, %0d upstream and %0d + %0d downstream transactions open",
          watchdog_limit, u_master.outstanding, u_dram0.outstanding, u_dram1.outstanding);
      finish_test(1'b1);
    end
  end

  // Open bursts and idle cycles as seen at the ports
  int unsigned reads_open = 0;
  int unsigned writes_open = 0;
  int unsigned idle_run = 0;
  int unsigned idle_longest = 0;
  bit gate_measuring = 1'b0;
  bit gate_failed = 1'b0;
  bit store_check = 1'b0;
  int unsigned store_writes = 0;
  logic port_busy;

  always @(posedge clk) begin
    if (!dut_rst_n) begin
      reads_open  = 0;
      writes_open = 0;
    end else begin
      if (s_arvalid && s_arready) reads_open++;
      if (s_rvalid && s_rready && s_rlast) reads_open--;
      if (s_awvalid && s_awready) writes_open++;
      if (s_bvalid && s_bready) writes_open--;
    end
  end

  assign port_busy = s_arvalid || s_awvalid || s_wvalid || key_valid || reads_open != 0 ||
      writes_open != 0 || dram_outstanding() != 0 || (|m_arvalid) || (|m_awvalid) || (|m_wvalid);

  // A cycle with traffic at the ports is never idle
  assert property (@(posedge clk) disable iff (!dut_rst_n) $past(
      dut_rst_n
  ) && port_busy |=> qactive)
  else begin
    tb_errors++;
    assert_hits[5]++;
    if (assert_hits[5] <= REPORT_LIMIT)
      $error("QACTIVE low after a cycle with traffic at the ports");
  end

`ifdef UME_TB_GATE_PATHS
  // Enables are high while either reset is asserted
  assert property (@(posedge clk) cycle > 1 && !dut_rst_n && $past(
      !dut_rst_n
  ) |-> &`UME_TB_AES_LANE_EN && `UME_TB_GHASH_EN && `UME_TB_WALKER_EN && `UME_TB_INIT_EN &&
      `UME_TB_REENC_EN && `UME_TB_TREE_TOP_EN && `UME_TB_CH1_EN)
  else begin
    tb_errors++;
    assert_hits[6]++;
    if (assert_hits[6] <= REPORT_LIMIT) $error("a clock-gate enable is low in reset");
  end

  // Channel 1 stays gated in one-channel mode
  assert property (@(posedge clk) cycle > 1 && dut_rst_n && !chan_two |-> !`UME_TB_CH1_EN)
  else begin
    tb_errors++;
    assert_hits[1]++;
    if (assert_hits[1] <= REPORT_LIMIT)
      $error("idle gating: channel 1 enable %b outside reset in one-channel mode", `UME_TB_CH1_EN);
  end

  // Channel 1 runs while its port shows a request or an open transaction
  assert property (@(posedge clk) disable iff (!dut_rst_n)
                   chan_two && (m_awvalid[1] || m_wvalid[1] || m_arvalid[1] ||
                                u_dram1.outstanding != 0) |-> `UME_TB_CH1_EN)
  else begin
    tb_errors++;
    assert_hits[2]++;
    if (assert_hits[2] <= REPORT_LIMIT)
      $error("idle gating: channel 1 enable low while port 1 has a request or an open transaction");
  end
`endif

  // Enables after 16 idle cycles, counted from QACTIVE
  always @(posedge clk) begin
    idle_run = dut_rst_n && !qactive ? idle_run + 1 : 0;
    if (gate_measuring && idle_run > idle_longest) idle_longest = idle_run;
`ifdef UME_TB_GATE_PATHS
    if (gate_measuring && idle_run > GATE_IDLE_LIMIT &&
        (`UME_TB_AES_EN || `UME_TB_GHASH_EN || `UME_TB_WALKER_EN || `UME_TB_INIT_EN ||
         `UME_TB_REENC_EN || `UME_TB_TREE_TOP_EN || `UME_TB_CH1_EN)) begin
      if (!gate_failed) begin
        $error(
            "idle gating: enables AES %b GHASH %b walker %b init %b re-encryption %b tree top %b channel 1 %b after %0d idle cycles, limit %0d",
            `UME_TB_AES_EN, `UME_TB_GHASH_EN, `UME_TB_WALKER_EN, `UME_TB_INIT_EN,
            `UME_TB_REENC_EN, `UME_TB_TREE_TOP_EN, `UME_TB_CH1_EN, idle_run, GATE_IDLE_LIMIT);
      end
      gate_failed = 1'b1;
    end
    if (gate_measuring && idle_run > GATE_IDLE_LIMIT && `UME_TB_STORE_WE) begin
      if (store_writes == 0) begin
        $error("idle gating: a cache tag, tree top or re-encryption line write after %0d idle cycles",
               idle_run);
      end
      store_writes++;
    end

    // Let the bound probes see the idle limit from the next edge, free of races
    store_check <= gate_measuring && idle_run > GATE_IDLE_LIMIT;
`endif
  end

`ifdef UME_TB_GATE_PATHS
  // Probe the write of every RAM wrapper
  bind ume_ram_1r1w tb_store_probe u_store_probe (
      .i_clk  (i_clk),
      .i_write(i_we)
  );
  bind ume_ram_1p tb_store_probe u_store_probe (
      .i_clk  (i_clk),
      .i_write(i_en && i_we)
  );
`endif

  // Once QACTIVE has shown an idle cycle, no work may start until an input arrives: a request,
  // write data, a key load, an APB access, a quiesce request or a reset. Inputs count for a few
  // cycles more, because APB and the Q-channel act later than the AXI ports.
  localparam longint WAKE_INPUT_CYCLES = 4;

  bit wake_check_on = 1'b0;
  bit wake_calm = 1'b0;
  bit wake_irq_past = 1'b0;
  longint wake_input_last = 0;
  longint wake_calm_since = -1;
  int unsigned wake_falls = 0;
  int unsigned wake_errors = 0;

  initial wake_check_on = $test$plusargs("qactive_wake_check");

  always @(posedge clk) begin
    if (!dut_rst_n || s_arvalid || s_awvalid || s_wvalid || key_valid || psel || !qreq_n) begin
      wake_input_last = cycle;
      wake_calm = 1'b0;
    end else if (wake_calm) begin
      if (qactive || (|m_arvalid) || (|m_awvalid) || (|m_wvalid) || (irq && !wake_irq_past)) begin
        wake_calm = 1'b0;
        if (wake_check_on) begin
          tb_errors++;
          wake_errors++;
          if (wake_errors <= REPORT_LIMIT)
            $error(
                "work started with no input: QACTIVE %b, downstream ARVALID %b AWVALID %b WVALID %b, IRQ %b, idle since cycle %0d, last input in cycle %0d",
                qactive, m_arvalid, m_awvalid, m_wvalid, irq, wake_calm_since, wake_input_last);
        end
      end
    end else if (!qactive && cycle > wake_input_last + WAKE_INPUT_CYCLES) begin
      wake_calm = 1'b1;
      wake_calm_since = cycle;
      wake_falls++;
    end
    wake_irq_past = irq;
  end

  // Finish with the verdict
  function automatic int unsigned assertion_failures();
    return u_check_s_ar.failures + u_check_s_aw.failures + u_check_s_w.failures +
        u_check_s_r.failures + u_check_s_b.failures + g_port[0].u_check_ar.failures +
        g_port[0].u_check_aw.failures + g_port[0].u_check_w.failures +
        g_port[0].u_check_r.failures + g_port[0].u_check_b.failures +
        g_port[1].u_check_ar.failures + g_port[1].u_check_aw.failures +
        g_port[1].u_check_w.failures + g_port[1].u_check_r.failures +
        g_port[1].u_check_b.failures + u_check_key.failures + u_check_apb.failures;
  endfunction

  task automatic finish_test(input bit aborted);
    int unsigned total;
    for (int c = 0; c < PORTS; c++) begin
      $display("[%0d] downstream %0d: %0d R beats, RREADY low in %0d cycles, longest run %0d",
               cycle, c, r_beats[c], rready_low_cycles[c], rready_low_longest[c]);
    end
    total = tb_errors + u_master.errors + u_dram0.errors + u_dram1.errors + assertion_failures() +
        (aborted ? 1 : 0);
    if (wake_check_on)
      $display("[%0d] wake check: QACTIVE fell %0d times with no input after it, %0d starts of work",
               cycle, wake_falls, wake_errors);
    $display("[%0d] %0d transactions issued, %0d completed, %0d errors", cycle, u_master.issued,
             u_master.completed, total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // APB transfers
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                              output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strobes : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    rdata  = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    tb_progress = cycle;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [3:0] strobes, input logic expected_error);
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    apb_transfer(1'b1, addr, data, strobes, rdata, slverr);
    if (slverr !== expected_error) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("APB write %h = %h: PSLVERR %b, expected %b", addr, data, slverr, expected_error);
    end
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          input logic expected_error);
    logic slverr;
    apb_transfer(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr !== expected_error) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("APB read %h: PSLVERR %b, expected %b", addr, slverr, expected_error);
    end
  endtask

  // Key load, held until taken
  task automatic load_key(input logic [KEY_ID_W-1:0] slot, input logic tree,
                          input logic [KEY_W-1:0] value);
    @(posedge clk);
    key_valid <= 1'b1;
    key_id <= slot;
    key_tree <= tree;
    key_value <= value;
    forever begin
      @(posedge clk);
      if (key_ready) break;
    end
    key_valid <= 1'b0;
    tb_progress = cycle;
  endtask

  // Scenario file
  int scenario;
  string scenario_name;
  axi_txn last_txn;
  axi_txn last_write;
  bit ordered_next = 1'b0;
  bit lock_race_on = 1'b0;
  axi_txn window_reads[$];

  function automatic string token();
    string word;
    if ($fscanf(scenario, "%s", word) != 1) return "";
    return word;
  endfunction

  function automatic logic [511:0] number();
    logic [511:0] value;
    if ($fscanf(scenario, "%h", value) != 1) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5) $error("scenario %s: number expected", scenario_name);
      return '0;
    end
    return value;
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) begin
      @(posedge clk);
      tb_progress = cycle;
    end
  endtask

  task automatic wait_all();
    while (u_master.outstanding != 0) @(posedge clk);
  endtask

  task automatic wait_accept(input axi_txn txn);
    while (txn != null && !txn.accepted && master_rst_n) @(posedge clk);
  endtask

  task automatic send(input axi_txn txn);
    if (ordered_next) wait_accept(last_txn);
    ordered_next = 1'b0;
    race_mark(txn);
    txn.lock_race = lock_race_on;
    u_master.send(txn);
    last_txn = txn;
    if (txn.write) last_write = txn;
    else window_reads.push_back(txn);
  endtask

  // Read or write burst with its beats from the file, a racing read with both outcomes
  task automatic burst(input bit write, input bit race);
    axi_txn txn = new();
    txn.write = write;
    txn.id = 6'(number());
    txn.addr = 40'(number());
    txn.len = 8'(number());
    txn.size = 3'(number());
    txn.burst = 2'(number());
    txn.user = 6'(number());
    txn.lock = 1'(number());
    if (write) txn.resp.push_back(2'(number()));
    for (int n = 0; n <= int'(txn.len); n++) begin
      txn.data.push_back(beat_t'(number()));
      txn.lanes.push_back(lanes_t'(number()));
      if (!write) txn.resp.push_back(2'(number()));
    end
    if (race) begin
      txn.race_write = last_write;
      for (int n = 0; n <= int'(txn.len); n++) begin
        txn.old_data.push_back(beat_t'(number()));
        txn.old_resp.push_back(2'(number()));
      end
    end
    send(txn);
  endtask

  // Full-size INCR bursts at a fixed stride, data from a pattern
  task automatic stream();
    bit write;
    int unsigned ids;
    logic [39:0] addr;
    int unsigned lines;
    int unsigned beats;
    logic [5:0] user;
    bit zero;
    logic [31:0] seed;
    logic [1:0] resp;
    logic [39:0] stride;
    int unsigned total;
    int unsigned sent;
    write = 1'(number());
    ids = int'(number());
    addr = 40'(number());
    lines = int'(number());
    beats = int'(number());
    user = 6'(number());
    zero = 1'(number());
    seed = 32'(number());
    resp = 2'(number());
    stride = 40'(number());
    total = lines * 2;
    sent = 0;
    while (sent < total) begin
      axi_txn txn = new();
      int unsigned count;
      count = total - sent < beats ? total - sent : beats;
      txn.write = write;
      txn.id = 6'((sent / beats) % ids);
      txn.addr = addr + 40'(sent / beats) * stride;
      txn.len = 8'(count - 1);
      txn.size = 3'd5;
      txn.burst = 2'b01;
      txn.user = user;
      txn.lock = 1'b0;
      if (write) txn.resp.push_back(resp);
      for (int n = 0; n < int'(count); n++) begin
        txn.data.push_back(zero ? '0 : pattern_beat(txn.addr + 40'(32 * n), seed));
        txn.lanes.push_back('1);
        if (!write) txn.resp.push_back(resp);
      end
      send(txn);
      sent += count;
    end
  endtask

  // Cold, warm or both resets at once, in the middle of whatever runs
  // Resets change on the falling edge, away from the edge that samples them
  task automatic reset_assert(input bit cold, input bit warm);
    @(negedge clk);
    if (cold) rst_n = 1'b0;
    if (warm) warm_rst_n = 1'b0;
    master_rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    key_valid = 1'b0;
    @(posedge clk);
    u_master.flush();
    last_txn   = null;
    last_write = null;
  endtask

  // The drivers leave reset a cycle ahead, so that queued requests meet the first cycle after it
  task automatic reset_release(input bit side_ports, input logic [KEY_ID_W-1:0] slot,
                               input logic [KEY_W-1:0] value);
    logic [APB_DATA_W-1:0] id;
    @(negedge clk);
    master_rst_n = 1'b1;
    if (side_ports) begin
      fork
        apb_read(REG_ID, id, 1'b0);
        load_key(slot, 1'b0, value);
      join_none
    end
    @(negedge clk);
    if (!rst_n) begin
      if (chan_two)
        $display("[%0d] cold reset ends with two channels at a %0d-byte granule", cycle,
                 128 << chan_granule);
      else $display("[%0d] cold reset ends with one channel", cycle);
    end
    rst_n = 1'b1;
    warm_rst_n = 1'b1;
    if (side_ports) begin
      wait fork;
      if (id !== ID_VALUE) begin
        tb_errors++;
        $error("APB read of ID in the first cycle after reset: %h", id);
      end
    end
    tb_progress = cycle;
  endtask

  // Place an APB read against the end of a reset
  // Cycles count from the last cycle of the reset (0), and the setup phase falls in cycle `at`. The
  // resets and the APB pins change on the falling edge.
  task automatic apb_reset_timed(input logic [1:0] which, input int unsigned at,
                                 input logic [APB_ADDR_W-1:0] addr,
                                 input logic [APB_DATA_W-1:0] expected, input int unsigned waits);
    int unsigned seen = 0;
    logic [APB_DATA_W-1:0] data;
    logic slverr;
    reset_assert(which[0], which[1]);
    repeat (2) @(posedge clk);
    for (int unsigned c = 0;; c++) begin
      @(negedge clk);
      if (c == 1) begin
        rst_n = 1'b1;
        warm_rst_n = 1'b1;
        master_rst_n = 1'b1;
      end
      if (c == at) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = addr;
        pwdata = '0;
        pstrb = 4'h0;
      end else if (c > at) begin
        penable = 1'b1;
      end
      @(posedge clk);
      if (c > at) begin
        if (pready === 1'b1) begin
          data   = prdata;
          slverr = pslverr;
          break;
        end
        seen++;
      end
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    $display("[%0d] APB read %h set up in cycle %0d of the reset end: %0d wait states", cycle,
             addr, at, seen);
    if (seen != waits || data !== expected || slverr !== 1'b0) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("APB read %h set up in cycle %0d: %0d waits, %h, PSLVERR %b, expected %0d waits, %h",
               addr, at, seen, data, slverr, waits, expected);
    end
    tb_progress = cycle;
  endtask

  task automatic quiesce(input bit expect_grant);
    @(posedge clk);
    qreq_n <= 1'b0;
    forever begin
      @(posedge clk);
      if (!qaccept_n || qdeny) break;
    end
    if (!qaccept_n !== expect_grant) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error(
            "quiesce %s, expected %s", qdeny ? "denied" : "granted", expect_grant ? "grant" : "deny"
        );
    end else begin
      $display("[%0d] quiesce %s", cycle, qdeny ? "denied" : "granted");
    end
    qreq_n <= 1'b1;
    forever begin
      @(posedge clk);
      if (qaccept_n && !qdeny) break;
    end
    tb_progress = cycle;
  endtask

  // Q-channel request held across scenario steps, and checks of the side pins
  localparam int unsigned Q_SYNC_CYCLES = 4;

  task automatic q_request(input bit expect_grant);
    int unsigned waited = 0;
    bit key_ready_seen = 1'b0;
    @(posedge clk);
    qreq_n <= 1'b0;
    forever begin
      @(posedge clk);
      waited++;
      // Allow the synchronizer before the key port must close
      if (waited > Q_SYNC_CYCLES && key_ready) key_ready_seen = 1'b1;
      if (!qaccept_n || qdeny) break;
    end
    $display("[%0d] quiesce %s after %0d cycles", cycle, qdeny ? "denied" : "granted", waited);
    if (!qaccept_n !== expect_grant) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("quiesce %s, expected %s", qdeny ? "denied" : "granted",
               expect_grant ? "grant" : "deny");
    end
    if (!qaccept_n && qdeny) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5) $error("QACCEPTn and QDENY asserted together");
    end
    if (!qaccept_n && u_master.outstanding != u_master.unaccepted) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("quiesce granted with %0d accepted bursts still open",
               u_master.outstanding - u_master.unaccepted);
    end
    if (!qaccept_n && key_ready_seen) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("key port ready while the quiesce request was pending");
    end
    tb_progress = cycle;
  endtask

  task automatic q_release();
    @(posedge clk);
    qreq_n <= 1'b1;
    forever begin
      @(posedge clk);
      if (qaccept_n && !qdeny) break;
    end
    $display("[%0d] quiesce released", cycle);
    tb_progress = cycle;
  endtask

  task automatic pin_check(input string name, input logic value, input logic expected);
    if (value !== expected) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5) $error("%s is %b, expected %b", name, value, expected);
    end
  endtask

  // Metadata lines counted by the engine against those the memory saw
  task automatic stat_meta_check(input longint min_reads, input longint min_writes);
    logic [APB_DATA_W-1:0] reads;
    logic [APB_DATA_W-1:0] writes;
    longint seen_reads;
    longint seen_writes;
    apb_read(REG_STAT_BASE + APB_ADDR_W'(4 * STAT_META_RD_LINES), reads, 1'b0);
    apb_read(REG_STAT_BASE + APB_ADDR_W'(4 * STAT_META_WR_LINES), writes, 1'b0);
    seen_reads  = dram_bytes(PORTS, 1'b1, 1'b0) / 64;
    seen_writes = dram_bytes(PORTS, 1'b1, 1'b1) / 64;
    $display("[%0d] metadata lines: %0d read and %0d written, memory saw %0d and %0d", cycle,
             reads, writes, seen_reads, seen_writes);
    if (longint'(reads) != seen_reads || longint'(writes) != seen_writes ||
        longint'(reads) < min_reads || longint'(writes) < min_writes) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("metadata statistics differ from the memory or are below %0d reads and %0d writes",
               min_reads, min_writes);
    end
  endtask

  // Writes whose key depends on their acceptance against the last key handshake
  longint key_cycle = -1;
  axi_txn key_marked[$];

  always @(posedge clk) if (key_valid && key_ready) key_cycle = cycle;

  task automatic key_race_expect(input logic [39:0] addr, input line_data_t earlier,
                                 input line_data_t later);
    axi_txn txn;
    line_data_t expected;
    if (key_marked.size() == 0) begin
      tb_errors++;
      $error("no write marked for the key handshake");
      return;
    end
    txn = key_marked.pop_front();
    expected = txn.accepted && txn.accept_cycle < key_cycle ? earlier : later;
    $display("[%0d] write %0d accepted in cycle %0d, key handshake in cycle %0d, so the %s key",
             cycle, txn.number, txn.accept_cycle, key_cycle,
             expected === earlier ? "earlier" : "later");
    if (image.peek(addr) !== expected) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("DRAM line %h: %h, expected %h", addr, image.peek(addr), expected);
    end
  endtask

  task automatic side_op(input string op);
    case (op)
      "q_request": q_request(1'(number()));
      "q_release": q_release();
      "q_pins": begin
        logic accept_n;
        accept_n = 1'(number());
        pin_check("QACCEPTn", qaccept_n, accept_n);
        pin_check("QDENY", qdeny, 1'(number()));
      end
      "qactive": pin_check("QACTIVE", qactive, 1'(number()));
      "key_ready": pin_check("key port ready", key_ready, 1'(number()));
      "unaccepted": begin
        int unsigned expected;
        expected = int'(number());
        if (u_master.unaccepted != expected) begin
          tb_errors++;
          if (tb_errors <= REPORT_LIMIT * 5)
            $error("%0d bursts wait for their address handshake, expected %0d",
                   u_master.unaccepted, expected);
        end
      end
      "stat_meta_check": begin
        longint min_reads;
        min_reads = longint'(number());
        stat_meta_check(min_reads, longint'(number()));
      end
      "key_mark": key_marked.push_back(last_write);
      "dram_expect_key": begin
        logic [39:0] addr;
        line_data_t earlier;
        addr    = 40'(number());
        earlier = line_data_t'(number());
        key_race_expect(addr, earlier, line_data_t'(number()));
      end
      default: ;
    endcase
  endtask

  // Throughput over the read beats between thr_begin and thr_end
  task automatic throughput_check(input int unsigned min_permille);
    longint cycles;
    real beats_per_cycle;
    wait_all();
    cycles = u_master.last_read_beat - u_master.first_read_beat + 1;
    if (u_master.read_beats == 0 || cycles <= 0) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5) $error("throughput: no read beats measured");
      return;
    end
    beats_per_cycle = real'(u_master.read_beats) / real'(cycles);
    $display(
        "[%0d] throughput: %0d beats in %0d cycles, %0.3f beats per cycle (%0.2f GB/s at 384 MHz), required %0.3f",
        cycle, u_master.read_beats, cycles, beats_per_cycle, beats_per_cycle * BEAT_BYTES * 0.384,
        real'(min_permille) / 1000.0);
    if (beats_per_cycle * 1000.0 < real'(min_permille)) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5) $error("throughput below the requirement");
    end
  endtask

  // Last DRAM beat to first response beat of each read since lat_begin
  task automatic latency_check(input int unsigned max_cycles);
    longint worst = -1;
    wait_all();
    foreach (window_reads[i]) begin
      axi_txn txn;
      longint dram_beat;
      txn = window_reads[i];
      if (!image.last_beat_cycle.exists(txn.addr[39:6])) begin
        tb_errors++;
        if (tb_errors <= REPORT_LIMIT * 5)
          $error("latency: read %0d at %h made no DRAM read", txn.number, txn.addr);
        continue;
      end
      dram_beat = image.last_beat_cycle[txn.addr[39:6]];
      if (dram_beat < txn.issue_cycle) begin
        tb_errors++;
        if (tb_errors <= REPORT_LIMIT * 5)
          $error("latency: read %0d at %h was not served from DRAM", txn.number, txn.addr);
        continue;
      end
      $display(
          "[%0d] latency: read %0d at %h, %0d cycles from last DRAM beat to first response beat",
          cycle, txn.number, txn.addr, txn.first_cycle - dram_beat);
      if (txn.first_cycle - dram_beat > worst) worst = txn.first_cycle - dram_beat;
    end
    $display("[%0d] latency: worst %0d cycles, limit %0d", cycle, worst, max_cycles);
    if (worst < 0 || worst > longint'(max_cycles)) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("read latency above the requirement or not measured");
    end
  endtask

  task automatic traffic_check(input bit write, input int unsigned limit_pct);
    longint data_bytes;
    longint meta_bytes;
    real percent;
    data_bytes = dram_bytes(PORTS, 1'b0, write);
    meta_bytes = dram_bytes(PORTS, 1'b1, 1'b0) + dram_bytes(PORTS, 1'b1, 1'b1);
    percent = data_bytes == 0 ? 100.0 : 100.0 * real'(meta_bytes) / real'(data_bytes);
    $display(
        "[%0d] metadata traffic: %0d data bytes %s, metadata %0d read and %0d written, %0.2f%%, limit %0d%%",
        cycle, data_bytes, write ? "written" : "read", dram_bytes(PORTS, 1'b1, 1'b0),
        dram_bytes(PORTS, 1'b1, 1'b1), percent, limit_pct);
    if (data_bytes == 0 || percent > real'(limit_pct)) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error("metadata traffic above the requirement or not measured");
    end
  endtask

  task automatic gate_check(input int unsigned cycles);
    gate_failed = 1'b0;
    store_writes = 0;
    idle_longest = 0;
    gate_measuring = 1'b1;
    wait_cycles(cycles);
    gate_measuring = 1'b0;
    $display(
        "[%0d] idle gating: longest idle run %0d cycles, enables %s and %0d storage writes after %0d, limit %0d",
        cycle, idle_longest, gate_failed ? "still high" : "low", store_writes, GATE_IDLE_LIMIT,
        GATE_IDLE_LIMIT);
    if (store_writes != 0) tb_errors++;
    if (idle_longest <= GATE_IDLE_LIMIT) begin
      tb_errors++;
      if (tb_errors <= REPORT_LIMIT * 5)
        $error(
            "idle gating: QACTIVE never showed %0d idle cycles, so the enables were not measured",
            GATE_IDLE_LIMIT
        );
    end
    if (gate_failed) tb_errors++;
`ifndef UME_TB_GATE_PATHS
    tb_errors++;
    if (tb_errors <= REPORT_LIMIT * 5)
      $error(
          "idle gating: the clock-gate and storage write enables are not named, so they cannot be probed"
      );
`endif
  endtask

  // Last W beat to B of each single-line write since wlat_begin, split at the memory
  task automatic write_latency_report();
    longint sum[3] = '{0, 0, 0};
    longint low[3] = '{-1, -1, -1};
    longint high[3] = '{0, 0, 0};
    int unsigned count = 0;
    wait_all();
    foreach (u_master.history[i]) begin
      axi_txn txn;
      logic [33:0] line;
      longint w_last, part[3];
      txn = u_master.history[i];
      if (!txn.write) continue;
      line = txn.addr[39:6];
      w_last = u_master.w_last_cycle[txn.number];
      if (!image.write_commit_cycle.exists(line) || image.write_commit_cycle[line] < w_last ||
          !image.write_b_cycle.exists(line)) begin
        tb_errors++;
        if (tb_errors <= REPORT_LIMIT * 5)
          $error("write latency: write %0d at %h made no DRAM write", txn.number, txn.addr);
        continue;
      end

      // Split into engine, memory and return
      part[0] = image.write_commit_cycle[line] - w_last;
      part[1] = image.write_b_cycle[line] - image.write_commit_cycle[line];
      part[2] = u_master.done_cycle[txn.number] - image.write_b_cycle[line];
      $display("[%0d] write latency: write %0d at %h, %0d cycles (%0d to DRAM, %0d in DRAM, %0d back)",
               cycle, txn.number, txn.addr, part[0] + part[1] + part[2], part[0], part[1], part[2]);
      for (int k = 0; k < 3; k++) begin
        sum[k] += part[k];
        if (low[k] < 0 || part[k] < low[k]) low[k] = part[k];
        if (part[k] > high[k]) high[k] = part[k];
      end
      count++;
    end
    if (count == 0) begin
      tb_errors++;
      $error("write latency: no writes measured");
      return;
    end
    $display("[%0d] write latency over %0d writes, last W beat to B: mean %0d, from %0d to %0d cycles",
             cycle, count, (sum[0] + sum[1] + sum[2]) / count, low[0] + low[1] + low[2],
             high[0] + high[1] + high[2]);
    $display("[%0d] write latency parts: last W beat to DRAM write %0d to %0d, DRAM %0d to %0d, DRAM B to B %0d to %0d",
             cycle, low[0], high[0], low[1], high[1], low[2], high[2]);
  endtask

  // Memory models that the setting operations address, both with 2
  int unsigned dram_select = PORTS;

  function automatic bit dram_selected(input int unsigned channel);
    return dram_select >= PORTS || dram_select == channel;
  endfunction

  function automatic string dram_selection();
    return dram_select >= PORTS ? "both channels" : $sformatf("channel %0d", dram_select);
  endfunction

  // Check the channel function against the worked examples of the specification
  function automatic void channel_examples();
    logic [39:0] addresses[10] = '{
        40'h0, 40'h80, 40'h100, 40'h180, 40'h200, 40'h8000, 40'h8080, 40'h1_0000, 40'h100_0080,
        40'h80_0000_0100
    };
    // Channels at 512 B, 256 B and 128 B
    logic [2:0] channels[10] = '{
        3'b000, 3'b001, 3'b010, 3'b011, 3'b100, 3'b001, 3'b000, 3'b010, 3'b011, 3'b010
    };
    foreach (addresses[i]) begin
      for (int g = 0; g < 3; g++) begin
        if (channel_of(addresses[i], 1'b1, 2'(g)) !== channels[i][g] ||
            channel_of(addresses[i], 1'b0, 2'(g)) !== 1'b0) begin
          tb_errors++;
          $error("channel of %h at granule code %0d differs from the worked example", addresses[i],
                 g);
        end
      end
    end
  endfunction

  // Drive the straps, which take effect at the next cold reset
  function automatic void strap_drive(input int unsigned channels, input int unsigned granule);
    if (channels < 1 || channels > PORTS || granule > 3) begin
      tb_errors++;
      $error("straps: %0d channels and granule code %0d are not a setting", channels, granule);
      return;
    end
    strap_channels = channels == 2;
    strap_granule  = 2'(granule);
  endfunction

  // Lines of one channel since count_clear, and its share of both
  task automatic channel_traffic();
    longint lines[PORTS];
    longint total;
    total = 0;
    for (int c = 0; c < PORTS; c++) begin
      lines[c] = (dram_bytes(c, 1'b0, 1'b0) + dram_bytes(c, 1'b0, 1'b1) +
                  dram_bytes(c, 1'b1, 1'b0) + dram_bytes(c, 1'b1, 1'b1)) / 64;
      total += lines[c];
    end
    for (int c = 0; c < PORTS; c++) begin
      $display(
          "[%0d] channel %0d: data lines %0d read and %0d written, metadata lines %0d read and %0d written, %0.1f%% of %0d lines",
          cycle, c, dram_bytes(c, 1'b0, 1'b0) / 64, dram_bytes(c, 1'b0, 1'b1) / 64,
          dram_bytes(c, 1'b1, 1'b0) / 64, dram_bytes(c, 1'b1, 1'b1) / 64,
          total == 0 ? 0.0 : 100.0 * real'(lines[c]) / real'(total), total);
    end
  endtask

  task automatic channel_check(input int unsigned channel, input longint min_reads,
                               input longint min_writes);
    longint reads;
    longint writes;
    if (channel >= PORTS) begin
      tb_errors++;
      $error("chan_check: no channel %0d", channel);
      return;
    end
    reads  = (dram_bytes(channel, 1'b0, 1'b0) + dram_bytes(channel, 1'b1, 1'b0)) / 64;
    writes = (dram_bytes(channel, 1'b0, 1'b1) + dram_bytes(channel, 1'b1, 1'b1)) / 64;
    $display("[%0d] channel %0d: %0d reads and %0d writes, at least %0d and %0d expected", cycle,
             channel, reads, writes, min_reads, min_writes);
    if (reads < min_reads || writes < min_writes) begin
      tb_errors++;
      $error("channel %0d carried too few lines", channel);
    end
  endtask

  task automatic channel_op(input string op);
    case (op)
      "dram_chan": begin
        dram_select = int'(number());
        if (dram_select > PORTS) begin
          tb_errors++;
          $error("dram_chan %0d: channel 0, 1 or 2 expected", dram_select);
          dram_select = PORTS;
        end
      end
      "dram_rate": begin
        int unsigned beats;
        int unsigned window;
        beats  = int'(number());
        window = int'(number());
        if (dram_selected(0)) u_dram0.set_rate(beats, window);
        if (dram_selected(1)) u_dram1.set_rate(beats, window);
        if (beats == 0 || window == 0)
          $display("[%0d] DRAM rate limit off on %s", cycle, dram_selection());
        else
          $display("[%0d] DRAM rate limit on %s: %0d R beats in %0d cycles", cycle,
                   dram_selection(), beats, window);
      end
      "straps": begin
        int unsigned channels;
        int unsigned granule;
        channels = int'(number());
        granule  = int'(number());
        strap_drive(channels, granule);
        $display("[%0d] straps: %s, granule code %0d, taken at the next cold reset", cycle,
                 channels == 2 ? "two channels" : "one channel", granule);
      end
      "chan_traffic": channel_traffic();
      "chan_check": begin
        int unsigned channel;
        longint min_reads;
        channel   = int'(number());
        min_reads = longint'(number());
        channel_check(channel, min_reads, longint'(number()));
      end
      default: ;
    endcase
  endtask

  // Initialization refusal race
  localparam int RACE_BIAS = 16;
  localparam int RACE_FIRST = -8;
  localparam int RACE_LAST = 0;
  localparam longint RACE_LIMIT = 20000;

  bit race_next = 1'b0;
  int race_next_offset = 0;
  axi_txn race_txns[$];
  longint race_lag = -1;
  bit race_armed = 1'b0;
  longint race_fall = -1;
  longint race_poll_setup[$];
  logic race_poll_busy[$];
  int unsigned race_read_hits[int];
  int unsigned race_write_hits[int];
  int unsigned race_read_wrong[int];
  int unsigned race_write_wrong[int];

  // Take the first cycle of the interrupt, which rises as INIT_BUSY falls
  always @(posedge clk) begin
    if (race_armed && irq === 1'b1 && race_fall < 0) race_fall = cycle;
  end

  // Hold back the next burst for its planned offset
  function automatic void race_mark(input axi_txn txn);
    if (!race_next) return;
    race_next = 1'b0;
    txn.deferred = 1'b1;
    txn.race_offset = race_next_offset;
    race_txns.push_back(txn);
  endfunction

  // Read STATUS back to back until a few cycles after the interrupt
  task automatic race_poll(input longint start);
    longint setup;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_STATUS;
    pwdata <= '0;
    pstrb <= 4'h0;
    forever begin
      setup = cycle + 1;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      if (pready !== 1'b1) begin
        tb_errors++;
        $error("race: PREADY low in the access phase of a STATUS read");
      end
      race_poll_setup.push_back(setup);
      race_poll_busy.push_back(prdata[ST_INIT_BUSY]);
      penable <= 1'b0;
      if (race_fall >= 0 && cycle > race_fall + 6 || cycle - start > RACE_LIMIT) begin
        psel <= 1'b0;
        break;
      end
    end
    tb_progress = cycle;
  endtask

  // Release the held response, place the bursts around the fall of INIT_BUSY and check offsets
  task automatic init_race(input logic [39:0] held, input longint quiet);
    longint start;
    longint release_at;
    longint lag;
    longint b_cycle;
    int first_offset;

    // Wait until the held write is the only transaction left
    start = cycle;
    while (!(u_dram0.b_held_pending() || u_dram1.b_held_pending()) || dram_outstanding() != 1 ||
           cycle - dram_last_progress() < quiet) begin
      @(posedge clk);
      if (cycle - start > RACE_LIMIT) begin
        tb_errors++;
        $error("race: the write of %h was not the last one left after %0d cycles", held,
               RACE_LIMIT);
        return;
      end
    end
    tb_progress = cycle;
    $display("[%0d] race: initialization writes done except %h, held for %0d cycles", cycle,
             held, cycle - start);

    // Plan the release so that the earliest burst can still be presented in time
    first_offset = 0;
    foreach (race_txns[i]) begin
      if (race_txns[i].race_offset < first_offset) first_offset = race_txns[i].race_offset;
    end
    if (race_lag < 0 && race_txns.size() != 0) begin
      tb_errors++;
      $error("race: bursts planned before the lag from the response to the interrupt is known");
    end
    release_at = cycle + 4;
    if (race_lag >= 0 && release_at + race_lag + first_offset < cycle + 3) begin
      release_at = cycle + 3 - race_lag - first_offset;
    end
    if (irq !== 1'b0) begin
      tb_errors++;
      $error("race: interrupt already high before the release");
    end
    race_fall = -1;
    race_armed = 1'b1;
    image.b_release_cycle = release_at;
    foreach (race_txns[i]) begin
      race_txns[i].not_before = release_at + race_lag + race_txns[i].race_offset - 1;
      race_txns[i].deferred = 1'b0;
    end
    $display("[%0d] race: response released in cycle %0d, INIT_BUSY expected to fall in cycle %0d",
             cycle, release_at, race_lag < 0 ? -1 : release_at + race_lag);
    race_poll(start);
    race_armed = 1'b0;
    image.b_hold = 1'b0;
    if (race_fall < 0) begin
      tb_errors++;
      $error("race: no interrupt within %0d cycles", RACE_LIMIT);
      race_txns.delete();
      return;
    end

    // Measure the lag from the response to the fall
    b_cycle = image.write_b_cycle.exists(held[39:6]) ? image.write_b_cycle[held[39:6]] : -1;
    if (b_cycle != release_at) begin
      tb_errors++;
      $error("race: held response in cycle %0d, planned for %0d", b_cycle, release_at);
    end
    lag = race_fall - b_cycle;
    $display("[%0d] race: INIT_BUSY fell in cycle %0d, %0d cycles after the last write response",
             cycle, race_fall, lag);
    if (race_lag < 0) race_lag = lag;
    else if (lag != race_lag) $display("[%0d] race: lag %0d differs from %0d", cycle, lag, race_lag);

    // Check STATUS reads against the interrupt
    foreach (race_poll_setup[i]) begin
      if (race_poll_busy[i] !== (race_poll_setup[i] < race_fall)) begin
        tb_errors++;
        $error("race: STATUS read set up in cycle %0d reads INIT_BUSY %b, interrupt rose in cycle %0d",
               race_poll_setup[i], race_poll_busy[i], race_fall);
      end
    end
    $display("[%0d] race: %0d STATUS reads agree with the interrupt", cycle, race_poll_setup.size());
    race_poll_setup.delete();
    race_poll_busy.delete();

    race_check(race_fall, 1'b1);
  endtask

  // Compare each acceptance with its plan, and each response with the outcome of its offset
  task automatic race_check(input longint reference, input bit fall);
    int unsigned slips;
    slips = 0;
    while (u_master.unaccepted != 0) @(posedge clk);
    foreach (race_txns[i]) begin
      axi_txn txn;
      int offset;
      bit refused;
      txn = race_txns[i];
      offset = int'(txn.accept_cycle - reference);
      refused = fall ? txn.race_offset < 0 : txn.race_offset >= 0;
      $display("[%0d] race: %s %0d at %h accepted in cycle %0d, offset %0d, planned %0d, %s",
               cycle, txn.write ? "write" : "read", txn.number, txn.addr, txn.accept_cycle,
               offset, txn.race_offset, refused ? "refused" : "served");
      if (offset != txn.race_offset) slips++;

      // A slip that keeps the side of the edge keeps the outcome
      if ((offset < 0) != (txn.race_offset < 0)) begin
        tb_errors++;
        $error("race: %s %0d accepted at offset %0d, planned %0d, across the edge",
               txn.write ? "write" : "read", txn.number, offset, txn.race_offset);
      end
      if (fall && txn.write) race_write_hits[offset]++;
      if (fall && !txn.write) race_read_hits[offset]++;
    end
    $display("[%0d] race: %0d bursts, %0d off their planned cycle", cycle, race_txns.size(), slips);

    // Print each response against the specification's outcome
    wait_all();
    foreach (race_txns[i]) begin
      axi_txn txn;
      bit refused;
      txn = race_txns[i];
      refused = fall ? txn.race_offset < 0 : txn.race_offset >= 0;
      $display("[%0d] race: offset %0d %s at %h answered %s, expected %s%s", cycle,
               int'(txn.accept_cycle - reference), txn.write ? "write" : "read", txn.addr,
               txn.seen_resp == 2'b00 ? "OKAY" : "SLVERR", refused ? "SLVERR" : "OKAY",
               txn.mismatch ? ", MISMATCH" : "");
      if (fall && txn.mismatch) begin
        if (txn.write) race_write_wrong[int'(txn.accept_cycle - reference)]++;
        else race_read_wrong[int'(txn.accept_cycle - reference)]++;
      end
    end
    race_txns.delete();
  endtask

  // Write INIT_CMD so that INIT_BUSY rises in a known cycle, returned as rise, and place the
  // held-back bursts at their offsets from it; label starts each printed line
  task automatic init_start_at(input logic [APB_DATA_W-1:0] command, input string label,
                               output longint rise);
    localparam int unsigned LEAD = 8;
    logic [APB_DATA_W-1:0] status;

    // The write's setup phase follows the LEAD-th edge from here, so INIT_BUSY rises two later
    @(posedge clk);
    rise = cycle + LEAD + 3;
    foreach (race_txns[i]) begin
      race_txns[i].not_before = rise + race_txns[i].race_offset - 1;
      race_txns[i].deferred = 1'b0;
    end
    $display("[%0d] %s: INIT_CMD written so that INIT_BUSY rises in cycle %0d", cycle, label,
             rise);
    repeat (LEAD - 1) @(posedge clk);
    apb_write(REG_INIT_CMD, command, 4'hF, 1'b0);
    apb_read(REG_STATUS, status, 1'b0);
    if (status[ST_INIT_BUSY] !== 1'b1) begin
      tb_errors++;
      $error("%s: STATUS read right after the start has INIT_BUSY %b", label,
             status[ST_INIT_BUSY]);
    end
  endtask

  // Start a command with the held-back bursts placed around the first cycle of INIT_BUSY
  task automatic init_start_race(input logic [APB_DATA_W-1:0] command);
    longint rise;
    init_start_at(command, "race", rise);
    race_check(rise, 1'b0);
  endtask

  // Print the cycles hit and require each of the last eight and the first after
  task automatic race_report();
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      int unsigned reads;
      int unsigned writes;
      reads  = race_read_hits.exists(offset) ? race_read_hits[offset] : 0;
      writes = race_write_hits.exists(offset) ? race_write_hits[offset] : 0;
      $display(
          "[%0d] race: offset %0d from the fall of INIT_BUSY, %0d reads and %0d writes accepted, %0d and %0d answered wrongly",
          cycle, offset, reads, writes, race_read_wrong.exists(offset) ? race_read_wrong[offset] : 0,
          race_write_wrong.exists(offset) ? race_write_wrong[offset] : 0);
      if (reads == 0 || writes == 0) begin
        tb_errors++;
        $error("race: no read or no write accepted at offset %0d", offset);
      end
    end
  endtask

  task automatic race_op(input string op);
    case (op)
      "race": begin
        race_next = 1'b1;
        race_next_offset = int'(number()) - RACE_BIAS;
      end
      "dram_hold_b": begin
        logic [39:0] addr;
        addr = 40'(number());
        image.b_hold = 1'b1;
        image.b_hold_line = addr[39:6];
        image.b_release_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
      end
      "init_race": begin
        logic [39:0] held;
        held = 40'(number());
        init_race(held, longint'(number()));
      end
      "race_report": race_report();
      "init_start_race": init_start_race(APB_DATA_W'(number()));
      "dram_write_slow": begin
        int unsigned factor;
        factor = int'(number());
        if (dram_selected(0)) u_dram0.write_slowdown = factor;
        if (dram_selected(1)) u_dram1.write_slowdown = factor;
      end
      "dram_watch_refetch": begin
        int slot;
        longint least;
        slot  = int'(number());
        least = longint'(number());
        $display("[%0d] %0d reads of %h..%h within %0d cycles of its write response, at least %0d expected",
                 cycle, image.watch_refetches[slot], image.watch_lo[slot], image.watch_hi[slot],
                 u_dram0.REFETCH_GAP, least);
        if (image.watch_refetches[slot] < least) begin
          tb_errors++;
          $error("too few fetches of %h right after its write-back", image.watch_lo[slot]);
        end
      end
      default: ;
    endcase
  endtask

  // Take the lock from the first interrupt, which rises a cycle after it, and fail on window and
  // metadata writes first presented more than eight cycles after the lock
  localparam longint LOCK_WRITE_CYCLES = 8;

  bit lock_watch_on = 1'b0;
  logic [39:0] lock_window_lo;
  logic [39:0] lock_window_hi;
  longint lock_cycle = -1;
  int unsigned lock_late_writes = 0;
  logic [PORTS-1:0] lock_aw_stalled = '0;

  always @(posedge clk) begin
    if (lock_watch_on && dut_rst_n) begin
      if (lock_cycle < 0 && irq === 1'b1) lock_cycle = cycle - 1;
      for (int c = 0; c < PORTS; c++) begin
        if (lock_cycle >= 0 && cycle > lock_cycle + LOCK_WRITE_CYCLES && m_awvalid[c] &&
            !lock_aw_stalled[c] &&
            (m_awaddr[c] >= lock_window_lo && m_awaddr[c] < lock_window_hi ||
             m_awaddr[c] >= image.meta_lo && m_awaddr[c] < image.meta_hi)) begin
          tb_errors++;
          lock_late_writes++;
          if (lock_late_writes <= REPORT_LIMIT)
            $error("downstream %0d write of %h presented %0d cycles after the lock", c,
                   m_awaddr[c], cycle - lock_cycle);
        end
      end
    end
    lock_aw_stalled = m_awvalid & ~m_awready;
  end

  // Bursts that the lock may end, and timed starts
  task automatic owed_op(input string op);
    case (op)
      "lock_race": lock_race_on = 1'(number());
      "lock_race_report": begin
        wait_all();
        $display("[%0d] lock race: %0d answers as the model expects and %0d SLVERR", cycle,
                 u_master.lock_race_okay, u_master.lock_race_failed);
      end
      "init_start_timed": init_start_timed(APB_DATA_W'(number()));
      "lock_write_watch": begin
        lock_window_lo = 40'(number());
        lock_window_hi = 40'(number());
        lock_cycle = -1;
        lock_late_writes = 0;
        lock_watch_on = 1'b1;
      end
      "lock_write_check": begin
        lock_watch_on = 1'b0;
        $display("[%0d] lock in cycle %0d, %0d writes to the window or the metadata region presented more than %0d cycles later",
                 cycle, lock_cycle, lock_late_writes, LOCK_WRITE_CYCLES);
        if (lock_cycle < 0) begin
          tb_errors++;
          $error("lock write check: no interrupt showed the lock");
        end
      end
      default: ;
    endcase
  endtask

  // Write INIT_CMD so that the held-back bursts, all outside the region, meet their offsets from
  // the first cycle of INIT_BUSY, and print where each one was accepted
  task automatic init_start_timed(input logic [APB_DATA_W-1:0] command);
    longint rise;
    int unsigned slips;

    init_start_at(command, "timed start", rise);
    while (u_master.unaccepted != 0) @(posedge clk);
    slips = 0;
    foreach (race_txns[i]) begin
      axi_txn txn;
      txn = race_txns[i];
      $display("[%0d] timed start: %s %0d at %h accepted at offset %0d, planned %0d", cycle,
               txn.write ? "write" : "read", txn.number, txn.addr,
               int'(txn.accept_cycle - rise), txn.race_offset);
      if (txn.accept_cycle - rise != longint'(txn.race_offset)) slips++;
    end
    $display("[%0d] timed start: %0d bursts, %0d off their planned cycle", cycle,
             race_txns.size(), slips);
    race_txns.delete();
  endtask

  // Scenario interpreter
  initial begin
    string op;
    automatic int unsigned ops = 0;
    if (!$value$plusargs("scenario=%s", scenario_name)) begin
      $error("no +scenario= given");
      finish_test(1'b1);
    end
    scenario = $fopen(scenario_name, "r");
    if (scenario == 0) begin
      $error("cannot open %s", scenario_name);
      finish_test(1'b1);
    end
    $display("[%0d] scenario %s", cycle, scenario_name);
    channel_examples();

    // Leave reset with both resets together
    repeat (8) @(posedge clk);
    reset_release(1'b0, '0, '0);
    repeat (2) @(posedge clk);

    forever begin
      op = token();
      ops++;
      if (op.substr(0, 0) == "#" || op.substr(0, 1) == "//") begin
        string text;
        void'($fgets(text, scenario));
        continue;
      end
      case (op)
        "", "end": break;
        "note": begin
          string text;
          void'($fgets(text, scenario));
          $write("[%0d] %s", cycle, text);
        end
        "apb_wr": begin
          logic [APB_ADDR_W-1:0] addr;
          logic [APB_DATA_W-1:0] data;
          logic [3:0] strobes;
          addr = APB_ADDR_W'(number());
          data = APB_DATA_W'(number());
          strobes = 4'(number());
          apb_write(addr, data, strobes, 1'(number()));
        end
        "apb_rd": begin
          logic [APB_ADDR_W-1:0] addr;
          logic [APB_DATA_W-1:0] mask, expected, data;
          addr = APB_ADDR_W'(number());
          mask = APB_DATA_W'(number());
          expected = APB_DATA_W'(number());
          apb_read(addr, data, 1'(number()));
          if ((data & mask) !== expected) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5)
              $error(
                  "APB read %h: %h under mask %h, expected %h", addr, data & mask, mask, expected
              );
          end
        end
        "apb_poll": begin
          logic [APB_ADDR_W-1:0] addr;
          logic [APB_DATA_W-1:0] mask, expected, data;
          longint limit, start;
          addr = APB_ADDR_W'(number());
          mask = APB_DATA_W'(number());
          expected = APB_DATA_W'(number());
          limit = longint'(number());
          start = cycle;
          do begin
            apb_read(addr, data, 1'b0);
          end while ((data & mask) !== expected && cycle - start < limit);
          if ((data & mask) !== expected) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5)
              $error(
                  "APB poll %h: %h under mask %h after %0d cycles, expected %h",
                  addr,
                  data & mask,
                  mask,
                  limit,
                  expected
              );
          end else begin
            $display("[%0d] APB %h reached %h after %0d cycles", cycle, addr, expected,
                     cycle - start);
          end
        end
        "key": begin
          logic [KEY_ID_W-1:0] slot;
          logic tree;
          slot = KEY_ID_W'(number());
          tree = 1'(number());
          load_key(slot, tree, KEY_W'(number()));
        end
        "bp": begin
          int unsigned gaps[2];
          u_master.valid_gap_pct = int'(number());
          u_master.ready_gap_pct = int'(number());
          foreach (gaps[k]) gaps[k] = int'(number());
          if (dram_selected(0)) begin
            u_dram0.ready_gap_pct = gaps[0];
            u_dram0.valid_gap_pct = gaps[1];
          end
          if (dram_selected(1)) begin
            u_dram1.ready_gap_pct = gaps[0];
            u_dram1.valid_gap_pct = gaps[1];
          end
        end
        "dram_timing": begin
          int unsigned timing[5];
          foreach (timing[k]) timing[k] = int'(number());
          if (dram_selected(0)) begin
            u_dram0.read_latency = timing[0];
            u_dram0.write_latency = timing[1];
            u_dram0.latency_jitter = timing[2];
            u_dram0.reorder_pct = timing[3];
            u_dram0.interleave_pct = timing[4];
          end
          if (dram_selected(1)) begin
            u_dram1.read_latency = timing[0];
            u_dram1.write_latency = timing[1];
            u_dram1.latency_jitter = timing[2];
            u_dram1.reorder_pct = timing[3];
            u_dram1.interleave_pct = timing[4];
          end
        end
        "meta": begin
          image.meta_lo = 40'(number());
          image.meta_hi = 40'(number());
        end
        "watchdog": watchdog_limit = int'(number());
        "rd": burst(1'b0, 1'b0);
        "rd_race": burst(1'b0, 1'b1);
        "wr": burst(1'b1, 1'b0);
        "w_hold": u_master.w_hold_until = cycle + longint'(number());
        "w_release": u_master.w_hold_until = 0;
        "w_sent": while (!u_master.w_drained()) @(posedge clk);
        "wait_ids": begin
          logic [63:0] read_ids, write_ids;
          read_ids  = 64'(number());
          write_ids = 64'(number());
          while (u_master.open_bursts(read_ids, write_ids) != 0) @(posedge clk);
          $display("[%0d] every burst of read IDs %h and write IDs %h answered", cycle, read_ids,
                   write_ids);
        end
        "wait_reads": while (u_master.reads_open != 0) @(posedge clk);
        "stream": stream();
        "ordered": ordered_next = 1'b1;
        "sync": wait_all();
        "accepted": while (u_master.unaccepted != 0) @(posedge clk);
        "idle": wait_cycles(int'(number()));
        "dram_poke": begin
          logic [39:0] addr;
          addr = 40'(number());
          image.poke(addr, line_data_t'(number()));
        end
        "dram_expect": begin
          logic [39:0] addr;
          line_data_t expected;
          addr = 40'(number());
          expected = line_data_t'(number());
          if (image.peek(addr) !== expected) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5)
              $error("DRAM line %h: %h, expected %h", addr, image.peek(addr), expected);
          end
        end
        "dram_snap": begin
          string name;
          name = token();
          image.snapshot(name, 40'(number()));
        end
        "dram_restore": begin
          string name;
          logic [39:0] addr;
          name = token();
          addr = 40'(number());
          if (!image.restore(name, addr)) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5) $error("no snapshot %s", name);
          end
        end
        "dram_flip": begin
          logic [39:0] addr;
          addr = 40'(number());
          image.flip(addr, int'(number()));
        end
        "dram_error": begin
          bit write;
          logic [39:0] addr;
          logic [1:0] resp;
          write = 1'(number());
          addr  = 40'(number());
          resp  = 2'(number());
          image.add_error(write, addr, resp, int'(number()));
        end
        "dram_error_beats": begin
          logic [39:0] addr;
          logic [ 1:0] first;
          logic [ 1:0] later;
          addr  = 40'(number());
          first = 2'(number());
          later = 2'(number());
          image.add_read_error(addr, first, later, int'(number()));
        end
        "dram_delay": begin
          logic [39:0] addr;
          addr = 40'(number());
          image.extra_delay[addr[39:6]] = int'(number());
        end
        "dram_write_delay": begin
          logic [39:0] addr;
          addr = 40'(number());
          image.extra_write_delay[addr[39:6]] = int'(number());
        end
        "dram_quiet": begin
          longint span;
          span = longint'(number());
          while (dram_outstanding() != 0 || cycle - dram_last_progress() < span) @(posedge clk);
        end
        "dram_watch": begin
          int slot;
          slot = int'(number());
          image.watch_lo[slot] = 40'(number());
          image.watch_hi[slot] = 40'(number());
          image.watch_reads[slot] = 0;
          image.watch_writes[slot] = 0;
          image.watch_last_b[slot] = -1;
          image.watch_refetches[slot] = 0;
        end
        "dram_watch_check": begin
          int slot;
          longint max_reads, max_writes;
          slot = int'(number());
          max_reads = longint'(number());
          max_writes = longint'(number());
          if (image.watch_reads[slot] > max_reads || image.watch_writes[slot] > max_writes) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5)
              $error(
                  "%0d DRAM reads and %0d writes in %h..%h, at most %0d and %0d expected",
                  image.watch_reads[slot],
                  image.watch_writes[slot],
                  image.watch_lo[slot],
                  image.watch_hi[slot],
                  max_reads,
                  max_writes
              );
          end
        end
        "dram_watch_least": begin
          int slot;
          longint min_reads, min_writes;
          slot = int'(number());
          min_reads = longint'(number());
          min_writes = longint'(number());
          $display("[%0d] %0d DRAM reads and %0d writes in %h..%h, at least %0d and %0d expected",
                   cycle, image.watch_reads[slot], image.watch_writes[slot],
                   image.watch_lo[slot], image.watch_hi[slot], min_reads, min_writes);
          if (image.watch_reads[slot] < min_reads || image.watch_writes[slot] < min_writes) begin
            tb_errors++;
            $error("too few DRAM accesses in %h..%h", image.watch_lo[slot], image.watch_hi[slot]);
          end
        end
        "count_clear": begin
          u_dram0.clear_counts();
          u_dram1.clear_counts();
        end
        "count_check": begin
          bit write;
          write = 1'(number());
          traffic_check(write, int'(number()));
        end
        "reset_assert": begin
          logic [1:0] which;
          which = 2'(number());
          reset_assert(which[0], which[1]);
        end
        "reset_release": begin
          bit side_ports;
          logic [KEY_ID_W-1:0] slot;
          side_ports = 1'(number());
          slot = KEY_ID_W'(number());
          reset_release(side_ports, slot, KEY_W'(number()));
        end
        "apb_reset_timed": begin
          logic [1:0] which;
          int unsigned at;
          logic [APB_ADDR_W-1:0] addr;
          logic [APB_DATA_W-1:0] expected;
          which = 2'(number());
          at = int'(number());
          addr = APB_ADDR_W'(number());
          expected = APB_DATA_W'(number());
          apb_reset_timed(which, at, addr, expected, int'(number()));
        end
        "quiesce": quiesce(1'(number()));
        "q_request", "q_release", "q_pins", "qactive", "key_ready", "unaccepted",
            "stat_meta_check", "key_mark", "dram_expect_key":
        side_op(op);
        "irq": begin
          logic expected;
          expected = 1'(number());
          if (irq !== expected) begin
            tb_errors++;
            if (tb_errors <= REPORT_LIMIT * 5) $error("interrupt %b, expected %b", irq, expected);
          end
        end
        "thr_begin": begin
          u_master.read_beats = 0;
          u_master.first_read_beat = -1;
          u_master.last_read_beat = -1;
        end
        "thr_end": throughput_check(int'(number()));
        "lat_begin": window_reads.delete();
        "lat_end": latency_check(int'(number()));
        "gate_check": gate_check(int'(number()));
        "dram_random": begin
          logic [31:0] seed;
          int unsigned bounds[4];
          seed = 32'(number());
          foreach (bounds[k]) bounds[k] = int'(number());
          if (seed == 0) begin
            if (dram_selected(0))
              $display("[%0d] channel 0 random DRAM latency off, largest drawn %0d for reads and %0d for writes",
                       cycle, u_dram0.read_latency_max_seen, u_dram0.write_latency_max_seen);
            if (dram_selected(1))
              $display("[%0d] channel 1 random DRAM latency off, largest drawn %0d for reads and %0d for writes",
                       cycle, u_dram1.read_latency_max_seen, u_dram1.write_latency_max_seen);
          end else begin
            $display("[%0d] random DRAM latency on %s, seed %h, reads %0d to %0d, writes %0d to %0d cycles",
                     cycle, dram_selection(), seed, bounds[0], bounds[1], bounds[2], bounds[3]);
          end
          if (dram_selected(0))
            u_dram0.set_random_latency(seed, bounds[0], bounds[1], bounds[2], bounds[3]);
          if (dram_selected(1))
            u_dram1.set_random_latency(seed, bounds[0], bounds[1], bounds[2], bounds[3]);
        end
        "overtake_begin", "wlat_begin": begin
          u_master.history.delete();
          u_master.history_on = 1'b1;
        end
        "overtake_end": begin
          logic [5:0] slow;
          slow = 6'(number());
          wait_all();
          tb_errors += u_master.overtake_report(slow, 6'(number()), 1'b1);
          u_master.history_on = 1'b0;
        end
        "overtake_show": begin
          logic [5:0] slow;
          slow = 6'(number());
          wait_all();
          tb_errors += u_master.overtake_report(slow, 6'(number()), 1'b0);
          u_master.history_on = 1'b0;
        end
        "wlat_end": begin
          write_latency_report();
          u_master.history_on = 1'b0;
        end
        "race", "dram_hold_b", "init_race", "race_report", "dram_write_slow", "init_start_race",
            "dram_watch_refetch":
        race_op(op);
        "dram_chan", "dram_rate", "straps", "chan_traffic", "chan_check": channel_op(op);
        "lock_race", "lock_race_report", "init_start_timed", "lock_write_watch", "lock_write_check":
        owed_op(op);
        "w_unsent": begin
          int unsigned expected, unsent;
          expected = int'(number());
          unsent = u_master.w_queue.size() + (u_master.w_current != null);
          if (unsent < expected) begin
            tb_errors++;
            $error("only %0d W bursts still unsent, %0d expected: the hold ended first", unsent,
                   expected);
          end else begin
            $display("[%0d] %0d W bursts still unsent", cycle, unsent);
          end
        end
        default: begin
          $error("scenario %s: unknown operation '%s'", scenario_name, op);
          finish_test(1'b1);
        end
      endcase
      tb_progress = cycle;
    end
    wait_all();
    $display("[%0d] scenario done after %0d operations", cycle, ops);
    finish_test(1'b0);
  end

endmodule
