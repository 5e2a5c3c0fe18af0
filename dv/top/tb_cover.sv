// Test plan cover points

// Built only for coverage runs. Probes below ports and the specification's
// clock-gate paths name internal signals, so a unit that renames one must
// update its macro here.
`ifdef UME_TB_COVER

`define COV_DUT tb_top.u_dut
`define COV_FRONT `COV_DUT.u_front_end
`define COV_TRACKER `COV_DUT.u_tracker
`define COV_CTR `COV_DUT.u_ctr_cache
`define COV_EXEC `COV_CTR.u_exec.g_counter
`define COV_WALKER `COV_DUT.u_walker
`define COV_ARB `COV_DUT.u_aes_pool.u_arb

module tb_cover;
  import ume_pkg::*;

  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned RETRY_LIMIT = 4;
  localparam int unsigned PENDING_AW = 64;
  localparam int unsigned ONCHIP_LEVEL = 6;
  localparam int unsigned PORTS = 2;

  // Walker encodings: cache tag kinds, the last DRAM level
  localparam logic [1:0] WALKER_KIND_ENTRY = 2'd1;
  localparam logic [1:0] WALKER_KIND_COMMIT = 2'd2;
  localparam level_t WALKER_TOP_LEVEL = 3'd5;

  typedef logic [ADDR_W-LINE_SHIFT-1:0] line_no_t;

  typedef struct {
    line_no_t first;
    line_no_t last;
    int unsigned beats;
  } aw_wait_t;

  logic clk;
  logic ready;

  assign clk = `COV_DUT.i_clk;
  assign ready = `COV_DUT.i_rst_n && `COV_DUT.i_warm_rst_n;

  // Handshakes of both downstream ports, bit c for channel c
  logic [PORTS-1:0] dn_arvalid, dn_arready, dn_awvalid, dn_awready, dn_wvalid, dn_wready;
  logic [PORTS-1:0] dn_rvalid, dn_rready, dn_rlast, dn_bvalid, dn_bready;
  logic [M_ID_W-1:0] dn_arid[PORTS], dn_awid[PORTS], dn_rid[PORTS], dn_bid[PORTS];
  logic [ADDR_W-1:0] dn_araddr[PORTS], dn_awaddr[PORTS];
  logic [1:0] dn_rresp[PORTS], dn_bresp[PORTS];

  assign dn_arvalid = {`COV_DUT.o_m1_arvalid, `COV_DUT.o_m0_arvalid};
  assign dn_arready = {`COV_DUT.i_m1_arready, `COV_DUT.i_m0_arready};
  assign dn_awvalid = {`COV_DUT.o_m1_awvalid, `COV_DUT.o_m0_awvalid};
  assign dn_awready = {`COV_DUT.i_m1_awready, `COV_DUT.i_m0_awready};
  assign dn_wvalid = {`COV_DUT.o_m1_wvalid, `COV_DUT.o_m0_wvalid};
  assign dn_wready = {`COV_DUT.i_m1_wready, `COV_DUT.i_m0_wready};
  assign dn_rvalid = {`COV_DUT.i_m1_rvalid, `COV_DUT.i_m0_rvalid};
  assign dn_rready = {`COV_DUT.o_m1_rready, `COV_DUT.o_m0_rready};
  assign dn_rlast = {`COV_DUT.i_m1_rlast, `COV_DUT.i_m0_rlast};
  assign dn_bvalid = {`COV_DUT.i_m1_bvalid, `COV_DUT.i_m0_bvalid};
  assign dn_bready = {`COV_DUT.o_m1_bready, `COV_DUT.o_m0_bready};
  assign dn_arid = '{`COV_DUT.o_m0_arid, `COV_DUT.o_m1_arid};
  assign dn_awid = '{`COV_DUT.o_m0_awid, `COV_DUT.o_m1_awid};
  assign dn_rid = '{`COV_DUT.i_m0_rid, `COV_DUT.i_m1_rid};
  assign dn_bid = '{`COV_DUT.i_m0_bid, `COV_DUT.i_m1_bid};
  assign dn_araddr = '{`COV_DUT.o_m0_araddr, `COV_DUT.o_m1_araddr};
  assign dn_awaddr = '{`COV_DUT.o_m0_awaddr, `COV_DUT.o_m1_awaddr};
  assign dn_rresp = '{`COV_DUT.i_m0_rresp, `COV_DUT.i_m1_rresp};
  assign dn_bresp = '{`COV_DUT.i_m0_bresp, `COV_DUT.i_m1_bresp};

  // Events of one cycle
  bit same_cycle_ar_aw;
  bit read_before_wdata;
  bit overlap_hold;
  bit tracker_full;
  bit ctr_merge;
  bit walk_merge;
  int unsigned walk_stop_level;
  bit dirty_ctr_evict;
  bit dirty_node_evict;
  bit expected_overwrite;
  int unsigned refetch_wait;
  bit busy_retry;
  bit owed_retry_order;
  bit reenc_discard;
  bit second_overflow_wait;
  bit ctr_uneven;
  bit ctr_flat_rebase;
  int unsigned ctr_overflow_cause;
  bit ctr_entries_full;
  int unsigned init_edge;
  bit key_hold;
  int unsigned refuse_reason;
  int unsigned error_cause;
  int unsigned retry_count;
  bit mac_partial_wb;
  bit dn_interleave;
  bit aes_all_lanes;
  bit aes_low_class_slot;
  int unsigned quiesce;
  int unsigned warm_clean;
  bit idle_gated;
  logic [PORTS-1:0] chan_held_answer;
  int unsigned chan_granule;
  logic [PORTS-1:0] chan_dn_error;
  logic [PORTS-1:0] chan_held_request;
  bit chan_pair;

  covergroup cg_plan;
    cp_same_cycle_ar_aw: coverpoint same_cycle_ar_aw {bins hit = {1};}
    cp_read_before_wdata: coverpoint read_before_wdata {bins hit = {1};}
    cp_overlap_hold: coverpoint overlap_hold {bins hit = {1};}
    cp_tracker_full: coverpoint tracker_full {bins hit = {1};}
    cp_ctr_merge: coverpoint ctr_merge {bins hit = {1};}
    cp_walk_merge: coverpoint walk_merge {bins hit = {1};}
    cp_walk_stop_level: coverpoint walk_stop_level {bins level[] = {[1 : 6]};}
    cp_dirty_ctr_evict: coverpoint dirty_ctr_evict {bins hit = {1};}
    cp_dirty_node_evict: coverpoint dirty_node_evict {bins hit = {1};}
    cp_expected_overwrite: coverpoint expected_overwrite {bins hit = {1};}
    cp_refetch_wait: coverpoint refetch_wait {bins counter = {1}; bins node = {2};}
    cp_busy_retry: coverpoint busy_retry {bins hit = {1};}
    cp_owed_retry_order: coverpoint owed_retry_order {bins hit = {1};}
    cp_reenc_discard: coverpoint reenc_discard {bins hit = {1};}
    cp_second_overflow_wait: coverpoint second_overflow_wait {bins hit = {1};}
    cp_ctr_uneven: coverpoint ctr_uneven {bins hit = {1};}
    cp_ctr_flat_rebase: coverpoint ctr_flat_rebase {bins hit = {1};}
    cp_ctr_overflow_cause: coverpoint ctr_overflow_cause {bins limit = {1}; bins full = {2};}
    cp_ctr_entries_full: coverpoint ctr_entries_full {bins hit = {1};}
    cp_init_edge: coverpoint init_edge {bins sent = {1}; bins done = {2}; bins failed = {3};}
    cp_key_hold: coverpoint key_hold {bins hit = {1};}
    cp_refuse_reason: coverpoint refuse_reason {
      bins locked = {REFUSE_LOCKED};
      bins no_tree = {REFUSE_NO_TREE};
      bins no_key = {REFUSE_NO_KEY};
      bins key_mismatch = {REFUSE_KEY_MISMATCH};
      bins init = {REFUSE_INIT};
      bins meta = {REFUSE_META};
      bins unsupported = {REFUSE_UNSUPPORTED};
    }
    cp_error_cause: coverpoint error_cause {
      bins data_tag = {CAUSE_DATA_TAG * 8};
      bins tree_mac[] = {[CAUSE_TREE_MAC * 8 + 1 : CAUSE_TREE_MAC * 8 + 6]};
      bins reenc_tag = {CAUSE_REENC_TAG * 8};
      bins dn_fatal = {CAUSE_DN_FATAL * 8};
    }
    cp_retry_count: coverpoint retry_count {
      bins after[] = {[1 : RETRY_LIMIT]};
      bins failed = {RETRY_LIMIT + 1};
    }
    cp_mac_partial_wb: coverpoint mac_partial_wb {bins hit = {1};}
    cp_dn_interleave: coverpoint dn_interleave {bins hit = {1};}
    cp_aes_all_lanes: coverpoint aes_all_lanes {bins hit = {1};}
    cp_aes_low_class_slot: coverpoint aes_low_class_slot {bins hit = {1};}
    cp_quiesce: coverpoint quiesce {bins granted = {1}; bins denied = {2}; bins locked = {3};}
    cp_warm_clean: coverpoint warm_clean {bins clean = {1}; bins dirty = {2};}
    cp_idle_gated: coverpoint idle_gated {bins hit = {1};}
    cp_chan_held_answer: coverpoint chan_held_answer {bins port0 = {1}; bins port1 = {2};}
    cp_chan_granule: coverpoint chan_granule {bins g128 = {1}; bins g256 = {2}; bins g512 = {3};}
    cp_chan_dn_error: coverpoint chan_dn_error {bins port0 = {1, 3}; bins port1 = {2, 3};}
    cp_chan_held_request: coverpoint chan_held_request {bins port0 = {1, 3}; bins port1 = {2, 3};}
    cp_chan_pair: coverpoint chan_pair {bins hit = {1};}
  endgroup

  cg_plan plan = new();

  // Port state kept across cycles
  aw_wait_t aw_wait[$];
  int unsigned w_early;
  logic [M_ID_W-1:0] r_last_id[PORTS];
  bit r_mid_burst[PORTS];
  logic [ADDR_W-1:0] dn_rd_addr[PORTS][logic [M_ID_W-1:0]];
  logic [ADDR_W-1:0] dn_wr_addr[PORTS][logic [M_ID_W-1:0]];
  logic [1:0] dn_rd_resp[PORTS][logic [M_ID_W-1:0]];
  int unsigned dn_fails[logic [ADDR_W:0]];
  bit qaccept_n_r;
  bit qdeny_r;
  bit warm_rst_n_r;
  bit log_valid_r;
  bit reenc_active_r;
  page_idx_t reenc_page_r;

  function automatic line_no_t line_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:LINE_SHIFT];
  endfunction

  function automatic line_no_t last_line_of(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                            input logic [2:0] size);
    return line_of(addr + ((ADDR_W'(len) + 1) << size) - 1);
  endfunction

  // Count a downstream result against earlier failures of its address
  function automatic int unsigned dn_result(input logic [ADDR_W:0] key, input logic [1:0] resp);
    int unsigned fails;
    fails = dn_fails.exists(key) ? dn_fails[key] : 0;
    if (resp == 2'b00) begin
      void'(dn_fails.delete(key));
      return fails;
    end
    fails++;
    if (fails > RETRY_LIMIT) begin
      void'(dn_fails.delete(key));
      return RETRY_LIMIT + 1;
    end
    dn_fails[key] = fails;
    return 0;
  endfunction

  always @(posedge clk) begin
    same_cycle_ar_aw = 0;
    read_before_wdata = 0;
    overlap_hold = 0;
    tracker_full = 0;
    ctr_merge = 0;
    walk_merge = 0;
    walk_stop_level = 0;
    dirty_ctr_evict = 0;
    dirty_node_evict = 0;
    expected_overwrite = 0;
    refetch_wait = 0;
    busy_retry = 0;
    owed_retry_order = 0;
    reenc_discard = 0;
    second_overflow_wait = 0;
    ctr_uneven = 0;
    ctr_flat_rebase = 0;
    ctr_overflow_cause = 0;
    ctr_entries_full = 0;
    init_edge = 0;
    key_hold = 0;
    refuse_reason = 0;
    error_cause = 0;
    retry_count = 0;
    mac_partial_wb = 0;
    dn_interleave = 0;
    aes_all_lanes = 0;
    aes_low_class_slot = 0;
    quiesce = 0;
    warm_clean = 0;
    idle_gated = 0;
    chan_held_answer = 0;
    chan_pair = `COV_DUT.u_dn.o_trk_rd_valid;
    chan_granule = 0;
    chan_dn_error = 0;
    chan_held_request = 0;

    // Warm reset with the clean flag set or clear
    if (`COV_DUT.i_rst_n && warm_rst_n_r && !`COV_DUT.i_warm_rst_n) begin
      warm_clean = `COV_DUT.clean ? 1 : 2;
    end
    warm_rst_n_r = `COV_DUT.i_warm_rst_n;

    if (!ready) begin
      aw_wait.delete();
      w_early = 0;
      for (int c = 0; c < PORTS; c++) begin
        r_mid_burst[c] = 0;
        dn_rd_addr[c].delete();
        dn_wr_addr[c].delete();
        dn_rd_resp[c].delete();
      end
      dn_fails.delete();
      qaccept_n_r = 1;
      qdeny_r = 0;
      log_valid_r = 0;
      reenc_active_r = 0;
    end else begin
      sample_ports();
      sample_units();
    end
    plan.sample();
  end

  // Events seen at the ports and on the clock-gate enables
  task automatic sample_ports();
    bit ar_fire;
    bit aw_fire;
    line_no_t ar_first;
    line_no_t ar_last;

    ar_fire = `COV_DUT.i_s_arvalid && `COV_DUT.o_s_arready;
    aw_fire = `COV_DUT.i_s_awvalid && `COV_DUT.o_s_awready;
    ar_first = line_of(`COV_DUT.i_s_araddr);
    ar_last = last_line_of(`COV_DUT.i_s_araddr, `COV_DUT.i_s_arlen, `COV_DUT.i_s_arsize);

    // Same line on AR and AW in one cycle
    if (ar_fire && aw_fire && ar_first == line_of(`COV_DUT.i_s_awaddr)) begin
      same_cycle_ar_aw = 1;
    end

    // A read of a line whose older write still owes W beats
    if (ar_fire) begin
      foreach (aw_wait[i]) begin
        if (aw_wait[i].beats != 0 && ar_first <= aw_wait[i].last && aw_wait[i].first <= ar_last) begin
          read_before_wdata = 1;
        end
      end
    end

    // Track W beats against accepted AWs, in AW order
    if (aw_fire && aw_wait.size() < PENDING_AW) begin
      aw_wait.push_back('{
          first: line_of(`COV_DUT.i_s_awaddr),
          last: last_line_of(`COV_DUT.i_s_awaddr, `COV_DUT.i_s_awlen, `COV_DUT.i_s_awsize),
          beats: int'(`COV_DUT.i_s_awlen) + 1
      });
    end
    if (`COV_DUT.i_s_wvalid && `COV_DUT.o_s_wready) begin
      w_early++;
    end
    while (w_early != 0 && aw_wait.size() != 0) begin
      aw_wait[0].beats--;
      w_early--;
      if (aw_wait[0].beats == 0) void'(aw_wait.pop_front());
    end

    for (int c = 0; c < PORTS; c++) sample_port(c);
    sample_channels();

    // Q-channel outcome
    if (qaccept_n_r && !`COV_DUT.o_qaccept_n) quiesce = `COV_DUT.locked ? 3 : 1;
    if (!qdeny_r && `COV_DUT.o_qdeny) quiesce = 2;
    qaccept_n_r = `COV_DUT.o_qaccept_n;
    qdeny_r = `COV_DUT.o_qdeny;

    // All three clock-gate enables low together
    idle_gated = !(|`COV_DUT.u_aes_pool.o_lane_clk_en) && !`COV_DUT.u_ghash.o_clk_en &&
        !`COV_DUT.u_walker.o_clk_en;
  endtask

  // Events of one downstream port
  task automatic sample_port(input int unsigned c);
    logic [ADDR_W:0] key;
    int unsigned result;

    // Downstream R beats of two IDs interleaved
    if (dn_rvalid[c] && dn_rready[c]) begin
      if (r_mid_burst[c] && dn_rid[c] != r_last_id[c]) dn_interleave = 1;
      r_last_id[c]   = dn_rid[c];
      r_mid_burst[c] = !dn_rlast[c];
    end

    // Downstream retries, counted by address
    if (dn_arvalid[c] && dn_arready[c]) begin
      dn_rd_addr[c][dn_arid[c]] = dn_araddr[c];
      dn_rd_resp[c][dn_arid[c]] = 2'b00;
    end
    if (dn_awvalid[c] && dn_awready[c]) begin
      dn_wr_addr[c][dn_awid[c]] = dn_awaddr[c];
    end
    if (dn_rvalid[c] && dn_rready[c] && dn_rd_addr[c].exists(dn_rid[c])) begin
      if (dn_rresp[c] != 2'b00) dn_rd_resp[c][dn_rid[c]] = dn_rresp[c];
      if (dn_rlast[c]) begin
        key = {1'b0, dn_rd_addr[c][dn_rid[c]]};
        result = dn_result(key, dn_rd_resp[c][dn_rid[c]]);
        if (retry_count == 0) retry_count = result;
        void'(dn_rd_addr[c].delete(dn_rid[c]));
      end
    end
    if (dn_bvalid[c] && dn_bready[c] && dn_wr_addr[c].exists(dn_bid[c])) begin
      key = {1'b1, dn_wr_addr[c][dn_bid[c]]};
      result = dn_result(key, dn_bresp[c]);
      if (retry_count == 0) retry_count = result;
      void'(dn_wr_addr[c].delete(dn_bid[c]));
    end

    // A downstream error answered on this port
    if ((dn_rvalid[c] && dn_rready[c] && dn_rresp[c] != 2'b00) ||
        (dn_bvalid[c] && dn_bready[c] && dn_bresp[c] != 2'b00)) begin
      chan_dn_error[c] = 1;
    end
  endtask

  // Events between the two ports, which only the captured two-channel setting makes possible
  task automatic sample_channels();
    logic [PORTS-1:0] moved;
    logic [PORTS-1:0] waiting;

    if (tb_top.chan_two) chan_granule = int'(tb_top.chan_granule) + 1;

    moved   = (dn_arvalid & dn_arready) | (dn_awvalid & dn_awready) | (dn_wvalid & dn_wready);
    waiting = (dn_arvalid & ~dn_arready) | (dn_awvalid & ~dn_awready);
    for (int c = 0; c < PORTS; c++) begin
      // A beat held with RREADY low while the other channel's beat goes
      if (dn_rvalid[c] && !dn_rready[c] && dn_rvalid[1-c] && dn_rready[1-c]) begin
        chan_held_answer[c] = 1;
      end

      // A request waiting for a busy channel while the other channel moves
      if (waiting[c] && moved[1-c]) chan_held_request[c] = 1;
    end
  endtask

  // Events inside the units
  task automatic sample_units();
    int unsigned waiting;

    overlap_hold = (`COV_DUT.i_s_arvalid && `COV_FRONT.ar_conflict) ||
        (`COV_DUT.i_s_awvalid && `COV_FRONT.aw_conflict);
    tracker_full = (&`COV_TRACKER.rd_valid) || (&`COV_TRACKER.wr_valid);
    key_hold = (`COV_DUT.i_s_arvalid && `COV_DUT.slot_hold[`COV_DUT.i_s_aruser]) ||
        (`COV_DUT.i_s_awvalid && `COV_DUT.slot_hold[`COV_DUT.i_s_awuser]);

    // Refusals from the front end and the tracker
    if (`COV_DUT.rd_refuse_valid) refuse_reason = `COV_DUT.rd_refuse_reason;
    else if (`COV_DUT.wr_refuse_valid) refuse_reason = `COV_DUT.wr_refuse_reason;
    else if (`COV_DUT.trk_refuse_valid) refuse_reason = `COV_DUT.trk_refuse_reason;

    // Logged cause, with the tree level of a tree MAC mismatch
    if (`COV_DUT.log_valid && !log_valid_r) begin
      error_cause = `COV_DUT.log_cause * 8 +
          (`COV_DUT.log_cause == CAUSE_TREE_MAC ? `COV_DUT.log_level : 0);
    end
    log_valid_r = `COV_DUT.log_valid;

    // Counter cache
    ctr_merge = `COV_CTR.lk_do_merge;
    dirty_ctr_evict = `COV_CTR.wb_alloc;
    second_overflow_wait = `COV_EXEC.ex_stall;
    busy_retry = `COV_DUT.ctr_rsp_valid && `COV_DUT.ctr_rsp_ready &&
        (`COV_DUT.ctr_rsp.status == CTR_ST_BUSY);
    owed_retry_order = `COV_CTR.u_busy.i_go && `COV_CTR.u_busy.o_hit &&
        !`COV_CTR.u_busy.busy_r[`COV_CTR.u_busy.idx] && !`COV_CTR.u_busy.o_turn;
    mac_partial_wb = `COV_DUT.dn_req_valid[DN_SRC_MAC] && `COV_DUT.dn_req_ready[DN_SRC_MAC] &&
        (`COV_DUT.dn_req[DN_SRC_MAC].cls == DN_META_WR) && !(&`COV_DUT.dn_req[DN_SRC_MAC].strb);

    // Counter line formats and overflow causes, from the statistics pulses and
    // from the steps that the update stage applies
    ctr_uneven = `COV_CTR.o_stat_uneven;
    ctr_flat_rebase = `COV_CTR.u_exec.ex_go && `COV_EXEC.apply && `COV_EXEC.u_update.o_flat;
    if (`COV_CTR.o_stat_ovf_limit) ctr_overflow_cause = 1;
    else if (`COV_CTR.o_stat_ovf_full) ctr_overflow_cause = 2;
    ctr_entries_full = `COV_CTR.u_exec.ex_go && `COV_EXEC.apply;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      if (`COV_EXEC.ext_high_in[j] == '0) ctr_entries_full = 0;
    end

    // Edge pages sent by initialization and their answers
    if (`COV_DUT.edge_done) init_edge = `COV_DUT.edge_fail ? 3 : 2;
    else if (`COV_DUT.edge_valid && `COV_DUT.edge_ready) init_edge = 1;

    // A fetch held behind the write-back of its own line
    for (int m = 0; m < $size(`COV_CTR.u_fill.state_r); m++) begin
      // State 1 is M_WAIT_WB
      if (`COV_CTR.u_fill.state_r[m] == 1 && `COV_CTR.u_fill.wb_blocked[m]) refetch_wait = 1;
    end
    if (`COV_WALKER.cache_rsp_valid && !`COV_WALKER.cache_rsp_hit && `COV_WALKER.miss_blocked &&
        `COV_WALKER.rsp_kind <= WALKER_KIND_ENTRY) begin
      refetch_wait = 2;
    end

    // Walker: where a walk stops, merges and evictions
    if (`COV_WALKER.cache_rsp_valid && `COV_WALKER.rsp_kind <= WALKER_KIND_ENTRY) begin
      if (`COV_WALKER.cache_rsp_hit) walk_stop_level = `COV_WALKER.miss_level;
      else if (`COV_WALKER.miss_level == WALKER_TOP_LEVEL) walk_stop_level = ONCHIP_LEVEL;
    end
    dirty_node_evict = `COV_WALKER.wb_push && `COV_WALKER.rsp_kind == WALKER_KIND_COMMIT;
    for (int m = 0; m < $size(`COV_WALKER.entry_r); m++) begin
      waiting = 0;
      for (int s = 0; s < $size(`COV_WALKER.slot_r); s++) begin
        if (`COV_WALKER.slot_r[s].linked && `COV_WALKER.slot_r[s].link == m) waiting++;
      end
      if (waiting > 1) walk_merge = 1;
    end
    for (int k = 0; k < 2; k++) begin
      if (`COV_WALKER.overwrite_valid[k]) begin
        // Slot state 3 is SLOT_CHECK, entry parent state 4 is PARENT_EXP
        for (int s = 0; s < $size(`COV_WALKER.slot_r); s++) begin
          if (`COV_WALKER.overwrite_level[k] == 0 && `COV_WALKER.slot_r[s].state == 3 &&
              `COV_WALKER.slot_r[s].expected_valid &&
              `COV_WALKER.slot_r[s].index == `COV_WALKER.overwrite_index[k]) begin
            expected_overwrite = 1;
          end
        end
        for (int e = 0; e < $size(`COV_WALKER.entry_r); e++) begin
          if (`COV_WALKER.entry_r[e].valid && `COV_WALKER.entry_r[e].parent == 4 &&
              `COV_WALKER.entry_r[e].level == `COV_WALKER.overwrite_level[k] &&
              ctr_idx_t'(`COV_WALKER.entry_r[e].index) == `COV_WALKER.overwrite_index[k]) begin
            expected_overwrite = 1;
          end
        end
      end
    end

    // Re-encryption ends with a read on the page that holds no counter copy
    if (reenc_active_r && !`COV_DUT.reenc_trk_active) begin
      for (int e = 0; e < $size(`COV_TRACKER.rd_valid); e++) begin
        if (`COV_TRACKER.rd_valid[e] && `COV_TRACKER.rd_prot[e] && !`COV_TRACKER.rd_settled[e] &&
            `COV_TRACKER.rd_page[e] == reenc_page_r && `COV_TRACKER.rd_cs[e] == TRK_CS_RETRY) begin
          reenc_discard = 1;
        end
      end
    end
    reenc_active_r = `COV_DUT.reenc_trk_active;
    reenc_page_r = `COV_DUT.reenc_trk_page;

    // AES pool
    aes_all_lanes = &(`COV_DUT.u_aes_pool.lane_in_valid & `COV_DUT.u_aes_pool.lane_in_ready);
    aes_low_class_slot = `COV_ARB.i_take && `COV_ARB.use_low && `COV_ARB.i_request[0];
  endtask

endmodule

bind tb_top tb_cover u_cover ();

`endif
