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

    // Channel straps, captured in a cold reset
    input logic       i_strap_channels,
    input logic [1:0] i_strap_granule,

    // Downstream AXI4 master of channel 0: write address
    output logic              o_m0_awvalid,
    input  logic              i_m0_awready,
    output logic [M_ID_W-1:0] o_m0_awid,
    output logic [ADDR_W-1:0] o_m0_awaddr,
    output logic [       7:0] o_m0_awlen,
    output logic [       2:0] o_m0_awsize,
    output logic [       1:0] o_m0_awburst,
    output logic [       3:0] o_m0_awcache,
    output logic [       2:0] o_m0_awprot,

    // Downstream AXI4 master of channel 0: write data
    output logic              o_m0_wvalid,
    input  logic              i_m0_wready,
    output logic [DATA_W-1:0] o_m0_wdata,
    output logic [STRB_W-1:0] o_m0_wstrb,
    output logic              o_m0_wlast,

    // Downstream AXI4 master of channel 0: write response
    input  logic              i_m0_bvalid,
    output logic              o_m0_bready,
    input  logic [M_ID_W-1:0] i_m0_bid,
    input  logic [       1:0] i_m0_bresp,

    // Downstream AXI4 master of channel 0: read address
    output logic              o_m0_arvalid,
    input  logic              i_m0_arready,
    output logic [M_ID_W-1:0] o_m0_arid,
    output logic [ADDR_W-1:0] o_m0_araddr,
    output logic [       7:0] o_m0_arlen,
    output logic [       2:0] o_m0_arsize,
    output logic [       1:0] o_m0_arburst,
    output logic [       3:0] o_m0_arcache,
    output logic [       2:0] o_m0_arprot,

    // Downstream AXI4 master of channel 0: read data
    input  logic              i_m0_rvalid,
    output logic              o_m0_rready,
    input  logic [M_ID_W-1:0] i_m0_rid,
    input  logic [DATA_W-1:0] i_m0_rdata,
    input  logic [       1:0] i_m0_rresp,
    input  logic              i_m0_rlast,

    // Downstream AXI4 master of channel 1: write address
    output logic              o_m1_awvalid,
    input  logic              i_m1_awready,
    output logic [M_ID_W-1:0] o_m1_awid,
    output logic [ADDR_W-1:0] o_m1_awaddr,
    output logic [       7:0] o_m1_awlen,
    output logic [       2:0] o_m1_awsize,
    output logic [       1:0] o_m1_awburst,
    output logic [       3:0] o_m1_awcache,
    output logic [       2:0] o_m1_awprot,

    // Downstream AXI4 master of channel 1: write data
    output logic              o_m1_wvalid,
    input  logic              i_m1_wready,
    output logic [DATA_W-1:0] o_m1_wdata,
    output logic [STRB_W-1:0] o_m1_wstrb,
    output logic              o_m1_wlast,

    // Downstream AXI4 master of channel 1: write response
    input  logic              i_m1_bvalid,
    output logic              o_m1_bready,
    input  logic [M_ID_W-1:0] i_m1_bid,
    input  logic [       1:0] i_m1_bresp,

    // Downstream AXI4 master of channel 1: read address
    output logic              o_m1_arvalid,
    input  logic              i_m1_arready,
    output logic [M_ID_W-1:0] o_m1_arid,
    output logic [ADDR_W-1:0] o_m1_araddr,
    output logic [       7:0] o_m1_arlen,
    output logic [       2:0] o_m1_arsize,
    output logic [       1:0] o_m1_arburst,
    output logic [       3:0] o_m1_arcache,
    output logic [       2:0] o_m1_arprot,

    // Downstream AXI4 master of channel 1: read data
    input  logic              i_m1_rvalid,
    output logic              o_m1_rready,
    input  logic [M_ID_W-1:0] i_m1_rid,
    input  logic [DATA_W-1:0] i_m1_rdata,
    input  logic [       1:0] i_m1_rresp,
    input  logic              i_m1_rlast,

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

  localparam int unsigned ERR_SOURCES = 6;
  localparam int unsigned ERR_TRACKER = 0;
  localparam int unsigned ERR_CTR = 1;
  localparam int unsigned ERR_MAC = 2;
  localparam int unsigned ERR_WALKER = 3;
  localparam int unsigned ERR_INIT = 4;
  localparam int unsigned ERR_REENC = 5;
  localparam int unsigned MARK_SOURCES = 2;
  localparam int unsigned MARK_CTR = 0;
  localparam int unsigned MARK_INIT = 1;
  localparam int unsigned INT_COUNT = 5;
  localparam int unsigned STATS = int'(STAT_COUNT);
  localparam int unsigned STAT_INC_W = 3;
  localparam int unsigned TOP_IDX_W = $clog2(L6_NODES);
  localparam int unsigned POW_OPERANDS = 4;
  localparam int unsigned POW_RESULTS = 2;

  // Resets
  // Retained state takes the cold reset alone, everything else either reset.
  logic rst_n;
  logic cold_rst_n;
  chan_setting_t chan;
  logic dn1_clk_en;
  logic [CHANNELS-1:0] trk_dn_req_valid;
  logic [CHANNELS-1:0] trk_dn_req_ready;
  dn_req_t [CHANNELS-1:0] trk_dn_req;
  logic trk_dn_rd_valid;
  dn_rsp_t trk_dn_rd;

  assign cold_rst_n = i_rst_n;

  // Configuration and engine state
  cfg_t cfg;
  logic tree_valid;
  logic clean;
  logic locked;
  major_t hwm;
  logic tree_key_valid;
  logic key_load_busy;
  logic key_refused;
  logic [NUM_KEYS-1:0] slot_valid;
  logic [NUM_KEYS-1:0] slot_hold;
  logic [NUM_KEYS-1:0] slot_busy;
  logic [NUM_KEYS-1:0] tracker_slot_busy;
  logic [NUM_KEYS-1:0] front_slot_busy;

  // Front end to tracker
  logic rd_alloc_valid;
  logic rd_alloc_ready;
  logic rd_all_held;
  trk_alloc_t rd_alloc;
  logic [ID_W-1:0] rd_alloc_id;
  logic rd_alloc_last;
  logic [$clog2(RD_ENTRIES)-1:0] rd_alloc_idx;
  logic [$clog2(RD_ENTRIES)-1:0] rd_rsp_idx;
  logic [ID_W-1:0] wr_alloc_id;
  logic [$clog2(WR_ENTRIES)-1:0] wr_alloc_idx;
  logic [$clog2(WR_ENTRIES)-1:0] wr_rsp_idx;
  logic wr_data_valid;
  logic [$clog2(WR_ENTRIES)-1:0] wr_data_idx;
  logic wr_alloc_valid;
  logic wr_alloc_ready;
  trk_alloc_t wr_alloc;
  line_t wr_data;
  logic [LINE_BYTES-1:0] wr_strb;
  logic rd_rsp_valid;
  logic rd_rsp_ready;
  line_t rd_rsp_data;
  axi_resp_e rd_rsp_resp;
  logic wr_rsp_valid;
  logic wr_rsp_ready;
  axi_resp_e wr_rsp_resp;
  logic rd_refuse_valid;
  refuse_e rd_refuse_reason;
  logic wr_refuse_valid;
  refuse_e wr_refuse_reason;
  logic front_busy;

  // Tracker to counter cache and MAC cache
  logic ctr_req_valid;
  logic ctr_req_ready;
  ctr_req_t ctr_req;
  logic ctr_rsp_valid;
  logic ctr_rsp_ready;
  ctr_rsp_t ctr_rsp;
  logic mac_req_valid;
  logic mac_req_ready;
  mac_req_t mac_req;
  logic mac_rsp_valid;
  logic mac_rsp_ready;
  mac_rsp_t mac_rsp;
  logic trk_refuse_valid;
  refuse_e trk_refuse_reason;
  logic reenc_hold;
  logic tracker_busy;

  // Counter cache to walker
  logic walk_req_valid;
  logic walk_req_ready;
  walk_req_t walk_req;
  logic walk_rsp_valid;
  logic walk_rsp_ready;
  walk_rsp_t walk_rsp;

  // Walker to tree top
  level_t top_rd_level;
  logic [TOP_IDX_W-1:0] top_rd_index;
  tree_node_t top_rd_node;
  logic top_wr_valid;
  level_t top_wr_level;
  logic [TOP_IDX_W-1:0] top_wr_index;
  logic [2:0] top_wr_entry;
  mac_t top_wr_mac;

  // AES pool clients
  logic [AES_CLIENTS-1:0] aes_req_valid;
  logic [AES_CLIENTS-1:0] aes_req_ready;
  aes_req_t [AES_CLIENTS-1:0] aes_req;
  logic [AES_CLIENTS-1:0][AES_LANES-1:0] aes_rsp_valid;
  logic [AES_CLIENTS-1:0][AES_LANES-1:0] aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;
  logic aes_key_rd_valid;
  logic aes_key_rd_ready;
  key_sel_t aes_key_rd_sel;
  key_t aes_key;
  key_t aes_round_key;

  // GHASH clients
  logic [GH_CLIENTS-1:0] gh_req_valid;
  logic [GH_CLIENTS-1:0] gh_req_ready;
  gh_req_t [GH_CLIENTS-1:0] gh_req;
  logic [GH_CLIENTS-1:0] gh_rsp_valid;
  logic [GH_CLIENTS-1:0] gh_rsp_ready;
  gh_rsp_t gh_rsp;
  logic gh_key_rd_valid;
  logic gh_key_rd_ready;
  key_sel_t gh_key_rd_sel;
  block_t [NUM_POWERS-1:0] gh_powers;
  logic pow_valid;
  logic pow_ready;
  block_t [POW_OPERANDS-1:0] pow_operand;
  logic pow_rsp_valid;
  logic pow_rsp_ready;
  block_t [POW_RESULTS-1:0] pow_result;

  // Downstream masters
  logic [DN_SOURCES-1:0] dn_req_valid;
  logic [DN_SOURCES-1:0] dn_req_ready;
  dn_req_t [DN_SOURCES-1:0] dn_req;
  logic [DN_SOURCES-1:0] dn_rsp_valid;
  dn_rsp_t [DN_SOURCES-1:0] dn_rsp;

  // Errors and log
  logic [ERR_SOURCES-1:0] err_valid;
  err_evt_t [ERR_SOURCES-1:0] err;
  logic err_clear;
  logic log_valid;
  cause_e log_cause;
  level_t log_level;
  logic [ADDR_W-1:0] log_addr;

  // Initialization
  logic init_cmd_valid;
  logic init_cmd_ready;
  page_idx_t init_cmd_page;
  logic [WIN_PAGES_W-1:0] init_cmd_pages;
  key_id_t init_cmd_key_id;
  logic init_busy;
  logic init_accepted;
  key_id_t init_key_id;
  logic init_done;
  logic init_refused;
  logic init_failed;
  logic init_region_valid;
  page_idx_t init_region_page;
  logic [WIN_PAGES_W-1:0] init_region_pages;
  logic init_region_drained;
  logic init_region_closed;
  logic init_front_early;
  logic init_front_early_rd;
  logic [RD_ENTRIES-1:0] trk_rd_init_wait;
  logic [WR_ENTRIES-1:0] trk_wr_init_wait;
  logic rd_alloc_early;
  logic wr_alloc_early;
  logic init_ctr_drop;
  logic init_mac_drop;
  logic init_node_drop;
  logic node_drop_done;
  init_span_t init_span;
  init_span_t node_drop_span;
  logic init_walk_valid;
  logic init_walk_ready;
  init_walk_t init_walk;
  logic init_walks_busy;
  logic ctr_inv_valid;
  logic ctr_inv_ready;
  logic ctr_inv_done;
  logic mac_inv_valid;
  logic mac_inv_ready;
  logic mac_inv_done;
  logic init_top_valid;
  level_t init_top_level;
  logic [TOP_IDX_W-1:0] init_top_index;
  tree_node_t init_top_node;
  logic init_tree_valid_set;
  logic init_clean_clear;
  logic init_ctr_inv_valid;
  logic init_mac_inv_valid;
  page_idx_t ctr_inv_first_page;
  logic [WIN_PAGES_W-1:0] ctr_inv_pages;
  page_idx_t mac_inv_first_page;
  logic [WIN_PAGES_W-1:0] mac_inv_pages;
  logic edge_valid;
  logic edge_ready;
  ctr_edge_t edge_req;
  logic edge_done;
  logic edge_fail;

  // Counter cache side ports
  logic [MARK_SOURCES-1:0] hwm_valid;
  major_t [MARK_SOURCES-1:0] hwm_value;
  logic reenc_valid;
  logic reenc_ready;
  reenc_req_t reenc;
  logic reenc_start_valid;
  logic reenc_start_ready;
  logic [LINE_IN_PAGE_W-1:0] reenc_line;
  logic reenc_done;
  page_idx_t reenc_done_page;
  logic reenc_trk_active;
  page_idx_t reenc_trk_page;
  logic reenc_busy;
  logic [NUM_KEYS-1:0] reenc_slot_busy;
  logic reenc_clk_en;
  logic re_mac_req_valid;
  logic re_mac_req_ready;
  mac_req_t re_mac_req;
  logic re_mac_rsp_valid;
  logic re_mac_rsp_ready;
  mac_rsp_t re_mac_rsp;
  logic ctr_flush_ready;
  logic ctr_flush_done;
  logic mac_flush_ready;
  logic mac_flush_done;
  logic ctr_changed;
  logic ctr_owed;
  logic mac_owed;

  // Q-channel controller
  logic qreq_n_sync;
  logic q_stop;
  logic q_busy;
  logic q_quiesced;
  logic q_clean_set;
  logic q_drained;
  logic q_ctr_flush_valid;
  logic q_ctr_drop_valid;
  logic q_node_flush_valid;
  logic q_node_flush_done;
  logic q_node_drop;
  logic q_mac_flush_valid;
  logic q_mac_drop_valid;
  logic cache_walk_valid;
  logic cache_walk_ready;
  walk_req_t cache_walk;
  logic key_in_valid;

  // Statistics, interrupts and power
  logic ctr_stat_hit;
  logic ctr_stat_miss;
  logic ctr_stat_ovf_limit;
  logic ctr_stat_ovf_full;
  logic ctr_stat_rebase;
  logic ctr_stat_uneven;
  logic mac_stat_hit;
  logic mac_stat_miss;
  logic node_stat_hit;
  logic node_stat_miss;
  logic [1:0] dn_stat_meta_rd;
  logic [1:0] dn_stat_meta_wr;
  logic [2:0] dn_stat_errors;
  logic [CHANNELS-1:0] dn_stat_rd_line;
  logic [CHANNELS-1:0] dn_stat_wr_line;
  logic [STATS-1:0][STAT_INC_W-1:0] stat_event;
  logic [INT_COUNT-1:0] int_event;
  logic [AES_LANES-1:0] aes_clk_en;
  logic ghash_clk_en;
  logic walker_clk_en;
  logic engine_busy;
  logic port_valid;
  logic active;
  logic irq;
  logic qdeny;
  logic s_arvalid;
  logic s_awvalid;

  // Port handshakes before the reset gate
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic [CHANNELS-1:0] m_awvalid;
  logic [CHANNELS-1:0] m_wvalid;
  logic [CHANNELS-1:0] m_bready;
  logic [CHANNELS-1:0] m_arvalid;
  logic [CHANNELS-1:0] m_rready;
  logic pready;
  logic key_ready;
  logic [NUM_KEYS-1:0] slot_start;

  // Glue outputs
  logic init_begin;
  logic init_pending;
  logic key_tree_busy;
  logic node_inval;
  logic tree_valid_clear;
  logic clean_clear;
  logic rd_alloc_fire;
  logic wr_alloc_fire;
  logic rd_rsp_fire;
  logic wr_rsp_fire;
  logic ctr_req_fire;
  logic ctr_rsp_fire;
  logic reenc_pending;
  logic [CHANNELS-1:0] m_ar_fire;
  logic [CHANNELS-1:0] m_r_last_fire;
  logic [CHANNELS-1:0] m_aw_fire;
  logic [CHANNELS-1:0] m_b_fire;
  cause_e err_cause;
  level_t err_level;
  logic [ADDR_W-1:0] err_addr;
  logic tree_top_clk_en;
  logic init_clk_en;
  logic init_aes_valid;
  logic init_aes_ready;
  aes_req_t init_aes_req;

  // Upstream front end
  ume_front_end u_front_end (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_s_awvalid       (s_awvalid),
      .o_s_awready       (s_awready),
      .i_s_awid          (i_s_awid),
      .i_s_awaddr        (i_s_awaddr),
      .i_s_awlen         (i_s_awlen),
      .i_s_awsize        (i_s_awsize),
      .i_s_awburst       (i_s_awburst),
      .i_s_awlock        (i_s_awlock),
      .i_s_awcache       (i_s_awcache),
      .i_s_awprot        (i_s_awprot),
      .i_s_awqos         (i_s_awqos),
      .i_s_awuser        (i_s_awuser),
      .i_s_wvalid        (i_s_wvalid),
      .o_s_wready        (s_wready),
      .i_s_wdata         (i_s_wdata),
      .i_s_wstrb         (i_s_wstrb),
      .i_s_wlast         (i_s_wlast),
      .o_s_bvalid        (s_bvalid),
      .i_s_bready        (i_s_bready),
      .o_s_bid           (o_s_bid),
      .o_s_bresp         (o_s_bresp),
      .i_s_arvalid       (s_arvalid),
      .o_s_arready       (s_arready),
      .i_s_arid          (i_s_arid),
      .i_s_araddr        (i_s_araddr),
      .i_s_arlen         (i_s_arlen),
      .i_s_arsize        (i_s_arsize),
      .i_s_arburst       (i_s_arburst),
      .i_s_arlock        (i_s_arlock),
      .i_s_arcache       (i_s_arcache),
      .i_s_arprot        (i_s_arprot),
      .i_s_arqos         (i_s_arqos),
      .i_s_aruser        (i_s_aruser),
      .o_s_rvalid        (s_rvalid),
      .i_s_rready        (i_s_rready),
      .o_s_rid           (o_s_rid),
      .o_s_rdata         (o_s_rdata),
      .o_s_rresp         (o_s_rresp),
      .o_s_rlast         (o_s_rlast),
      .i_cfg             (cfg),
      .i_locked          (locked),
      .i_tree_valid      (tree_valid),
      .i_slot_valid      (slot_valid),
      .i_slot_hold       (slot_hold),
      .i_slot_start      (slot_start),
      .i_init_begin      (init_begin),
      .i_init_accepted   (init_accepted),
      .i_init_active     (init_region_valid),
      .i_init_closed     (init_region_closed),
      .i_init_page       (init_region_page),
      .i_init_pages      (init_region_pages),
      .o_rd_alloc_valid  (rd_alloc_valid),
      .i_rd_alloc_ready  (rd_alloc_ready),
      .i_rd_all_held     (rd_all_held),
      .o_rd_alloc        (rd_alloc),
      .o_rd_alloc_id     (rd_alloc_id),
      .o_rd_alloc_last   (rd_alloc_last),
      .o_rd_alloc_early  (rd_alloc_early),
      .i_rd_alloc_idx    (rd_alloc_idx),
      .o_wr_alloc_valid  (wr_alloc_valid),
      .i_wr_alloc_ready  (wr_alloc_ready),
      .o_wr_alloc        (wr_alloc),
      .o_wr_alloc_id     (wr_alloc_id),
      .o_wr_alloc_early  (wr_alloc_early),
      .i_wr_alloc_idx    (wr_alloc_idx),
      .o_wr_data_valid   (wr_data_valid),
      .o_wr_data_idx     (wr_data_idx),
      .o_wr_data         (wr_data),
      .o_wr_strb         (wr_strb),
      .i_rd_rsp_valid    (rd_rsp_valid),
      .o_rd_rsp_ready    (rd_rsp_ready),
      .i_rd_rsp_idx      (rd_rsp_idx),
      .i_rd_rsp_data     (rd_rsp_data),
      .i_rd_rsp_resp     (rd_rsp_resp),
      .i_wr_rsp_valid    (wr_rsp_valid),
      .o_wr_rsp_ready    (wr_rsp_ready),
      .i_wr_rsp_idx      (wr_rsp_idx),
      .i_wr_rsp_resp     (wr_rsp_resp),
      .o_rd_refuse_valid (rd_refuse_valid),
      .o_rd_refuse_reason(rd_refuse_reason),
      .o_wr_refuse_valid (wr_refuse_valid),
      .o_wr_refuse_reason(wr_refuse_reason),
      .o_slot_busy       (front_slot_busy),
      .o_init_early      (init_front_early),
      .o_init_early_rd   (init_front_early_rd),
      .o_busy            (front_busy)
  );

  // Request tracker
  ume_tracker u_tracker (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_locked        (locked),
      .i_rd_alloc_valid(rd_alloc_valid),
      .o_rd_alloc_ready(rd_alloc_ready),
      .o_rd_all_held   (rd_all_held),
      .i_rd_alloc      (rd_alloc),
      .i_rd_alloc_id   (rd_alloc_id),
      .i_rd_alloc_last (rd_alloc_last),
      .o_rd_alloc_idx  (rd_alloc_idx),
      .i_wr_alloc_valid(wr_alloc_valid),
      .o_wr_alloc_ready(wr_alloc_ready),
      .i_wr_alloc      (wr_alloc),
      .i_wr_alloc_id   (wr_alloc_id),
      .o_wr_alloc_idx  (wr_alloc_idx),
      .i_wr_data_valid (wr_data_valid),
      .i_wr_data_idx   (wr_data_idx),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .o_rd_rsp_valid  (rd_rsp_valid),
      .i_rd_rsp_ready  (rd_rsp_ready),
      .o_rd_rsp_idx    (rd_rsp_idx),
      .o_rd_rsp_data   (rd_rsp_data),
      .o_rd_rsp_resp   (rd_rsp_resp),
      .o_wr_rsp_valid  (wr_rsp_valid),
      .i_wr_rsp_ready  (wr_rsp_ready),
      .o_wr_rsp_idx    (wr_rsp_idx),
      .o_wr_rsp_resp   (wr_rsp_resp),
      .o_ctr_req_valid (ctr_req_valid),
      .i_ctr_req_ready (ctr_req_ready),
      .o_ctr_req       (ctr_req),
      .i_ctr_rsp_valid (ctr_rsp_valid),
      .o_ctr_rsp_ready (ctr_rsp_ready),
      .i_ctr_rsp       (ctr_rsp),
      .o_mac_req_valid (mac_req_valid),
      .i_mac_req_ready (mac_req_ready),
      .o_mac_req       (mac_req),
      .i_mac_rsp_valid (mac_rsp_valid),
      .o_mac_rsp_ready (mac_rsp_ready),
      .i_mac_rsp       (mac_rsp),
      .o_aes_req_valid (aes_req_valid[AES_CL_TRACKER]),
      .i_aes_req_ready (aes_req_ready[AES_CL_TRACKER]),
      .o_aes_req       (aes_req[AES_CL_TRACKER]),
      .i_aes_rsp_valid (aes_rsp_valid[AES_CL_TRACKER]),
      .o_aes_rsp_ready (aes_rsp_ready[AES_CL_TRACKER]),
      .i_aes_rsp       (aes_rsp),
      .o_gh_req_valid  (gh_req_valid[GH_CL_TRACKER]),
      .i_gh_req_ready  (gh_req_ready[GH_CL_TRACKER]),
      .o_gh_req        (gh_req[GH_CL_TRACKER]),
      .i_gh_rsp_valid  (gh_rsp_valid[GH_CL_TRACKER]),
      .o_gh_rsp_ready  (gh_rsp_ready[GH_CL_TRACKER]),
      .i_gh_rsp        (gh_rsp),
      .i_chan          (chan),
      .o_dn_req_valid  (trk_dn_req_valid),
      .i_dn_req_ready  (trk_dn_req_ready),
      .o_dn_req        (trk_dn_req),
      .i_dn_rsp_valid  (dn_rsp_valid[DN_SRC_TRACKER]),
      .i_dn_rsp        (dn_rsp[DN_SRC_TRACKER]),
      .i_dn_rd_valid   (trk_dn_rd_valid),
      .i_dn_rd         (trk_dn_rd),
      .o_err_valid     (err_valid[ERR_TRACKER]),
      .o_err           (err[ERR_TRACKER]),
      .o_refuse_valid  (trk_refuse_valid),
      .o_refuse_reason (trk_refuse_reason),
      .o_slot_busy     (tracker_slot_busy),
      .i_reenc_active  (reenc_trk_active),
      .i_reenc_page    (reenc_trk_page),
      .o_reenc_hold    (reenc_hold),
      .i_init_active   (init_region_valid),
      .i_init_page     (init_region_page),
      .i_init_pages    (init_region_pages),
      .o_rd_init_wait  (trk_rd_init_wait),
      .o_wr_init_wait  (trk_wr_init_wait),
      .o_busy          (tracker_busy)
  );

  // Counter cache
  ume_ctr_cache u_ctr_cache (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_req_valid      (ctr_req_valid),
      .o_req_ready      (ctr_req_ready),
      .i_req            (ctr_req),
      .o_rsp_valid      (ctr_rsp_valid),
      .i_rsp_ready      (ctr_rsp_ready),
      .o_rsp            (ctr_rsp),
      .o_walk_valid     (cache_walk_valid),
      .i_walk_ready     (cache_walk_ready),
      .o_walk           (cache_walk),
      .i_walk_rsp_valid (walk_rsp_valid),
      .o_walk_rsp_ready (walk_rsp_ready),
      .i_walk_rsp       (walk_rsp),
      .o_dn_valid       (dn_req_valid[DN_SRC_CTR]),
      .i_dn_ready       (dn_req_ready[DN_SRC_CTR]),
      .o_dn             (dn_req[DN_SRC_CTR]),
      .i_dn_rsp_valid   (dn_rsp_valid[DN_SRC_CTR]),
      .i_dn_rsp         (dn_rsp[DN_SRC_CTR]),
      .o_reenc_valid    (reenc_valid),
      .i_reenc_ready    (reenc_ready),
      .o_reenc          (reenc),
      .i_reenc_done     (reenc_done),
      .i_reenc_done_page(reenc_done_page),
      .o_hwm_valid      (hwm_valid[MARK_CTR]),
      .o_hwm_major      (hwm_value[MARK_CTR]),
      .i_flush_valid    (q_ctr_flush_valid),
      .o_flush_ready    (ctr_flush_ready),
      .o_flush_done     (ctr_flush_done),
      .i_inv_valid      (ctr_inv_valid),
      .o_inv_ready      (ctr_inv_ready),
      .i_inv_first_page (ctr_inv_first_page),
      .i_inv_pages      (ctr_inv_pages),
      .o_inv_done       (ctr_inv_done),
      .o_owed           (ctr_owed),
      .i_edge_valid     (edge_valid),
      .o_edge_ready     (edge_ready),
      .i_edge           (edge_req),
      .o_edge_done      (edge_done),
      .o_edge_fail      (edge_fail),
      .o_stat_hit       (ctr_stat_hit),
      .o_stat_miss      (ctr_stat_miss),
      .o_stat_ovf_limit (ctr_stat_ovf_limit),
      .o_stat_ovf_full  (ctr_stat_ovf_full),
      .o_stat_rebase    (ctr_stat_rebase),
      .o_stat_uneven    (ctr_stat_uneven),
      .o_changed        (ctr_changed),
      .o_err_valid      (err_valid[ERR_CTR]),
      .o_err            (err[ERR_CTR])
  );

  // MAC cache
  ume_mac_cache u_mac_cache (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_trk_req_valid (mac_req_valid),
      .o_trk_req_ready (mac_req_ready),
      .i_trk_req       (mac_req),
      .o_trk_rsp_valid (mac_rsp_valid),
      .i_trk_rsp_ready (mac_rsp_ready),
      .o_trk_rsp       (mac_rsp),
      .i_re_req_valid  (re_mac_req_valid),
      .o_re_req_ready  (re_mac_req_ready),
      .i_re_req        (re_mac_req),
      .o_re_rsp_valid  (re_mac_rsp_valid),
      .i_re_rsp_ready  (re_mac_rsp_ready),
      .o_re_rsp        (re_mac_rsp),
      .o_dn_valid      (dn_req_valid[DN_SRC_MAC]),
      .i_dn_ready      (dn_req_ready[DN_SRC_MAC]),
      .o_dn            (dn_req[DN_SRC_MAC]),
      .i_dn_rsp_valid  (dn_rsp_valid[DN_SRC_MAC]),
      .i_dn_rsp        (dn_rsp[DN_SRC_MAC]),
      .i_flush_valid   (q_mac_flush_valid),
      .o_flush_ready   (mac_flush_ready),
      .o_flush_done    (mac_flush_done),
      .i_inv_valid     (mac_inv_valid),
      .o_inv_ready     (mac_inv_ready),
      .i_inv_first_page(mac_inv_first_page),
      .i_inv_pages     (mac_inv_pages),
      .o_inv_done      (mac_inv_done),
      .o_owed          (mac_owed),
      .o_stat_hit      (mac_stat_hit),
      .o_stat_miss     (mac_stat_miss),
      .o_err_valid     (err_valid[ERR_MAC]),
      .o_err           (err[ERR_MAC])
  );

  // Tree walker and node cache
  ume_walker u_walker (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_test_en       (i_test_en),
      .i_meta_base     (cfg.meta_base),
      .i_locked        (locked),
      .i_inval         (node_inval),
      .o_inval_done    (node_drop_done),
      .i_span          (node_drop_span),
      .i_init_valid    (init_walk_valid),
      .o_init_ready    (init_walk_ready),
      .i_init_walk     (init_walk),
      .o_init_busy     (init_walks_busy),
      .i_walk_req_valid(walk_req_valid),
      .o_walk_req_ready(walk_req_ready),
      .i_walk_req      (walk_req),
      .o_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp_ready(walk_rsp_ready),
      .o_walk_rsp      (walk_rsp),
      .o_top_rd_level  (top_rd_level),
      .o_top_rd_index  (top_rd_index),
      .i_top_rd_node   (top_rd_node),
      .o_top_wr_valid  (top_wr_valid),
      .o_top_wr_level  (top_wr_level),
      .o_top_wr_index  (top_wr_index),
      .o_top_wr_entry  (top_wr_entry),
      .o_top_wr_mac    (top_wr_mac),
      .o_dn_req_valid  (dn_req_valid[DN_SRC_WALKER]),
      .i_dn_req_ready  (dn_req_ready[DN_SRC_WALKER]),
      .o_dn_req        (dn_req[DN_SRC_WALKER]),
      .i_dn_rsp_valid  (dn_rsp_valid[DN_SRC_WALKER]),
      .i_dn_rsp        (dn_rsp[DN_SRC_WALKER]),
      .o_gh_req_valid  (gh_req_valid[GH_CL_WALKER]),
      .i_gh_req_ready  (gh_req_ready[GH_CL_WALKER]),
      .o_gh_req        (gh_req[GH_CL_WALKER]),
      .i_gh_rsp_valid  (gh_rsp_valid[GH_CL_WALKER]),
      .o_gh_rsp_ready  (gh_rsp_ready[GH_CL_WALKER]),
      .i_gh_rsp        (gh_rsp),
      .o_aes_req_valid (aes_req_valid[AES_CL_WALKER]),
      .i_aes_req_ready (aes_req_ready[AES_CL_WALKER]),
      .o_aes_req       (aes_req[AES_CL_WALKER]),
      .i_aes_rsp_valid (aes_rsp_valid[AES_CL_WALKER]),
      .o_aes_rsp_ready (aes_rsp_ready[AES_CL_WALKER]),
      .i_aes_rsp       (aes_rsp),
      .o_err_valid     (err_valid[ERR_WALKER]),
      .o_err           (err[ERR_WALKER]),
      .o_stat_node_hit (node_stat_hit),
      .o_stat_node_miss(node_stat_miss),
      .o_clk_en        (walker_clk_en)
  );

  // Clock gate of the tree top
  logic tree_top_gclk;

  ume_clock_gate u_tree_top_gate (
      .i_clk    (i_clk),
      .i_en     (tree_top_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (tree_top_gclk)
  );

  // On-chip tree levels, flags and error log
  ume_tree_top #(
      .ERR_SOURCES (ERR_SOURCES),
      .MARK_SOURCES(MARK_SOURCES)
  ) u_tree_top (
      .i_clk             (tree_top_gclk),
      .i_rst_n           (rst_n),
      .i_cold_rst_n      (cold_rst_n),
      .i_rd_level        (top_rd_level),
      .i_rd_index        (top_rd_index),
      .o_rd_node         (top_rd_node),
      .i_wr_valid        (top_wr_valid),
      .i_wr_level        (top_wr_level),
      .i_wr_index        (top_wr_index),
      .i_wr_entry        (top_wr_entry),
      .i_wr_mac          (top_wr_mac),
      .i_init_valid      (init_top_valid),
      .i_init_level      (init_top_level),
      .i_init_index      (init_top_index),
      .i_init_node       (init_top_node),
      .i_hwm_valid       (hwm_valid),
      .i_hwm_value       (hwm_value),
      .o_hwm             (hwm),
      .i_tree_valid_set  (init_tree_valid_set),
      .i_tree_valid_clear(tree_valid_clear),
      .i_clean_set       (q_clean_set),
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

  // AES pool
  ume_aes_pool u_aes_pool (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_test_en     (i_test_en),
      .i_req_valid   (aes_req_valid),
      .o_req_ready   (aes_req_ready),
      .i_req         (aes_req),
      .o_rsp_valid   (aes_rsp_valid),
      .i_rsp_ready   (aes_rsp_ready),
      .o_rsp         (aes_rsp),
      .o_key_rd_valid(aes_key_rd_valid),
      .i_key_rd_ready(aes_key_rd_ready),
      .o_key_rd_sel  (aes_key_rd_sel),
      .i_key         (aes_key),
      .i_round_key   (aes_round_key),
      .o_lane_clk_en (aes_clk_en)
  );

  // GHASH unit
  ume_ghash u_ghash (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_test_en      (i_test_en),
      .i_req_valid    (gh_req_valid),
      .o_req_ready    (gh_req_ready),
      .i_req          (gh_req),
      .o_rsp_valid    (gh_rsp_valid),
      .i_rsp_ready    (gh_rsp_ready),
      .o_rsp          (gh_rsp),
      .i_pow_valid    (pow_valid),
      .o_pow_ready    (pow_ready),
      .i_pow_operand  (pow_operand),
      .o_pow_rsp_valid(pow_rsp_valid),
      .i_pow_rsp_ready(pow_rsp_ready),
      .o_pow_result   (pow_result),
      .o_key_rd_valid (gh_key_rd_valid),
      .i_key_rd_ready (gh_key_rd_ready),
      .o_key_rd_sel   (gh_key_rd_sel),
      .i_powers       (gh_powers),
      .o_clk_en       (ghash_clk_en)
  );

  // Key table
  ume_key_table u_key_table (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cold_rst_n    (cold_rst_n),
      .i_key_valid     (key_in_valid),
      .o_key_ready     (key_ready),
      .i_key_id        (i_key_id),
      .i_key_tree      (i_key_tree),
      .i_key_value     (i_key_value),
      .i_tree_valid    (key_tree_busy),
      .o_tree_key_valid(tree_key_valid),
      .o_load_busy     (key_load_busy),
      .o_key_refused   (key_refused),
      .o_slot_valid    (slot_valid),
      .o_slot_hold     (slot_hold),
      .i_slot_busy     (slot_busy),
      .i_aes_rd_valid  (aes_key_rd_valid),
      .o_aes_rd_ready  (aes_key_rd_ready),
      .i_aes_rd_sel    (aes_key_rd_sel),
      .o_aes_key       (aes_key),
      .o_aes_round_key (aes_round_key),
      .i_gh_rd_valid   (gh_key_rd_valid),
      .o_gh_rd_ready   (gh_key_rd_ready),
      .i_gh_rd_sel     (gh_key_rd_sel),
      .o_gh_powers     (gh_powers),
      .o_aes_req_valid (aes_req_valid[AES_CL_KEYS]),
      .i_aes_req_ready (aes_req_ready[AES_CL_KEYS]),
      .o_aes_req       (aes_req[AES_CL_KEYS]),
      .i_aes_rsp_valid (aes_rsp_valid[AES_CL_KEYS]),
      .o_aes_rsp_ready (aes_rsp_ready[AES_CL_KEYS]),
      .i_aes_rsp       (aes_rsp),
      .o_pow_valid     (pow_valid),
      .i_pow_ready     (pow_ready),
      .o_pow_operand   (pow_operand),
      .i_pow_rsp_valid (pow_rsp_valid),
      .o_pow_rsp_ready (pow_rsp_ready),
      .i_pow_result    (pow_result)
  );

  // Cache drops for initialization
  // The engine holds each drop request until it sees the done pulse, one
  // cycle after the cache is ready again, so each drop is sent only once.
  ume_cmd_once u_ctr_drop (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_req  (init_ctr_drop),
      .o_valid(init_ctr_inv_valid),
      .i_ready(ctr_inv_ready)
  );

  ume_cmd_once u_mac_drop (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_req  (init_mac_drop),
      .o_valid(init_mac_inv_valid),
      .i_ready(mac_inv_ready)
  );

  // Wait for the lines allocated before the region and for re-encryption
  ume_init_drain u_init_drain (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_region_valid  (init_region_valid),
      .i_rd_alloc      (rd_alloc_fire),
      .i_rd_alloc_early(rd_alloc_early),
      .i_rd_alloc_idx  (rd_alloc_idx),
      .i_rd_done       (rd_rsp_fire),
      .i_rd_done_idx   (rd_rsp_idx),
      .i_wr_alloc      (wr_alloc_fire),
      .i_wr_alloc_idx  (wr_alloc_idx),
      .i_wr_done       (wr_rsp_fire),
      .i_wr_done_idx   (wr_rsp_idx),
      .i_rd_wait       (trk_rd_init_wait),
      .i_wr_wait       (trk_wr_init_wait),
      .i_front_early   (init_front_early_rd),
      .i_reenc_busy    (reenc_pending),
      .o_drained       (init_region_drained),
      .o_closed        (init_region_closed)
  );

  // Clock gate of the initialization engine
  logic init_gclk;

  ume_clock_gate u_init_gate (
      .i_clk    (i_clk),
      .i_en     (init_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (init_gclk)
  );

  // Initialization engine
  ume_init u_init (
      .i_clk           (init_gclk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_cmd_valid     (init_cmd_valid),
      .o_cmd_ready     (init_cmd_ready),
      .i_cmd_page      (init_cmd_page),
      .i_cmd_pages     (init_cmd_pages),
      .i_cmd_key_id    (init_cmd_key_id),
      .o_busy          (init_busy),
      .o_accepted      (init_accepted),
      .o_key_id        (init_key_id),
      .o_done          (init_done),
      .o_refused       (init_refused),
      .o_failed        (init_failed),
      .i_locked        (locked),
      .i_quiesce_req   (q_stop),
      .i_slot_valid    (slot_valid),
      .i_tree_key_valid(tree_key_valid),
      .i_tree_valid    (tree_valid),
      .o_region_valid  (init_region_valid),
      .o_region_page   (init_region_page),
      .o_region_pages  (init_region_pages),
      .o_span          (init_span),
      .i_region_drained(init_region_drained),
      .o_ctr_drop      (init_ctr_drop),
      .i_ctr_drop_done (ctr_inv_done),
      .o_mac_drop      (init_mac_drop),
      .i_mac_drop_done (mac_inv_done),
      .o_node_drop     (init_node_drop),
      .i_node_drop_done(node_drop_done),
      .o_edge_valid    (edge_valid),
      .i_edge_ready    (edge_ready),
      .o_edge          (edge_req),
      .i_edge_done     (edge_done),
      .i_edge_fail     (edge_fail),
      .o_walk_valid    (init_walk_valid),
      .i_walk_ready    (init_walk_ready),
      .o_walk          (init_walk),
      .i_walks_busy    (init_walks_busy),
      .i_hwm           (hwm),
      .o_hwm_valid     (hwm_valid[MARK_INIT]),
      .o_hwm_value     (hwm_value[MARK_INIT]),
      .o_top_valid     (init_top_valid),
      .o_top_level     (init_top_level),
      .o_top_index     (init_top_index),
      .o_top_node      (init_top_node),
      .o_tree_valid_set(init_tree_valid_set),
      .o_clean_clear   (init_clean_clear),
      .o_aes_req_valid (init_aes_valid),
      .i_aes_req_ready (init_aes_ready),
      .o_aes_req       (init_aes_req),
      .i_aes_rsp_valid (aes_rsp_valid[AES_CL_INIT]),
      .o_aes_rsp_ready (aes_rsp_ready[AES_CL_INIT]),
      .i_aes_rsp       (aes_rsp),
      .o_gh_req_valid  (gh_req_valid[GH_CL_INIT]),
      .i_gh_req_ready  (gh_req_ready[GH_CL_INIT]),
      .o_gh_req        (gh_req[GH_CL_INIT]),
      .i_gh_rsp_valid  (gh_rsp_valid[GH_CL_INIT]),
      .o_gh_rsp_ready  (gh_rsp_ready[GH_CL_INIT]),
      .i_gh_rsp        (gh_rsp),
      .o_dn_req_valid  (dn_req_valid[DN_SRC_INIT]),
      .i_dn_req_ready  (dn_req_ready[DN_SRC_INIT]),
      .o_dn_req        (dn_req[DN_SRC_INIT]),
      .i_dn_rsp_valid  (dn_rsp_valid[DN_SRC_INIT]),
      .i_dn_rsp        (dn_rsp[DN_SRC_INIT]),
      .o_err_valid     (err_valid[ERR_INIT]),
      .o_err           (err[ERR_INIT])
  );

  // Overflowing line for the re-encryption engine
  // The counter cache hands over the old counters without the line that
  // overflowed, so the line is taken from the overflow response by its tag.
  ume_reenc_line u_reenc_line (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_ctr_req_fire    (ctr_req_fire),
      .i_ctr_req_tag     (ctr_req.tag),
      .i_ctr_req_line    (ctr_req.line),
      .i_ctr_rsp_fire    (ctr_rsp_fire),
      .i_ctr_rsp_tag     (ctr_rsp.tag),
      .i_ctr_rsp_overflow(ctr_rsp.overflow),
      .i_valid           (reenc_valid),
      .o_ready           (reenc_ready),
      .o_valid           (reenc_start_valid),
      .i_ready           (reenc_start_ready),
      .o_line            (reenc_line)
  );

  // Re-encryption engine
  ume_reenc u_reenc (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_test_en      (i_test_en),
      .i_cfg          (cfg),
      .i_locked       (locked),
      .i_req_valid    (reenc_start_valid),
      .o_req_ready    (reenc_start_ready),
      .i_req          (reenc),
      .i_req_line     (reenc_line),
      .o_done         (reenc_done),
      .o_done_page    (reenc_done_page),
      .o_trk_active   (reenc_trk_active),
      .o_trk_page     (reenc_trk_page),
      .i_trk_hold     (reenc_hold),
      .o_mac_req_valid(re_mac_req_valid),
      .i_mac_req_ready(re_mac_req_ready),
      .o_mac_req      (re_mac_req),
      .i_mac_rsp_valid(re_mac_rsp_valid),
      .o_mac_rsp_ready(re_mac_rsp_ready),
      .i_mac_rsp      (re_mac_rsp),
      .o_aes_req_valid(aes_req_valid[AES_CL_REENC]),
      .i_aes_req_ready(aes_req_ready[AES_CL_REENC]),
      .o_aes_req      (aes_req[AES_CL_REENC]),
      .i_aes_rsp_valid(aes_rsp_valid[AES_CL_REENC]),
      .o_aes_rsp_ready(aes_rsp_ready[AES_CL_REENC]),
      .i_aes_rsp      (aes_rsp),
      .o_gh_req_valid (gh_req_valid[GH_CL_REENC]),
      .i_gh_req_ready (gh_req_ready[GH_CL_REENC]),
      .o_gh_req       (gh_req[GH_CL_REENC]),
      .i_gh_rsp_valid (gh_rsp_valid[GH_CL_REENC]),
      .o_gh_rsp_ready (gh_rsp_ready[GH_CL_REENC]),
      .i_gh_rsp       (gh_rsp),
      .o_dn_req_valid (dn_req_valid[DN_SRC_REENC]),
      .i_dn_req_ready (dn_req_ready[DN_SRC_REENC]),
      .o_dn_req       (dn_req[DN_SRC_REENC]),
      .i_dn_rsp_valid (dn_rsp_valid[DN_SRC_REENC]),
      .i_dn_rsp       (dn_rsp[DN_SRC_REENC]),
      .o_err_valid    (err_valid[ERR_REENC]),
      .o_err          (err[ERR_REENC]),
      .o_busy         (reenc_busy),
      .o_slot_busy    (reenc_slot_busy),
      .o_clk_en       (reenc_clk_en)
  );

  // Downstream ports as arrays by channel
  logic [CHANNELS-1:0][M_ID_W-1:0] m_awid;
  logic [CHANNELS-1:0][ADDR_W-1:0] m_awaddr;
  logic [CHANNELS-1:0][7:0] m_awlen;
  logic [CHANNELS-1:0][2:0] m_awsize;
  logic [CHANNELS-1:0][1:0] m_awburst;
  logic [CHANNELS-1:0][3:0] m_awcache;
  logic [CHANNELS-1:0][2:0] m_awprot;
  logic [CHANNELS-1:0][DATA_W-1:0] m_wdata;
  logic [CHANNELS-1:0][STRB_W-1:0] m_wstrb;
  logic [CHANNELS-1:0] m_wlast;
  logic [CHANNELS-1:0][M_ID_W-1:0] m_arid;
  logic [CHANNELS-1:0][ADDR_W-1:0] m_araddr;
  logic [CHANNELS-1:0][7:0] m_arlen;
  logic [CHANNELS-1:0][2:0] m_arsize;
  logic [CHANNELS-1:0][1:0] m_arburst;
  logic [CHANNELS-1:0][3:0] m_arcache;
  logic [CHANNELS-1:0][2:0] m_arprot;
  logic [CHANNELS-1:0] m_awready;
  logic [CHANNELS-1:0] m_wready;
  logic [CHANNELS-1:0] m_bvalid;
  logic [CHANNELS-1:0][M_ID_W-1:0] m_bid;
  logic [CHANNELS-1:0][1:0] m_bresp;
  logic [CHANNELS-1:0] m_arready;
  logic [CHANNELS-1:0] m_rvalid;
  logic [CHANNELS-1:0][M_ID_W-1:0] m_rid;
  logic [CHANNELS-1:0][DATA_W-1:0] m_rdata;
  logic [CHANNELS-1:0][1:0] m_rresp;
  logic [CHANNELS-1:0] m_rlast;

  assign o_m0_awid = m_awid[0];
  assign o_m1_awid = m_awid[1];
  assign o_m0_awaddr = m_awaddr[0];
  assign o_m1_awaddr = m_awaddr[1];
  assign o_m0_awlen = m_awlen[0];
  assign o_m1_awlen = m_awlen[1];
  assign o_m0_awsize = m_awsize[0];
  assign o_m1_awsize = m_awsize[1];
  assign o_m0_awburst = m_awburst[0];
  assign o_m1_awburst = m_awburst[1];
  assign o_m0_awcache = m_awcache[0];
  assign o_m1_awcache = m_awcache[1];
  assign o_m0_awprot = m_awprot[0];
  assign o_m1_awprot = m_awprot[1];
  assign o_m0_wdata = m_wdata[0];
  assign o_m1_wdata = m_wdata[1];
  assign o_m0_wstrb = m_wstrb[0];
  assign o_m1_wstrb = m_wstrb[1];
  assign o_m0_wlast = m_wlast[0];
  assign o_m1_wlast = m_wlast[1];
  assign o_m0_arid = m_arid[0];
  assign o_m1_arid = m_arid[1];
  assign o_m0_araddr = m_araddr[0];
  assign o_m1_araddr = m_araddr[1];
  assign o_m0_arlen = m_arlen[0];
  assign o_m1_arlen = m_arlen[1];
  assign o_m0_arsize = m_arsize[0];
  assign o_m1_arsize = m_arsize[1];
  assign o_m0_arburst = m_arburst[0];
  assign o_m1_arburst = m_arburst[1];
  assign o_m0_arcache = m_arcache[0];
  assign o_m1_arcache = m_arcache[1];
  assign o_m0_arprot = m_arprot[0];
  assign o_m1_arprot = m_arprot[1];

  assign m_awready = {i_m1_awready, i_m0_awready};
  assign m_wready = {i_m1_wready, i_m0_wready};
  assign m_bvalid = {i_m1_bvalid, i_m0_bvalid};
  assign m_bid = {i_m1_bid, i_m0_bid};
  assign m_bresp = {i_m1_bresp, i_m0_bresp};
  assign m_arready = {i_m1_arready, i_m0_arready};
  assign m_rvalid = {i_m1_rvalid, i_m0_rvalid};
  assign m_rid = {i_m1_rid, i_m0_rid};
  assign m_rdata = {i_m1_rdata, i_m0_rdata};
  assign m_rresp = {i_m1_rresp, i_m0_rresp};
  assign m_rlast = {i_m1_rlast, i_m0_rlast};

  // The tracker has its own port per channel
  assign dn_req_valid[DN_SRC_TRACKER] = 1'b0;
  assign dn_req[DN_SRC_TRACKER] = '0;

  // Downstream channels
  ume_dn_channels u_dn (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_test_en       (i_test_en),
      .i_cfg           (cfg),
      .i_chan          (chan),
      .i_locked        (locked),
      .i_trk_req_valid (trk_dn_req_valid),
      .o_trk_req_ready (trk_dn_req_ready),
      .i_trk_req       (trk_dn_req),
      .i_req_valid     (dn_req_valid),
      .o_req_ready     (dn_req_ready),
      .i_req           (dn_req),
      .o_rsp_valid     (dn_rsp_valid),
      .o_rsp           (dn_rsp),
      .o_trk_rd_valid  (trk_dn_rd_valid),
      .o_trk_rd        (trk_dn_rd),
      .o_m_awvalid     (m_awvalid),
      .i_m_awready     (m_awready),
      .o_m_awid        (m_awid),
      .o_m_awaddr      (m_awaddr),
      .o_m_awlen       (m_awlen),
      .o_m_awsize      (m_awsize),
      .o_m_awburst     (m_awburst),
      .o_m_awcache     (m_awcache),
      .o_m_awprot      (m_awprot),
      .o_m_wvalid      (m_wvalid),
      .i_m_wready      (m_wready),
      .o_m_wdata       (m_wdata),
      .o_m_wstrb       (m_wstrb),
      .o_m_wlast       (m_wlast),
      .i_m_bvalid      (m_bvalid),
      .o_m_bready      (m_bready),
      .i_m_bid         (m_bid),
      .i_m_bresp       (m_bresp),
      .o_m_arvalid     (m_arvalid),
      .i_m_arready     (m_arready),
      .o_m_arid        (m_arid),
      .o_m_araddr      (m_araddr),
      .o_m_arlen       (m_arlen),
      .o_m_arsize      (m_arsize),
      .o_m_arburst     (m_arburst),
      .o_m_arcache     (m_arcache),
      .o_m_arprot      (m_arprot),
      .i_m_rvalid      (m_rvalid),
      .o_m_rready      (m_rready),
      .i_m_rid         (m_rid),
      .i_m_rdata       (m_rdata),
      .i_m_rresp       (m_rresp),
      .i_m_rlast       (m_rlast),
      .o_ch1_clk_en    (dn1_clk_en),
      .o_stat_rd_line  (dn_stat_rd_line),
      .o_stat_wr_line  (dn_stat_wr_line),
      .o_stat_meta_rd  (dn_stat_meta_rd),
      .o_stat_meta_wr  (dn_stat_meta_wr),
      .o_stat_dn_errors(dn_stat_errors)
  );

  // Activity for QACTIVE
  ume_activity u_activity (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_port_valid   (port_valid),
      .i_busy         (engine_busy),
      .i_m_ar_fire    (m_ar_fire),
      .i_m_r_last_fire(m_r_last_fire),
      .i_m_aw_fire    (m_aw_fire),
      .i_m_b_fire     (m_b_fire),
      .o_active       (active)
  );

  // Q-channel controller
  ume_qchannel u_qchannel (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_qreq_n          (i_qreq_n),
      .o_qaccept_n       (o_qaccept_n),
      .o_qdeny           (qdeny),
      .o_qreq_n_sync     (qreq_n_sync),
      .i_init_busy       (init_pending),
      .i_locked          (locked),
      .i_drained         (q_drained),
      .i_walker_busy     (walker_clk_en),
      .o_stop            (q_stop),
      .o_busy            (q_busy),
      .o_quiesced        (q_quiesced),
      .o_clean_set       (q_clean_set),
      .o_ctr_flush_valid (q_ctr_flush_valid),
      .i_ctr_flush_ready (ctr_flush_ready),
      .i_ctr_flush_done  (ctr_flush_done),
      .o_ctr_drop_valid  (q_ctr_drop_valid),
      .i_ctr_drop_ready  (ctr_inv_ready),
      .i_ctr_drop_done   (ctr_inv_done),
      .o_node_flush_valid(q_node_flush_valid),
      .i_node_flush_ready(walk_req_ready),
      .i_node_flush_done (q_node_flush_done),
      .o_node_drop       (q_node_drop),
      .i_node_drop_done  (node_drop_done),
      .o_mac_flush_valid (q_mac_flush_valid),
      .i_mac_flush_ready (mac_flush_ready),
      .i_mac_flush_done  (mac_flush_done),
      .o_mac_drop_valid  (q_mac_drop_valid),
      .i_mac_drop_ready  (mac_inv_ready),
      .i_mac_drop_done   (mac_inv_done)
  );

  // Register block
  ume_regs #(
      .STAT_INC_W        (STAT_INC_W),
      .DATA_WEIGHT_RESET (4'd4),
      .META_WEIGHT_RESET (4'd2),
      .META_CREDITS_RESET(5'd8)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cold_rst_n    (cold_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_pready        (pready),
      .o_prdata        (o_prdata),
      .o_pslverr       (o_pslverr),
      .o_cfg           (cfg),
      .i_tree_valid    (tree_valid),
      .i_locked        (locked),
      .i_clean         (clean),
      .i_tree_key_valid(tree_key_valid),
      .i_key_load_busy (key_load_busy),
      .i_reenc_busy    (reenc_busy),
      .i_slot_valid    (slot_valid),
      .o_init_valid    (init_cmd_valid),
      .i_init_ready    (init_cmd_ready),
      .o_init_page     (init_cmd_page),
      .o_init_pages    (init_cmd_pages),
      .o_init_key_id   (init_cmd_key_id),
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
      .i_quiesced      (q_quiesced),
      .i_chan          (chan)
  );

  // Resets, port gating, events and the links between units
  ume_top_glue #(
      .ERR_SOURCES(ERR_SOURCES),
      .INT_COUNT  (INT_COUNT),
      .STAT_INC_W (STAT_INC_W)
  ) u_glue (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_warm_rst_n         (i_warm_rst_n),
      .o_rst_n              (rst_n),
      .i_strap_channels     (i_strap_channels),
      .i_strap_granule      (i_strap_granule),
      .o_chan               (chan),
      .i_s_arvalid          (i_s_arvalid),
      .i_s_awvalid          (i_s_awvalid),
      .i_s_wvalid           (i_s_wvalid),
      .o_s_arvalid          (s_arvalid),
      .o_s_awvalid          (s_awvalid),
      .i_s_awready          (s_awready),
      .i_s_wready           (s_wready),
      .i_s_bvalid           (s_bvalid),
      .i_s_arready          (s_arready),
      .i_s_rvalid           (s_rvalid),
      .i_m_awvalid          (m_awvalid),
      .i_m_wvalid           (m_wvalid),
      .i_m_bready           (m_bready),
      .i_m_arvalid          (m_arvalid),
      .i_m_rready           (m_rready),
      .i_pready             (pready),
      .i_key_ready          (key_ready),
      .i_irq                (irq),
      .i_qdeny              (qdeny),
      .o_s_awready          (o_s_awready),
      .o_s_wready           (o_s_wready),
      .o_s_bvalid           (o_s_bvalid),
      .o_s_arready          (o_s_arready),
      .o_s_rvalid           (o_s_rvalid),
      .o_m_awvalid          ({o_m1_awvalid, o_m0_awvalid}),
      .o_m_wvalid           ({o_m1_wvalid, o_m0_wvalid}),
      .o_m_bready           ({o_m1_bready, o_m0_bready}),
      .o_m_arvalid          ({o_m1_arvalid, o_m0_arvalid}),
      .o_m_rready           ({o_m1_rready, o_m0_rready}),
      .o_pready             (o_pready),
      .o_key_ready          (o_key_ready),
      .o_irq                (o_irq),
      .o_qdeny              (o_qdeny),
      .i_m_awready          (m_awready),
      .i_m_bvalid           (m_bvalid),
      .i_m_arready          (m_arready),
      .i_m_rvalid           (m_rvalid),
      .i_m_rlast            (m_rlast),
      .o_m_ar_fire          (m_ar_fire),
      .o_m_r_last_fire      (m_r_last_fire),
      .o_m_aw_fire          (m_aw_fire),
      .o_m_b_fire           (m_b_fire),
      .i_key_valid          (i_key_valid),
      .i_key_id             (i_key_id),
      .i_key_tree           (i_key_tree),
      .i_qreq_n_sync        (qreq_n_sync),
      .i_q_stop             (q_stop),
      .i_tree_valid         (tree_valid),
      .i_front_slot_busy    (front_slot_busy),
      .i_tracker_slot_busy  (tracker_slot_busy),
      .i_reenc_slot_busy    (reenc_slot_busy),
      .o_key_in_valid       (key_in_valid),
      .o_slot_start         (slot_start),
      .o_slot_busy          (slot_busy),
      .o_key_tree_busy      (key_tree_busy),
      .i_init_cmd_valid     (init_cmd_valid),
      .i_init_cmd_ready     (init_cmd_ready),
      .i_init_cmd_key_id    (init_cmd_key_id),
      .i_init_busy          (init_busy),
      .i_init_key_id        (init_key_id),
      .o_init_begin         (init_begin),
      .o_init_pending       (init_pending),
      .o_init_clk_en        (init_clk_en),
      .i_init_aes_valid     (init_aes_valid),
      .o_init_aes_ready     (init_aes_ready),
      .i_init_aes_req       (init_aes_req),
      .o_aes_req_valid      (aes_req_valid[AES_CL_INIT]),
      .i_aes_req_ready      (aes_req_ready[AES_CL_INIT]),
      .o_aes_req            (aes_req[AES_CL_INIT]),
      .i_init_ctr_inv_valid (init_ctr_inv_valid),
      .i_q_ctr_drop_valid   (q_ctr_drop_valid),
      .i_init_mac_inv_valid (init_mac_inv_valid),
      .i_q_mac_drop_valid   (q_mac_drop_valid),
      .i_init_region_page   (init_region_page),
      .i_init_region_pages  (init_region_pages),
      .o_ctr_inv_valid      (ctr_inv_valid),
      .o_ctr_inv_first_page (ctr_inv_first_page),
      .o_ctr_inv_pages      (ctr_inv_pages),
      .o_mac_inv_valid      (mac_inv_valid),
      .o_mac_inv_first_page (mac_inv_first_page),
      .o_mac_inv_pages      (mac_inv_pages),
      .i_q_node_flush_valid (q_node_flush_valid),
      .i_cache_walk_valid   (cache_walk_valid),
      .o_cache_walk_ready   (cache_walk_ready),
      .i_cache_walk         (cache_walk),
      .o_walk_req_valid     (walk_req_valid),
      .i_walk_req_ready     (walk_req_ready),
      .o_walk_req           (walk_req),
      .i_walk_rsp_valid     (walk_rsp_valid),
      .i_walk_rsp_ready     (walk_rsp_ready),
      .i_walk_rsp_op        (walk_rsp.op),
      .o_node_flush_done    (q_node_flush_done),
      .i_init_node_drop     (init_node_drop),
      .i_q_node_drop        (q_node_drop),
      .i_init_span          (init_span),
      .o_node_inval         (node_inval),
      .o_node_drop_span     (node_drop_span),
      .i_ctr_hwm_valid      (hwm_valid[MARK_CTR]),
      .i_init_hwm_valid     (hwm_valid[MARK_INIT]),
      .i_win_pages          (cfg.win_pages),
      .i_init_tree_valid_set(init_tree_valid_set),
      .i_init_clean_clear   (init_clean_clear),
      .i_ctr_changed        (ctr_changed),
      .i_q_clean_set        (q_clean_set),
      .i_top_wr_valid       (top_wr_valid),
      .i_init_top_valid     (init_top_valid),
      .o_tree_valid_clear   (tree_valid_clear),
      .o_clean_clear        (clean_clear),
      .o_tree_top_clk_en    (tree_top_clk_en),
      .i_rd_alloc_valid     (rd_alloc_valid),
      .i_rd_alloc_ready     (rd_alloc_ready),
      .i_rd_alloc_cls       (rd_alloc.cls),
      .i_wr_alloc_valid     (wr_alloc_valid),
      .i_wr_alloc_ready     (wr_alloc_ready),
      .i_wr_alloc_cls       (wr_alloc.cls),
      .i_rd_rsp_valid       (rd_rsp_valid),
      .i_rd_rsp_ready       (rd_rsp_ready),
      .i_wr_rsp_valid       (wr_rsp_valid),
      .i_wr_rsp_ready       (wr_rsp_ready),
      .i_ctr_req_valid      (ctr_req_valid),
      .i_ctr_req_ready      (ctr_req_ready),
      .i_ctr_rsp_valid      (ctr_rsp_valid),
      .i_ctr_rsp_ready      (ctr_rsp_ready),
      .o_rd_alloc_fire      (rd_alloc_fire),
      .o_wr_alloc_fire      (wr_alloc_fire),
      .o_rd_rsp_fire        (rd_rsp_fire),
      .o_wr_rsp_fire        (wr_rsp_fire),
      .o_ctr_req_fire       (ctr_req_fire),
      .o_ctr_rsp_fire       (ctr_rsp_fire),
      .i_reenc_busy         (reenc_busy),
      .i_reenc_valid        (reenc_valid),
      .i_reenc_start_valid  (reenc_start_valid),
      .o_reenc_pending      (reenc_pending),
      .i_front_busy         (front_busy),
      .i_tracker_busy       (tracker_busy),
      .i_key_load_busy      (key_load_busy),
      .i_walker_busy        (walker_clk_en),
      .i_q_busy             (q_busy),
      .i_ctr_owed           (ctr_owed),
      .i_mac_owed           (mac_owed),
      .o_port_valid         (port_valid),
      .o_engine_busy        (engine_busy),
      .o_drained            (q_drained),
      .i_err_valid          (err_valid),
      .i_err_clear          (err_clear),
      .i_log_valid          (log_valid),
      .i_log_cause          (log_cause),
      .i_log_level          (log_level),
      .i_log_addr           (log_addr),
      .o_err_cause          (err_cause),
      .o_err_level          (err_level),
      .o_err_addr           (err_addr),
      .i_key_refused        (key_refused),
      .i_rd_refuse_valid    (rd_refuse_valid),
      .i_wr_refuse_valid    (wr_refuse_valid),
      .i_trk_refuse_valid   (trk_refuse_valid),
      .i_ctr_stat_hit       (ctr_stat_hit),
      .i_ctr_stat_miss      (ctr_stat_miss),
      .i_ctr_stat_ovf_limit (ctr_stat_ovf_limit),
      .i_ctr_stat_ovf_full  (ctr_stat_ovf_full),
      .i_ctr_stat_rebase    (ctr_stat_rebase),
      .i_ctr_stat_uneven    (ctr_stat_uneven),
      .i_mac_stat_hit       (mac_stat_hit),
      .i_mac_stat_miss      (mac_stat_miss),
      .i_node_stat_hit      (node_stat_hit),
      .i_node_stat_miss     (node_stat_miss),
      .i_dn_stat_meta_rd    (dn_stat_meta_rd),
      .i_dn_stat_meta_wr    (dn_stat_meta_wr),
      .i_dn_stat_errors     (dn_stat_errors),
      .i_dn_stat_rd_line    (dn_stat_rd_line),
      .i_dn_stat_wr_line    (dn_stat_wr_line),
      .o_int_event          (int_event),
      .o_stat_event         (stat_event)
  );

  assign o_qactive = active;

  // Outputs of idle ports and the clock-gate enables
  logic unused_outputs;
  assign unused_outputs = ^{
      reenc_clk_en,
      rd_refuse_reason,
      wr_refuse_reason,
      trk_refuse_reason,
      wr_alloc_early,
      init_front_early,
      aes_clk_en,
      ghash_clk_en,
      dn1_clk_en,
      dn_req_ready[DN_SRC_TRACKER]
  };

  // Edge pages between initialization and the counter cache
  a_edge_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      edge_valid && !edge_ready |=> edge_valid && $stable(
      edge_req
  ));
  a_edge_fail_with_done :
  assert property (@(posedge i_clk) disable iff (!rst_n) edge_fail |-> edge_done);

endmodule
