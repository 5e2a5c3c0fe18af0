// Netlist reset from unknown state

module tb_gate_reset;
  import ume_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROLS = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic warm_rst_n = 1'b0;
  logic [CONTROLS-1:0] controls;
  int unsigned cycle = 0;
  int unsigned unknown_cycles = 0;

  // Outputs that only carry data
  logic [ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic [ID_W-1:0] s_rid;
  logic [DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic [M_ID_W-1:0] m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [DATA_W-1:0] m_wdata;
  logic [STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic [M_ID_W-1:0] m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [APB_DATA_W-1:0] prdata;

  always #1.3 clk = !clk;

  // Hold every handshake idle and leave every data input unknown
  ume_top u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_warm_rst_n(warm_rst_n),
      .i_s_awvalid (1'b0),
      .o_s_awready (controls[0]),
      .i_s_awid    ('x),
      .i_s_awaddr  ('x),
      .i_s_awlen   ('x),
      .i_s_awsize  ('x),
      .i_s_awburst ('x),
      .i_s_awlock  ('x),
      .i_s_awcache ('x),
      .i_s_awprot  ('x),
      .i_s_awqos   ('x),
      .i_s_awuser  ('x),
      .i_s_wvalid  (1'b0),
      .o_s_wready  (controls[1]),
      .i_s_wdata   ('x),
      .i_s_wstrb   ('x),
      .i_s_wlast   ('x),
      .o_s_bvalid  (controls[2]),
      .i_s_bready  (1'b1),
      .o_s_bid     (s_bid),
      .o_s_bresp   (s_bresp),
      .i_s_arvalid (1'b0),
      .o_s_arready (controls[3]),
      .i_s_arid    ('x),
      .i_s_araddr  ('x),
      .i_s_arlen   ('x),
      .i_s_arsize  ('x),
      .i_s_arburst ('x),
      .i_s_arlock  ('x),
      .i_s_arcache ('x),
      .i_s_arprot  ('x),
      .i_s_arqos   ('x),
      .i_s_aruser  ('x),
      .o_s_rvalid  (controls[4]),
      .i_s_rready  (1'b1),
      .o_s_rid     (s_rid),
      .o_s_rdata   (s_rdata),
      .o_s_rresp   (s_rresp),
      .o_s_rlast   (s_rlast),
      .o_m_awvalid (controls[5]),
      .i_m_awready (1'b1),
      .o_m_awid    (m_awid),
      .o_m_awaddr  (m_awaddr),
      .o_m_awlen   (m_awlen),
      .o_m_awsize  (m_awsize),
      .o_m_awburst (m_awburst),
      .o_m_awcache (m_awcache),
      .o_m_awprot  (m_awprot),
      .o_m_wvalid  (controls[6]),
      .i_m_wready  (1'b1),
      .o_m_wdata   (m_wdata),
      .o_m_wstrb   (m_wstrb),
      .o_m_wlast   (m_wlast),
      .i_m_bvalid  (1'b0),
      .o_m_bready  (controls[7]),
      .i_m_bid     ('x),
      .i_m_bresp   ('x),
      .o_m_arvalid (controls[8]),
      .i_m_arready (1'b1),
      .o_m_arid    (m_arid),
      .o_m_araddr  (m_araddr),
      .o_m_arlen   (m_arlen),
      .o_m_arsize  (m_arsize),
      .o_m_arburst (m_arburst),
      .o_m_arcache (m_arcache),
      .o_m_arprot  (m_arprot),
      .i_m_rvalid  (1'b0),
      .o_m_rready  (controls[9]),
      .i_m_rid     ('x),
      .i_m_rdata   ('x),
      .i_m_rresp   ('x),
      .i_m_rlast   ('x),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    ('x),
      .i_paddr     ('x),
      .i_pwdata    ('x),
      .i_pstrb     ('x),
      .i_pprot     ('x),
      .o_pready    (controls[10]),
      .o_prdata    (prdata),
      .o_pslverr   (controls[11]),
      .i_key_valid (1'b0),
      .o_key_ready (controls[12]),
      .i_key_id    ('x),
      .i_key_tree  ('x),
      .i_key_value ('x),
      .i_qreq_n    (1'b1),
      .o_qaccept_n (controls[13]),
      .o_qdeny     (controls[14]),
      .o_qactive   (controls[15]),
      .o_irq       (controls[16]),
      .i_test_en   (1'b0)
  );

  function automatic string unknown_names(input logic [CONTROLS-1:0] value);
    string names[CONTROLS] = '{
        "o_s_awready",
        "o_s_wready",
        "o_s_bvalid",
        "o_s_arready",
        "o_s_rvalid",
        "o_m_awvalid",
        "o_m_wvalid",
        "o_m_bready",
        "o_m_arvalid",
        "o_m_rready",
        "o_pready",
        "o_pslverr",
        "o_key_ready",
        "o_qaccept_n",
        "o_qdeny",
        "o_qactive",
        "o_irq"
    };
    string text = "";
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(value[i])) text = {text, " ", names[i]};
    end
    return text;
  endfunction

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
    $display("gate reset: both resets low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    warm_rst_n <= 1'b1;
    $display("gate reset: resets released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    if (unknown_cycles == 0) begin
      $display("gate reset: every control output known for %0d cycles", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("gate reset: control outputs unknown in %0d of %0d cycles", unknown_cycles,
               CHECK_CYCLES);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
