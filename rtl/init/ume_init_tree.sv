// Initialization tree builder

module ume_init_tree
  import ume_pkg::*;
#(
    parameter  int unsigned CTR_SLOTS = 4,
    localparam int unsigned TOP_IDX_W = $clog2(L6_NODES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command phases from the engine
    input  logic                         i_start,
    input  logic                         i_settle,
    input  logic                         i_run,
    input  logic       [PAGE_ADDR_W-1:0] i_meta_base,
    input  init_span_t                   i_span,
    input  logic                         i_root,
    input  logic                         i_half,
    input  logic       [WIN_PAGES_W-1:0] i_ctr_lines,
    input  logic                         i_ctr_hash_valid,
    input  block_t                       i_ctr_hash,
    input  block_t                       i_ctr_half_hash,
    output logic                         o_done,

    // AES requests and results
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // GHASH requests and results
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    input  gh_rsp_t i_gh_rsp,

    // Node writes to DRAM, levels 1 to 5
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,

    // Children whose parent straddles the region, to the walker
    output logic       o_walk_valid,
    input  logic       i_walk_ready,
    output init_walk_t o_walk,

    // Tree top writes, level 6 and the root
    output logic                       o_top_valid,
    output level_t                     o_top_level,
    output logic       [TOP_IDX_W-1:0] o_top_index,
    output tree_node_t                 o_top_node
);

  localparam int unsigned LEVELS = TREE_DRAM_LEVELS + 1;
  localparam int unsigned CSLOT_W = $clog2(CTR_SLOTS);
  localparam int unsigned ROOT_W = $clog2(ROOT_ENTRIES);
  localparam logic [ADDR_W-1:0] LINE_STEP = ADDR_W'(LINE_BYTES);
  localparam level_t LEVEL_ROOT = 3'd0;
  localparam level_t LEVEL_6 = 3'd6;
  localparam logic [1:0] KIND_CTR = 2'd1;
  localparam logic [1:0] KIND_NODE = 2'd2;

  // Request choices
  localparam int unsigned SEL_W = 4;
  localparam logic [SEL_W-1:0] SEL_CTR = SEL_W'(LEVELS);
  localparam logic [SEL_W-1:0] SEL_NONE = SEL_W'(LEVELS + 1);

  typedef enum logic [2:0] {
    MS_IDLE,
    MS_WAIT_X,
    MS_AES,
    MS_WAIT_MAC,
    MS_PUSH
  } mac_state_e;

  // Tree MAC input, the hash XOR the child address
  function automatic block_t mac_input(input block_t hash, input line_addr_t line);
    return hash ^ {line, {(BLOCK_W - LINE_ADDR_W) {1'b0}}};
  endfunction

  function automatic logic [JOB_W-1:0] make_job(input logic [1:0] kind,
                                                input logic [JOB_W-3:0] index);
    return {kind, index};
  endfunction

  logic aes_fire;
  logic gh_fire;
  logic dn_fire;
  logic [SEL_W-1:0] aes_sel;
  logic [SEL_W-1:0] gh_sel;
  logic [SEL_W-1:0] dn_sel;

  // Children of each level that go into a node inside the region, the rest
  // go to the walker. The sizes settle while the engine sweeps the top.
  localparam int unsigned SPAN_W = WIN_PAGES_W + 3;

  logic [SPAN_W-1:0] in_lo_r[LEVELS];
  logic [SPAN_W-1:0] in_hi_r[LEVELS];
  logic [WIN_PAGES_W-1:0] in_count_r[LEVELS];
  logic [WIN_PAGES_W-1:0] root_count_r;
  logic [ADDR_W-1:0] level_base_r[LEVELS];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int l = 0; l < LEVELS; l++) begin
        level_base_r[l] <= node_addr(i_meta_base, level_t'(l + 1), '0);
      end
    end
    if (i_settle) begin
      for (int l = 0; l < LEVELS; l++) begin
        in_lo_r[l] <= SPAN_W'(i_span.lo[l+1]) << 3;
        in_hi_r[l] <= SPAN_W'(i_span.hi[l+1]) << 3;
        if (in_hi_r[l] > in_lo_r[l]) begin
          in_count_r[l] <= WIN_PAGES_W'(((in_hi_r[l] < SPAN_W'(i_span.hi[l])) ? in_hi_r[l] :
              SPAN_W'(i_span.hi[l])) - in_lo_r[l]);
        end else begin
          in_count_r[l] <= '0;
        end
      end
      root_count_r <= i_span.hi[LEVELS] - i_span.lo[LEVELS];
    end
  end

  // Next item of each level, from counter lines (0) to level 6
  logic [WIN_PAGES_W-1:0] item_r[LEVELS+1];
  logic [LEVELS:0] route_node;
  logic [LEVELS:0] item_done;
  logic [LEVELS:0] item_pop;

  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      route_node[l] = (SPAN_W'(item_r[l]) >= in_lo_r[l]) && (SPAN_W'(item_r[l]) < in_hi_r[l]);
    end
    route_node[LEVELS] = i_root;
    for (int l = 0; l <= LEVELS; l++) begin
      item_done[l] = item_r[l] >= i_span.hi[l];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l <= LEVELS; l++) begin
      if (i_settle) begin
        item_r[l] <= i_span.lo[l];
      end else if (item_pop[l]) begin
        item_r[l] <= item_r[l] + 1'b1;
      end
    end
  end

  // Counter line MACs, finished out of order and pushed in line order
  logic [CSLOT_W-1:0] cm_tail_r;
  logic [CSLOT_W-1:0] cm_head_r;
  logic [CTR_SLOTS-1:0] cm_busy_r;
  logic [CTR_SLOTS-1:0] cm_done_r;
  mac_t [CTR_SLOTS-1:0] cm_mac_r;
  logic [WIN_PAGES_W-1:0] cm_issue_count_r;
  logic [ADDR_W-1:0] cm_addr_r;
  logic cm_issue_want;
  logic cm_issue_half;
  logic cm_issue_fire;
  logic cm_ready;
  logic cm_push;
  logic cm_pop;
  logic [LEVELS-1:0] acc_full_r;
  logic [LEVELS:0] walk_want;
  logic [LEVELS:0] walk_fire;

  assign cm_issue_want = i_ctr_hash_valid && !cm_busy_r[cm_tail_r] &&
      (cm_issue_count_r != i_ctr_lines);
  assign cm_issue_half = i_half && (cm_issue_count_r + 1'b1 == i_ctr_lines);
  assign cm_issue_fire = aes_fire && (aes_sel == SEL_CTR);
  assign cm_ready = cm_busy_r[cm_head_r] && cm_done_r[cm_head_r];
  assign cm_push = cm_ready && route_node[0] && !acc_full_r[0];
  assign cm_pop = cm_push || walk_fire[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cm_tail_r <= '0;
      cm_head_r <= '0;
      cm_busy_r <= '0;
      cm_done_r <= '0;
      cm_issue_count_r <= '0;
    end else begin
      if (cm_issue_fire) begin
        cm_busy_r[cm_tail_r] <= 1'b1;
        cm_tail_r <= cm_tail_r + 1'b1;
        cm_issue_count_r <= cm_issue_count_r + 1'b1;
      end
      for (int lane = 0; lane < AES_LANES; lane++) begin
        if (i_aes_rsp_valid[lane] && (i_aes_rsp[lane].job[JOB_W-1-:2] == KIND_CTR)) begin
          cm_done_r[CSLOT_W'(i_aes_rsp[lane].job)] <= 1'b1;
        end
      end
      if (cm_pop) begin
        cm_busy_r[cm_head_r] <= 1'b0;
        cm_done_r[cm_head_r] <= 1'b0;
        cm_head_r <= cm_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < AES_LANES; lane++) begin
      if (i_aes_rsp_valid[lane] && (i_aes_rsp[lane].job[JOB_W-1-:2] == KIND_CTR)) begin
        cm_mac_r[CSLOT_W'(i_aes_rsp[lane].job)] <= i_aes_rsp[lane].result[BLOCK_W-1-:MAC_W];
      end
    end
    if (i_settle) begin
      cm_addr_r <= ctr_line_addr(i_meta_base, i_span.lo[0][CTR_IDX_W-1:0]);
    end else if (cm_issue_fire) begin
      cm_addr_r <= cm_addr_r + LINE_STEP;
    end
  end

  // Levels 1 to 6
  // Each level collects its children's MACs into one node. A full node is
  // written and hashed, then its own MAC goes up one level. A level waits
  // only on the level above it, so the chain cannot deadlock.
  tree_node_t acc_node_r[LEVELS];
  logic [2:0] acc_fill_r[LEVELS];
  logic [LEVELS-1:0] acc_hashed_r;
  logic [LEVELS-1:0] acc_written_r;
  logic [NODE_IDX_W-1:0] acc_index_r[LEVELS];
  logic [ADDR_W-1:0] acc_addr_r[LEVELS];
  logic [WIN_PAGES_W-1:0] acc_children_r[LEVELS];
  mac_state_e ms_state_r[LEVELS];
  logic [ADDR_W-1:0] ms_addr_r[LEVELS];
  block_t ms_value_r[LEVELS];
  logic [LEVELS-1:0] acc_push;
  mac_t acc_push_mac[LEVELS];
  logic [LEVELS-1:0] acc_hash_want;
  logic [LEVELS-1:0] acc_write_want;
  logic [LEVELS-1:0] acc_hash_fire;
  logic [LEVELS-1:0] acc_write_fire;
  logic [LEVELS-1:0] acc_emit;
  logic [LEVELS-1:0] ms_aes_want;
  logic [LEVELS-1:0] ms_aes_fire;
  logic [LEVELS-1:0] ms_pushed;
  logic top_fire_l6;
  logic root_push;

  // Level inputs, and children that leave for the walker
  mac_t item_mac[LEVELS+1];

  always_comb begin
    item_mac[0]  = cm_mac_r[cm_head_r];
    walk_want[0] = cm_ready && !route_node[0];
    for (int l = 1; l <= LEVELS; l++) begin
      item_mac[l]  = ms_value_r[l-1][BLOCK_W-1-:MAC_W];
      walk_want[l] = (ms_state_r[l-1] == MS_PUSH) && !route_node[l];
    end
    acc_push[0] = cm_push;
    acc_push_mac[0] = item_mac[0];
    for (int l = 1; l < LEVELS; l++) begin
      acc_push[l] = (ms_state_r[l-1] == MS_PUSH) && route_node[l] && !acc_full_r[l];
      acc_push_mac[l] = item_mac[l];
    end
    item_pop[0] = cm_pop;
    for (int l = 1; l <= LEVELS; l++) begin
      item_pop[l] = ms_pushed[l-1];
    end
  end

  // Level outputs
  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      acc_hash_want[l] = acc_full_r[l] && !acc_hashed_r[l] && (ms_state_r[l] == MS_IDLE);
      acc_write_want[l] = acc_full_r[l] && !acc_written_r[l];
      acc_hash_fire[l] = gh_fire && (gh_sel == SEL_W'(l));
      ms_aes_want[l] = (ms_state_r[l] == MS_AES);
      ms_aes_fire[l] = aes_fire && (aes_sel == SEL_W'(l));
      if (l < TREE_DRAM_LEVELS) begin
        acc_write_fire[l] = dn_fire && (dn_sel == SEL_W'(l));
      end else begin
        acc_write_fire[l] = top_fire_l6;
      end
      acc_emit[l] = acc_full_r[l] && (acc_hashed_r[l] || acc_hash_fire[l]) &&
          (acc_written_r[l] || acc_write_fire[l]);
    end
    for (int l = 0; l < LEVELS - 1; l++) begin
      ms_pushed[l] = acc_push[l+1] || walk_fire[l+1];
    end
    ms_pushed[LEVELS-1] = root_push || walk_fire[LEVELS];
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    logic last_child;
    logic hash_back;
    logic mac_back;
    logic [JOB_W-1:0] job;

    assign last_child = (acc_children_r[l] + 1'b1 == in_count_r[l]);
    assign job = make_job(KIND_NODE, (JOB_W - 2)'(l));
    assign hash_back = i_gh_rsp_valid && (i_gh_rsp.job == job);

    always_comb begin
      mac_back = 1'b0;
      for (int lane = 0; lane < AES_LANES; lane++) begin
        if (i_aes_rsp_valid[lane] && (i_aes_rsp[lane].job == job)) begin
          mac_back = 1'b1;
        end
      end
    end

    // Collect children and emit the node
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        acc_fill_r[l] <= '0;
        acc_full_r[l] <= 1'b0;
        acc_hashed_r[l] <= 1'b0;
        acc_written_r[l] <= 1'b0;
        acc_children_r[l] <= '0;
        ms_state_r[l] <= MS_IDLE;
      end else begin
        if (acc_push[l]) begin
          acc_fill_r[l] <= acc_fill_r[l] + 1'b1;
          acc_children_r[l] <= acc_children_r[l] + 1'b1;
          if (acc_fill_r[l] == 3'd7 || last_child) begin
            acc_full_r[l] <= 1'b1;
          end
        end
        if (acc_emit[l]) begin
          acc_fill_r[l] <= '0;
          acc_full_r[l] <= 1'b0;
          acc_hashed_r[l] <= 1'b0;
          acc_written_r[l] <= 1'b0;
        end else begin
          acc_hashed_r[l]  <= acc_hashed_r[l] || acc_hash_fire[l];
          acc_written_r[l] <= acc_written_r[l] || acc_write_fire[l];
        end

        // Hash, encrypt and pass the MAC up
        case (ms_state_r[l])
          MS_IDLE: begin
            if (acc_hash_fire[l]) begin
              ms_state_r[l] <= MS_WAIT_X;
            end
          end
          MS_WAIT_X: begin
            if (hash_back) begin
              ms_state_r[l] <= MS_AES;
            end
          end
          MS_AES: begin
            if (ms_aes_fire[l]) begin
              ms_state_r[l] <= MS_WAIT_MAC;
            end
          end
          MS_WAIT_MAC: begin
            if (mac_back) begin
              ms_state_r[l] <= MS_PUSH;
            end
          end
          default: begin
            if (ms_pushed[l]) begin
              ms_state_r[l] <= MS_IDLE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_settle) begin
        acc_node_r[l]  <= '0;
        acc_addr_r[l]  <= level_base_r[l] + (ADDR_W'(i_span.lo[l+1]) << LINE_OFS_W);
        acc_index_r[l] <= NODE_IDX_W'(i_span.lo[l+1]);
      end else begin
        if (acc_emit[l]) begin
          acc_node_r[l]  <= '0;
          acc_addr_r[l]  <= acc_addr_r[l] + LINE_STEP;
          acc_index_r[l] <= acc_index_r[l] + 1'b1;
        end
        if (acc_push[l]) begin
          acc_node_r[l].entry[acc_fill_r[l]] <= mac_to_lanes(acc_push_mac[l]);
        end
      end
      if (acc_hash_fire[l]) begin
        ms_addr_r[l] <= acc_addr_r[l];
      end
      if (hash_back) begin
        ms_value_r[l] <= i_gh_rsp.hash;
      end
      for (int lane = 0; lane < AES_LANES; lane++) begin
        if (i_aes_rsp_valid[lane] && (i_aes_rsp[lane].job == job)) begin
          ms_value_r[l] <= i_aes_rsp[lane].result;
        end
      end
    end

    // Children arrive in order
    a_push_in_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        acc_push[l] |-> acc_fill_r[l] == acc_children_r[l][2:0]);
    a_hash_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hash_back |-> ms_state_r[l] == MS_WAIT_X);
    a_mac_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mac_back |-> ms_state_r[l] == MS_WAIT_MAC);
  end

  // Root collects the level-6 MACs
  tree_node_t root_node_r;
  logic [ROOT_W-1:0] root_fill_r;
  logic root_full_r;
  logic root_written_r;
  logic top_fire_root;

  assign root_push = (ms_state_r[LEVELS-1] == MS_PUSH) && i_root && !root_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      root_fill_r <= '0;
      root_full_r <= 1'b0;
      root_written_r <= 1'b0;
    end else begin
      if (root_push) begin
        root_fill_r <= root_fill_r + 1'b1;
        if ((root_fill_r == ROOT_W'(ROOT_ENTRIES - 1)) ||
            (WIN_PAGES_W'(root_fill_r) + 1'b1 == root_count_r)) begin
          root_full_r <= 1'b1;
        end
      end
      if (top_fire_root) begin
        root_written_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_settle) begin
      root_node_r <= '0;
    end else if (root_push) begin
      root_node_r.entry[root_fill_r] <= mac_to_lanes(ms_value_r[LEVELS-1][BLOCK_W-1-:MAC_W]);
    end
  end

  // Done once every item has left, and the root is written if it is built here
  assign o_done = (&item_done) && (root_written_r || !i_root);

  // Walker requests, higher levels first, held until taken
  logic [SEL_W-1:0] walk_pick;
  logic [SEL_W-1:0] walk_held_r;
  logic [SEL_W-1:0] walk_sel;

  always_comb begin
    walk_pick = SEL_NONE;
    if (i_run) begin
      for (int l = 0; l <= LEVELS; l++) begin
        if (walk_want[l]) begin
          walk_pick = SEL_W'(l);
        end
      end
    end
  end

  assign walk_sel = (walk_held_r != SEL_NONE) ? walk_held_r : walk_pick;
  assign o_walk_valid = (walk_sel != SEL_NONE);

  always_comb begin
    o_walk = '0;
    walk_fire = '0;
    for (int l = 0; l <= LEVELS; l++) begin
      if (walk_sel == SEL_W'(l)) begin
        o_walk = '{level: level_t'(l), index: item_r[l][CTR_IDX_W-1:0], mac: item_mac[l]};
        walk_fire[l] = i_walk_ready;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      walk_held_r <= SEL_NONE;
    end else begin
      walk_held_r <= (o_walk_valid && !i_walk_ready) ? walk_sel : SEL_NONE;
    end
  end

  // Request selection
  // A request that was offered and not taken keeps its place, so the
  // payload stays stable until accepted. Higher levels go first.
  logic [SEL_W-1:0] aes_pick;
  logic [SEL_W-1:0] gh_pick;
  logic [SEL_W-1:0] dn_pick;
  logic [SEL_W-1:0] aes_held_r;
  logic [SEL_W-1:0] gh_held_r;
  logic [SEL_W-1:0] dn_held_r;

  always_comb begin
    aes_pick = SEL_NONE;
    gh_pick  = SEL_NONE;
    dn_pick  = SEL_NONE;
    if (i_run) begin
      if (cm_issue_want) begin
        aes_pick = SEL_CTR;
      end
      for (int l = 0; l < LEVELS; l++) begin
        if (ms_aes_want[l]) begin
          aes_pick = SEL_W'(l);
        end
        if (acc_hash_want[l]) begin
          gh_pick = SEL_W'(l);
        end
        if (l < TREE_DRAM_LEVELS && acc_write_want[l]) begin
          dn_pick = SEL_W'(l);
        end
      end
    end
  end

  assign aes_sel  = (aes_held_r != SEL_NONE) ? aes_held_r : aes_pick;
  assign gh_sel   = (gh_held_r != SEL_NONE) ? gh_held_r : gh_pick;
  assign dn_sel   = (dn_held_r != SEL_NONE) ? dn_held_r : dn_pick;
  assign aes_fire = o_aes_req_valid && i_aes_req_ready;
  assign gh_fire  = o_gh_req_valid && i_gh_req_ready;
  assign dn_fire  = o_dn_req_valid && i_dn_req_ready;

  // Drop a request that an aborted command never took, so it cannot leak
  // into the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      aes_held_r <= SEL_NONE;
      gh_held_r  <= SEL_NONE;
      dn_held_r  <= SEL_NONE;
    end else begin
      aes_held_r <= (o_aes_req_valid && !i_aes_req_ready) ? aes_sel : SEL_NONE;
      gh_held_r  <= (o_gh_req_valid && !i_gh_req_ready) ? gh_sel : SEL_NONE;
      dn_held_r  <= (o_dn_req_valid && !i_dn_req_ready) ? dn_sel : SEL_NONE;
    end
  end

  // AES requests, all raw blocks under the tree key
  always_comb begin
    o_aes_req_valid = (aes_sel != SEL_NONE);
    o_aes_req = '0;
    o_aes_req.key = '{tree: 1'b1, slot: '0};
    o_aes_req.raw = 1'b1;
    if (aes_sel == SEL_CTR) begin
      o_aes_req.job = make_job(KIND_CTR, (JOB_W - 2)'(cm_tail_r));
      o_aes_req.data =
          mac_input(cm_issue_half ? i_ctr_half_hash : i_ctr_hash, cm_addr_r[ADDR_W-1:LINE_OFS_W]);
    end else begin
      for (int l = 0; l < LEVELS; l++) begin
        if (aes_sel == SEL_W'(l)) begin
          o_aes_req.job  = make_job(KIND_NODE, (JOB_W - 2)'(l));
          o_aes_req.data = mac_input(ms_value_r[l], ms_addr_r[l][ADDR_W-1:LINE_OFS_W]);
        end
      end
    end
  end

  // GHASH requests
  always_comb begin
    o_gh_req_valid = (gh_sel != SEL_NONE);
    o_gh_req = '0;
    o_gh_req.key = '{tree: 1'b1, slot: '0};
    o_gh_req.mode = GH_MODE_NODE;
    for (int l = 0; l < LEVELS; l++) begin
      if (gh_sel == SEL_W'(l)) begin
        o_gh_req.job  = make_job(KIND_NODE, (JOB_W - 2)'(l));
        o_gh_req.data = acc_node_r[l];
      end
    end
  end

  // Node writes
  always_comb begin
    o_dn_req_valid = (dn_sel != SEL_NONE);
    o_dn_req = '0;
    o_dn_req.cls = DN_META_WR;
    o_dn_req.strb = '1;
    for (int l = 0; l < TREE_DRAM_LEVELS; l++) begin
      if (dn_sel == SEL_W'(l)) begin
        o_dn_req.line_addr = acc_addr_r[l][ADDR_W-1:LINE_OFS_W];
        o_dn_req.data = acc_node_r[l];
      end
    end
  end

  // Tree top writes, root first
  always_comb begin
    o_top_valid = 1'b0;
    o_top_level = LEVEL_6;
    o_top_index = '0;
    o_top_node = '0;
    top_fire_root = 1'b0;
    top_fire_l6 = 1'b0;
    if (!i_run) begin
      o_top_valid = 1'b0;
    end else if (root_full_r && !root_written_r) begin
      o_top_valid = 1'b1;
      o_top_level = LEVEL_ROOT;
      o_top_node = root_node_r;
      top_fire_root = 1'b1;
    end else if (acc_write_want[LEVELS-1]) begin
      o_top_valid = 1'b1;
      o_top_index = TOP_IDX_W'(acc_index_r[LEVELS-1]);
      o_top_node  = acc_node_r[LEVELS-1];
      top_fire_l6 = 1'b1;
    end
  end

  // Request handshakes
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start && o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(
      o_aes_req
  ));
  a_gh_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start && o_gh_req_valid && !i_gh_req_ready |=> o_gh_req_valid && $stable(
      o_gh_req
  ));
  a_dn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start && o_dn_req_valid && !i_dn_req_ready |=> o_dn_req_valid && $stable(
      o_dn_req
  ));
  a_ctr_mac_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aes_rsp_valid[0] && (i_aes_rsp[0].job[JOB_W-1-:2] == KIND_CTR) |->
      cm_busy_r[CSLOT_W'(i_aes_rsp[0].job)] && !cm_done_r[CSLOT_W'(i_aes_rsp[0].job)]);

endmodule
