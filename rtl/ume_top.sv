// Utena-MEE top level

module ume_top
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_warm_rst_n,

    // Upstream AXI4 slave: write address
    input  logic                i_s_awvalid,
    output logic                o_s_awready,
    input  logic [    ID_W-1:0] i_s_awid,
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    input  logic [         7:0] i_s_awlen,
    input  logic [         2:0] i_s_awsize,
    input  logic [         1:0] i_s_awburst,
    input  logic                i_s_awlock,
    input  logic [         3:0] i_s_awcache,
    input  logic [         2:0] i_s_awprot,
    input  logic [         3:0] i_s_awqos,
    input  logic [KEY_ID_W-1:0] i_s_awuser,

    // Upstream AXI4 slave: write data
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,
    input  logic              i_s_wlast,

    // Upstream AXI4 slave: write response
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    output logic [ID_W-1:0] o_s_bid,
    output logic [     1:0] o_s_bresp,

    // Upstream AXI4 slave: read address
    input  logic                i_s_arvalid,
    output logic                o_s_arready,
    input  logic [    ID_W-1:0] i_s_arid,
    input  logic [  ADDR_W-1:0] i_s_araddr,
    input  logic [         7:0] i_s_arlen,
    input  logic [         2:0] i_s_arsize,
    input  logic [         1:0] i_s_arburst,
    input  logic                i_s_arlock,
    input  logic [         3:0] i_s_arcache,
    input  logic [         2:0] i_s_arprot,
    input  logic [         3:0] i_s_arqos,
    input  logic [KEY_ID_W-1:0] i_s_aruser,

    // Upstream AXI4 slave: read data
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [  ID_W-1:0] o_s_rid,
    output logic [DATA_W-1:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rlast,

    // Downstream AXI4 master: write address
    output logic              o_m_awvalid,
    input  logic              i_m_awready,
    output logic [M_ID_W-1:0] o_m_awid,
    output logic [ADDR_W-1:0] o_m_awaddr,
    output logic [       7:0] o_m_awlen,
    output logic [       2:0] o_m_awsize,
    output logic [       1:0] o_m_awburst,
    output logic [       3:0] o_m_awcache,
    output logic [       2:0] o_m_awprot,

    // Downstream AXI4 master: write data
    output logic              o_m_wvalid,
    input  logic              i_m_wready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [STRB_W-1:0] o_m_wstrb,
    output logic              o_m_wlast,

    // Downstream AXI4 master: write response
    input  logic              i_m_bvalid,
    output logic              o_m_bready,
    input  logic [M_ID_W-1:0] i_m_bid,
    input  logic [       1:0] i_m_bresp,

    // Downstream AXI4 master: read address
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    output logic [M_ID_W-1:0] o_m_arid,
    output logic [ADDR_W-1:0] o_m_araddr,
    output logic [       7:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,
    output logic [       3:0] o_m_arcache,
    output logic [       2:0] o_m_arprot,

    // Downstream AXI4 master: read data
    input  logic              i_m_rvalid,
    output logic              o_m_rready,
    input  logic [M_ID_W-1:0] i_m_rid,
    input  logic [DATA_W-1:0] i_m_rdata,
    input  logic [       1:0] i_m_rresp,
    input  logic              i_m_rlast,

    // APB4 registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Key load from the security processor
    input  logic                i_key_valid,
    output logic                o_key_ready,
    input  logic [KEY_ID_W-1:0] i_key_id,
    input  logic                i_key_tree,
    input  logic [   KEY_W-1:0] i_key_value,

    // Q-channel
    input  logic i_qreq_n,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qactive,

    // Interrupt and scan
    output logic o_irq,
    input  logic i_test_en
);

  // Idle ports until the units are connected
  assign o_s_awready = 1'b0;
  assign o_s_wready = 1'b0;
  assign o_s_bvalid = 1'b0;
  assign o_s_bid = '0;
  assign o_s_bresp = '0;
  assign o_s_arready = 1'b0;
  assign o_s_rvalid = 1'b0;
  assign o_s_rid = '0;
  assign o_s_rdata = '0;
  assign o_s_rresp = '0;
  assign o_s_rlast = 1'b0;

  assign o_m_awvalid = 1'b0;
  assign o_m_awid = '0;
  assign o_m_awaddr = '0;
  assign o_m_awlen = '0;
  assign o_m_awsize = '0;
  assign o_m_awburst = '0;
  assign o_m_awcache = '0;
  assign o_m_awprot = '0;
  assign o_m_wvalid = 1'b0;
  assign o_m_wdata = '0;
  assign o_m_wstrb = '0;
  assign o_m_wlast = 1'b0;
  assign o_m_bready = 1'b1;
  assign o_m_arvalid = 1'b0;
  assign o_m_arid = '0;
  assign o_m_araddr = '0;
  assign o_m_arlen = '0;
  assign o_m_arsize = '0;
  assign o_m_arburst = '0;
  assign o_m_arcache = '0;
  assign o_m_arprot = '0;
  assign o_m_rready = 1'b1;

  assign o_pready = 1'b1;
  assign o_prdata = '0;
  assign o_pslverr = 1'b0;
  assign o_key_ready = 1'b0;
  assign o_qaccept_n = 1'b1;
  assign o_qdeny = 1'b0;
  assign o_qactive = 1'b0;
  assign o_irq = 1'b0;

  // Inputs of units not yet connected
  logic unused_inputs;
  assign unused_inputs = ^{
      i_clk,
      i_rst_n,
      i_warm_rst_n,
      i_s_awvalid,
      i_s_awid,
      i_s_awaddr,
      i_s_awlen,
      i_s_awsize,
      i_s_awburst,
      i_s_awlock,
      i_s_awcache,
      i_s_awprot,
      i_s_awqos,
      i_s_awuser,
      i_s_wvalid,
      i_s_wdata,
      i_s_wstrb,
      i_s_wlast,
      i_s_bready,
      i_s_arvalid,
      i_s_arid,
      i_s_araddr,
      i_s_arlen,
      i_s_arsize,
      i_s_arburst,
      i_s_arlock,
      i_s_arcache,
      i_s_arprot,
      i_s_arqos,
      i_s_aruser,
      i_s_rready,
      i_m_awready,
      i_m_wready,
      i_m_bvalid,
      i_m_bid,
      i_m_bresp,
      i_m_arready,
      i_m_rvalid,
      i_m_rid,
      i_m_rdata,
      i_m_rresp,
      i_m_rlast,
      i_psel,
      i_penable,
      i_pwrite,
      i_paddr,
      i_pwdata,
      i_pstrb,
      i_pprot,
      i_key_valid,
      i_key_id,
      i_key_tree,
      i_key_value,
      i_qreq_n,
      i_test_en
  };

endmodule
