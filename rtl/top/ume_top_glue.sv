// Engine glue logic

module ume_top_glue
  import ume_pkg::*;
#(
    parameter  int unsigned ERR_SOURCES = 6,
    parameter  int unsigned INT_COUNT   = 5,
    parameter  int unsigned STAT_INC_W  = 3,
    localparam int unsigned STATS       = int'(STAT_COUNT)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_warm_rst_n,
    output logic o_rst_n,

    // Channel straps and their captured setting
    input  logic                i_strap_channels,
    input  logic          [1:0] i_strap_granule,
    output chan_setting_t       o_chan,

    // Upstream valids, held off by a quiesce
    input  logic i_s_arvalid,
    input  logic i_s_awvalid,
    input  logic i_s_wvalid,
    output logic o_s_arvalid,
    output logic o_s_awvalid,

    // Handshakes of the units, quieted at the ports during reset
    input logic i_s_awready,
    input logic i_s_wready,
    input logic i_s_bvalid,
    input logic i_s_arready,
    input logic i_s_rvalid,
    input logic [CHANNELS-1:0] i_m_awvalid,
    input logic [CHANNELS-1:0] i_m_wvalid,
    input logic [CHANNELS-1:0] i_m_bready,
    input logic [CHANNELS-1:0] i_m_arvalid,
    input logic [CHANNELS-1:0] i_m_rready,
    input logic i_pready,
    input logic i_key_ready,
    input logic i_irq,
    input logic i_qdeny,
    output logic o_s_awready,
    output logic o_s_wready,
    output logic o_s_bvalid,
    output logic o_s_arready,
    output logic o_s_rvalid,
    output logic [CHANNELS-1:0] o_m_awvalid,
    output logic [CHANNELS-1:0] o_m_wvalid,
    output logic [CHANNELS-1:0] o_m_bready,
    output logic [CHANNELS-1:0] o_m_arvalid,
    output logic [CHANNELS-1:0] o_m_rready,
    output logic o_pready,
    output logic o_key_ready,
    output logic o_irq,
    output logic o_qdeny,

    // Downstream handshakes seen at the ports
    input  logic [CHANNELS-1:0] i_m_awready,
    input  logic [CHANNELS-1:0] i_m_bvalid,
    input  logic [CHANNELS-1:0] i_m_arready,
    input  logic [CHANNELS-1:0] i_m_rvalid,
    input  logic [CHANNELS-1:0] i_m_rlast,
    output logic [CHANNELS-1:0] o_m_ar_fire,
    output logic [CHANNELS-1:0] o_m_r_last_fire,
    output logic [CHANNELS-1:0] o_m_aw_fire,
    output logic [CHANNELS-1:0] o_m_b_fire,

    // Key load port and slot use
    input  logic                   i_key_valid,
    input  key_id_t                i_key_id,
    input  logic                   i_key_tree,
    input  logic                   i_qreq_n_sync,
    input  logic                   i_q_stop,
    input  logic                   i_tree_valid,
    input  logic    [NUM_KEYS-1:0] i_front_slot_busy,
    input  logic    [NUM_KEYS-1:0] i_tracker_slot_busy,
    input  logic    [NUM_KEYS-1:0] i_reenc_slot_busy,
    output logic                   o_key_in_valid,
    output logic    [NUM_KEYS-1:0] o_slot_start,
    output logic    [NUM_KEYS-1:0] o_slot_busy,
    output logic                   o_key_tree_busy,

    // Initialization command, clock enable and AES requests
    input  logic     i_init_cmd_valid,
    input  logic     i_init_cmd_ready,
    input  key_id_t  i_init_cmd_key_id,
    input  logic     i_init_busy,
    input  key_id_t  i_init_key_id,
    output logic     o_init_begin,
    output logic     o_init_pending,
    output logic     o_init_clk_en,
    input  logic     i_init_aes_valid,
    output logic     o_init_aes_ready,
    input  aes_req_t i_init_aes_req,
    output logic     o_aes_req_valid,
    input  logic     i_aes_req_ready,
    output aes_req_t o_aes_req,

    // Cache drops, from initialization or a quiesce
    input  logic                        i_init_ctr_inv_valid,
    input  logic                        i_q_ctr_drop_valid,
    input  logic                        i_init_mac_inv_valid,
    input  logic                        i_q_mac_drop_valid,
    input  page_idx_t                   i_init_region_page,
    input  logic      [WIN_PAGES_W-1:0] i_init_region_pages,
    output logic                        o_ctr_inv_valid,
    output page_idx_t                   o_ctr_inv_first_page,
    output logic      [WIN_PAGES_W-1:0] o_ctr_inv_pages,
    output logic                        o_mac_inv_valid,
    output page_idx_t                   o_mac_inv_first_page,
    output logic      [WIN_PAGES_W-1:0] o_mac_inv_pages,

    // Walker requests and node drops
    input  logic       i_q_node_flush_valid,
    input  logic       i_cache_walk_valid,
    output logic       o_cache_walk_ready,
    input  walk_req_t  i_cache_walk,
    output logic       o_walk_req_valid,
    input  logic       i_walk_req_ready,
    output walk_req_t  o_walk_req,
    input  logic       i_walk_rsp_valid,
    input  logic       i_walk_rsp_ready,
    input  walk_op_e   i_walk_rsp_op,
    output logic       o_node_flush_done,
    input  logic       i_init_node_drop,
    input  logic       i_q_node_drop,
    input  init_span_t i_init_span,
    output logic       o_node_inval,
    output init_span_t o_node_drop_span,

    // Tree top: marks, flags and clock enable
    input  logic                   i_ctr_hwm_valid,
    input  logic                   i_init_hwm_valid,
    input  logic [WIN_PAGES_W-1:0] i_win_pages,
    input  logic                   i_init_tree_valid_set,
    input  logic                   i_init_clean_clear,
    input  logic                   i_ctr_changed,
    input  logic                   i_q_clean_set,
    input  logic                   i_top_wr_valid,
    input  logic                   i_init_top_valid,
    output logic                   o_tree_valid_clear,
    output logic                   o_clean_clear,
    output logic                   o_tree_top_clk_en,

    // Lines in flight, for the initialization drain and re-encryption
    input  logic     i_rd_alloc_valid,
    input  logic     i_rd_alloc_ready,
    input  trk_cls_e i_rd_alloc_cls,
    input  logic     i_wr_alloc_valid,
    input  logic     i_wr_alloc_ready,
    input  trk_cls_e i_wr_alloc_cls,
    input  logic     i_rd_rsp_valid,
    input  logic     i_rd_rsp_ready,
    input  logic     i_wr_rsp_valid,
    input  logic     i_wr_rsp_ready,
    input  logic     i_ctr_req_valid,
    input  logic     i_ctr_req_ready,
    input  logic     i_ctr_rsp_valid,
    input  logic     i_ctr_rsp_ready,
    output logic     o_rd_alloc_fire,
    output logic     o_wr_alloc_fire,
    output logic     o_rd_rsp_fire,
    output logic     o_wr_rsp_fire,
    output logic     o_ctr_req_fire,
    output logic     o_ctr_rsp_fire,
    input  logic     i_reenc_busy,
    input  logic     i_reenc_valid,
    input  logic     i_reenc_start_valid,
    output logic     o_reenc_pending,

    // Activity and drain for the Q-channel
    input  logic i_front_busy,
    input  logic i_tracker_busy,
    input  logic i_key_load_busy,
    input  logic i_walker_busy,
    input  logic i_q_busy,
    input  logic i_ctr_owed,
    input  logic i_mac_owed,
    output logic o_port_valid,
    output logic o_engine_busy,
    output logic o_drained,

    // Error log, interrupts and statistics
    input  logic   [ERR_SOURCES-1:0]                 i_err_valid,
    input  logic                                     i_err_clear,
    input  logic                                     i_log_valid,
    input  cause_e                                   i_log_cause,
    input  level_t                                   i_log_level,
    input  logic   [     ADDR_W-1:0]                 i_log_addr,
    output cause_e                                   o_err_cause,
    output level_t                                   o_err_level,
    output logic   [     ADDR_W-1:0]                 o_err_addr,
    input  logic                                     i_key_refused,
    input  logic                                     i_rd_refuse_valid,
    input  logic                                     i_wr_refuse_valid,
    input  logic                                     i_trk_refuse_valid,
    input  logic                                     i_ctr_stat_hit,
    input  logic                                     i_ctr_stat_miss,
    input  logic                                     i_ctr_stat_ovf_limit,
    input  logic                                     i_ctr_stat_ovf_full,
    input  logic                                     i_ctr_stat_rebase,
    input  logic                                     i_ctr_stat_uneven,
    input  logic                                     i_mac_stat_hit,
    input  logic                                     i_mac_stat_miss,
    input  logic                                     i_node_stat_hit,
    input  logic                                     i_node_stat_miss,
    input  logic   [            1:0]                 i_dn_stat_meta_rd,
    input  logic   [            1:0]                 i_dn_stat_meta_wr,
    input  logic   [            2:0]                 i_dn_stat_errors,
    input  logic   [   CHANNELS-1:0]                 i_dn_stat_rd_line,
    input  logic   [   CHANNELS-1:0]                 i_dn_stat_wr_line,
    output logic   [  INT_COUNT-1:0]                 o_int_event,
    output logic   [      STATS-1:0][STAT_INC_W-1:0] o_stat_event
);

  localparam logic [WIN_PAGES_W-1:0] ALL_PAGES = WIN_PAGES_W'(1) << PAGE_IDX_W;

  logic rst_n;
  logic key_open;
  logic init_busy_r;
  logic init_aes_empty;
  logic init_aes_full;
  logic err_logged_r;

  // Combine the resets
  assign rst_n = i_rst_n && i_warm_rst_n;
  assign o_rst_n = rst_n;

  // Hold new AR and AW off while a quiesce drains or holds the engine
  assign o_s_arvalid = i_s_arvalid && !i_q_stop;
  assign o_s_awvalid = i_s_awvalid && !i_q_stop;

  // Quiet every handshake while either reset is asserted
  assign o_s_awready = i_s_awready && rst_n && !i_q_stop;
  assign o_s_wready = i_s_wready && rst_n;
  assign o_s_bvalid = i_s_bvalid && rst_n;
  assign o_s_arready = i_s_arready && rst_n && !i_q_stop;
  assign o_s_rvalid = i_s_rvalid && rst_n;
  assign o_m_awvalid = i_m_awvalid & {CHANNELS{rst_n}};
  assign o_m_wvalid = i_m_wvalid & {CHANNELS{rst_n}};
  assign o_m_bready = i_m_bready & {CHANNELS{rst_n}};
  assign o_m_arvalid = i_m_arvalid & {CHANNELS{rst_n}};
  assign o_m_rready = i_m_rready & {CHANNELS{rst_n}};
  assign o_pready = i_pready && rst_n;
  assign o_key_ready = i_key_ready && rst_n && key_open;
  assign o_irq = i_irq && rst_n;
  assign o_qdeny = i_qdeny && rst_n;

  // Downstream transfers
  assign o_m_ar_fire = o_m_arvalid & i_m_arready;
  assign o_m_r_last_fire = i_m_rvalid & o_m_rready & i_m_rlast;
  assign o_m_aw_fire = o_m_awvalid & i_m_awready;
  assign o_m_b_fire = i_m_bvalid & o_m_bready;

  // Capture the channel straps while the cold reset is asserted
  // The setting decides where every line lives in DRAM, so it is loaded only
  // in a cold reset and a warm reset keeps it. Code 3 of the granule is
  // reserved and taken as 256 B.
  chan_setting_t chan_ret_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_ret_r.two <= i_strap_channels;
      chan_ret_r.granule <= (i_strap_granule == 2'd3) ? 2'd1 : i_strap_granule;
    end
  end

  assign o_chan = chan_ret_r;

  // Close the key port while a quiesce is requested or granted
  // The key table sees a load only in a cycle in which it can take it, so a
  // load it has seen never has to be withdrawn when the port closes.
  assign key_open = i_qreq_n_sync && !i_q_stop;
  assign o_key_in_valid = i_key_valid && key_open && i_key_ready;

  // Data key handshakes, which start a reload of their slot
  always_comb begin
    o_slot_start = '0;
    o_slot_start[i_key_id] = i_key_valid && o_key_ready && !i_key_tree;
  end

  // A slot is in use by requests taken before a reload, by re-encryption and
  // by an initialization that is running or whose start is on its way
  always_comb begin
    o_slot_busy = i_front_slot_busy | i_tracker_slot_busy | i_reenc_slot_busy;
    if (i_init_busy) begin
      o_slot_busy[i_init_key_id] = 1'b1;
    end
    if (i_init_cmd_valid) begin
      o_slot_busy[i_init_cmd_key_id] = 1'b1;
    end
  end

  // Refuse a tree key load while a tree is valid or being built
  // A start still waiting in the register block counts as being built.
  assign o_key_tree_busy = i_tree_valid || i_init_busy || i_init_cmd_valid;

  // Flag an initialization started, running or on its way
  assign o_init_begin = i_init_cmd_valid && i_init_cmd_ready;
  assign o_init_pending = i_init_busy || i_init_cmd_valid;

  // Enable the initialization clock
  // The enable stays high for one cycle after busy falls, so that the
  // registers of the last step settle. It also stays high for the first cycle
  // after reset, in which the engine opens its command port.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      init_busy_r <= 1'b1;
    end else begin
      init_busy_r <= i_init_busy;
    end
  end

  assign o_init_clk_en = !rst_n || i_init_cmd_valid || i_init_busy || init_busy_r;

  // Queue initialization AES requests
  // Queue the engine's AES requests two deep in front of the pool. The pool's
  // ready carries the warm reset input and the lane arbitration, which leaves
  // too little of the cycle for the engine's line and count registers.
  ume_front_fifo #(
      .DEPTH(2),
      .WIDTH($bits(aes_req_t))
  ) u_init_aes_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (i_init_aes_valid && o_init_aes_ready),
      .i_data (i_init_aes_req),
      .i_pop  (o_aes_req_valid && i_aes_req_ready),
      .o_data (o_aes_req),
      .o_empty(init_aes_empty),
      .o_full (init_aes_full)
  );

  assign o_init_aes_ready = !init_aes_full;
  assign o_aes_req_valid = !init_aes_empty;

  // Drop the initialization region, else every cached block
  // Pick the range by the registered initialization request, because the
  // quiesce drop waits on the caches' readies and so on the resets. A quiesce
  // never overlaps an initialization.
  assign o_ctr_inv_valid = i_init_ctr_inv_valid || i_q_ctr_drop_valid;
  assign o_ctr_inv_first_page = i_init_ctr_inv_valid ? i_init_region_page : '0;
  assign o_ctr_inv_pages = i_init_ctr_inv_valid ? i_init_region_pages : ALL_PAGES;
  assign o_mac_inv_valid = i_init_mac_inv_valid || i_q_mac_drop_valid;
  assign o_mac_inv_first_page = i_init_mac_inv_valid ? i_init_region_page : '0;
  assign o_mac_inv_pages = i_init_mac_inv_valid ? i_init_region_pages : ALL_PAGES;

  // Put the quiesce flush ahead of the counter cache's walks
  assign o_walk_req_valid = i_q_node_flush_valid || i_cache_walk_valid;
  assign o_walk_req = i_q_node_flush_valid ?
      '{tag: '0, op: WALK_FLUSH, index: '0, block: '0}
      : i_cache_walk;
  assign o_cache_walk_ready = i_walk_req_ready && !i_q_node_flush_valid;
  assign o_node_flush_done = i_walk_rsp_valid && i_walk_rsp_ready && (i_walk_rsp_op == WALK_FLUSH);

  // Drop every node for a quiesce, else the region's
  assign o_node_inval = i_init_node_drop || i_q_node_drop;

  always_comb begin
    o_node_drop_span = i_init_span;
    if (i_q_node_drop) begin
      o_node_drop_span.lo = '0;
      o_node_drop_span.hi = '1;
    end
  end

  // Rebuild the tree on a command over the whole window
  assign o_tree_valid_clear = i_init_clean_clear && (i_init_region_page == '0) &&
      (i_init_region_pages == i_win_pages);
  assign o_clean_clear = i_init_clean_clear || i_ctr_changed;

  // Enable the tree top clock
  // Synthesis leaves the node registers ungated because their write enables
  // arrive late, so the whole tree top is gated. Its enable covers every
  // input that moves one of its registers, both resets included.
  assign o_tree_top_clk_en = !rst_n || !i_rst_n || i_top_wr_valid || i_init_top_valid ||
      i_ctr_hwm_valid || i_init_hwm_valid || i_init_tree_valid_set || i_init_clean_clear ||
      i_q_clean_set || i_ctr_changed || (|i_err_valid) || i_err_clear;

  // Mark line transfers for the initialization drain and re-encryption
  assign o_rd_alloc_fire = i_rd_alloc_valid && i_rd_alloc_ready;
  assign o_wr_alloc_fire = i_wr_alloc_valid && i_wr_alloc_ready;
  assign o_rd_rsp_fire = i_rd_rsp_valid && i_rd_rsp_ready;
  assign o_wr_rsp_fire = i_wr_rsp_valid && i_wr_rsp_ready;
  assign o_ctr_req_fire = i_ctr_req_valid && i_ctr_req_ready;
  assign o_ctr_rsp_fire = i_ctr_rsp_valid && i_ctr_rsp_ready;
  assign o_reenc_pending = i_reenc_busy || i_reenc_valid;

  // Collect activity for QACTIVE
  // An overflow that waits for the re-encryption engine and the work that the
  // caches still owe, such as a write-back that waits for its retry, keep the
  // engine busy, because the ports can show nothing of them.
  assign o_port_valid = i_s_arvalid || i_s_awvalid || i_s_wvalid || i_key_valid ||
      (|o_m_arvalid) || (|o_m_awvalid) || (|o_m_wvalid);
  assign o_engine_busy = i_front_busy || i_tracker_busy || i_key_load_busy || i_init_busy ||
      i_init_cmd_valid || i_walker_busy || o_reenc_pending || i_q_busy || i_ctr_owed ||
      i_mac_owed;

  // Drained means every accepted request, key load and re-encryption is done
  assign o_drained = !i_front_busy && !i_tracker_busy && !i_key_load_busy && !i_reenc_busy &&
      !i_reenc_valid && !i_reenc_start_valid;

  // Show the error log only while it holds an entry
  assign o_err_cause = i_log_valid ? i_log_cause : CAUSE_NONE;
  assign o_err_level = i_log_valid ? i_log_level : '0;
  assign o_err_addr = i_log_valid ? i_log_addr : '0;

  // Raise an interrupt for an error that reached the empty log
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      err_logged_r <= 1'b0;
    end else begin
      err_logged_r <= (|i_err_valid) && (!i_log_valid || i_err_clear);
    end
  end

  always_comb begin
    o_int_event = '0;
    o_int_event[INT_INTEGRITY] = err_logged_r &&
        (i_log_cause inside {CAUSE_DATA_TAG, CAUSE_TREE_MAC, CAUSE_REENC_TAG});
    o_int_event[INT_DN_FATAL] = err_logged_r && (i_log_cause == CAUSE_DN_FATAL);
    o_int_event[INT_KEY_REFUSED] = i_key_refused;
    o_int_event[INT_REFUSED] = i_rd_refuse_valid || i_wr_refuse_valid || i_trk_refuse_valid;
  end

  // Count statistics events
  always_comb begin
    o_stat_event = '0;
    o_stat_event[STAT_RD_LINES] = STAT_INC_W'(o_rd_alloc_fire && (i_rd_alloc_cls == TRK_PROT));
    o_stat_event[STAT_WR_LINES] = STAT_INC_W'(o_wr_alloc_fire && (i_wr_alloc_cls == TRK_PROT));
    o_stat_event[STAT_PASS_LINES] =
        STAT_INC_W'(o_rd_alloc_fire && (i_rd_alloc_cls == TRK_PASS)) +
        STAT_INC_W'(o_wr_alloc_fire && (i_wr_alloc_cls == TRK_PASS));
    o_stat_event[STAT_CTR_HITS] = STAT_INC_W'(i_ctr_stat_hit);
    o_stat_event[STAT_CTR_MISSES] = STAT_INC_W'(i_ctr_stat_miss);
    o_stat_event[STAT_MAC_HITS] = STAT_INC_W'(i_mac_stat_hit);
    o_stat_event[STAT_MAC_MISSES] = STAT_INC_W'(i_mac_stat_miss);
    o_stat_event[STAT_NODE_HITS] = STAT_INC_W'(i_node_stat_hit);
    o_stat_event[STAT_NODE_MISSES] = STAT_INC_W'(i_node_stat_miss);
    o_stat_event[STAT_META_RD_LINES] = STAT_INC_W'(i_dn_stat_meta_rd);
    o_stat_event[STAT_META_WR_LINES] = STAT_INC_W'(i_dn_stat_meta_wr);
    o_stat_event[STAT_REFUSED] = STAT_INC_W'(i_rd_refuse_valid) + STAT_INC_W'(i_wr_refuse_valid) +
        STAT_INC_W'(i_trk_refuse_valid);
    o_stat_event[STAT_DN_ERRORS] = STAT_INC_W'(i_dn_stat_errors);
    o_stat_event[STAT_OVF_LIMIT] = STAT_INC_W'(i_ctr_stat_ovf_limit);
    o_stat_event[STAT_OVF_FULL] = STAT_INC_W'(i_ctr_stat_ovf_full);
    o_stat_event[STAT_REBASES] = STAT_INC_W'(i_ctr_stat_rebase);
    o_stat_event[STAT_UNEVEN] = STAT_INC_W'(i_ctr_stat_uneven);
    o_stat_event[STAT_CH0_RD_LINES] = STAT_INC_W'(i_dn_stat_rd_line[0]);
    o_stat_event[STAT_CH0_WR_LINES] = STAT_INC_W'(i_dn_stat_wr_line[0]);
    o_stat_event[STAT_CH1_RD_LINES] = STAT_INC_W'(i_dn_stat_rd_line[1]);
    o_stat_event[STAT_CH1_WR_LINES] = STAT_INC_W'(i_dn_stat_wr_line[1]);
  end

  // One source of cache drops at a time
  a_one_ctr_drop :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(i_init_ctr_inv_valid && i_q_ctr_drop_valid));
  a_one_mac_drop :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(i_init_mac_inv_valid && i_q_mac_drop_valid));

endmodule
