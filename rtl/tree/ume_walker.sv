// Integrity tree walker

module ume_walker
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter int unsigned SLOTS = WALK_SLOTS,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned SETS = NODE_SETS,
    parameter int unsigned WAYS = NODE_WAYS,
    parameter int unsigned WB_DEPTH = 4,
    localparam int unsigned TOP_IDX_W = $clog2(L6_NODES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic [PAGE_ADDR_W-1:0] i_meta_base,
    input logic                   i_locked,

    // Initialization: region drop and update walks
    input  logic       i_inval,
    output logic       o_inval_done,
    input  init_span_t i_span,
    input  logic       i_init_valid,
    output logic       o_init_ready,
    input  init_walk_t i_init_walk,
    output logic       o_init_busy,

    // Counter cache
    input  logic      i_walk_req_valid,
    output logic      o_walk_req_ready,
    input  walk_req_t i_walk_req,
    output logic      o_walk_rsp_valid,
    input  logic      i_walk_rsp_ready,
    output walk_rsp_t o_walk_rsp,

    // Tree top
    output level_t                     o_top_rd_level,
    output logic       [TOP_IDX_W-1:0] o_top_rd_index,
    input  tree_node_t                 i_top_rd_node,
    output logic                       o_top_wr_valid,
    output level_t                     o_top_wr_level,
    output logic       [TOP_IDX_W-1:0] o_top_wr_index,
    output logic       [          2:0] o_top_wr_entry,
    output mac_t                       o_top_wr_mac,

    // Downstream
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // GHASH unit
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    output logic    o_gh_rsp_ready,
    input  gh_rsp_t i_gh_rsp,

    // AES pool
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // Errors and statistics
    output logic     o_err_valid,
    output err_evt_t o_err,
    output logic     o_stat_node_hit,
    output logic     o_stat_node_miss,

    output logic o_clk_en
);

  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned LINES = SETS * WAYS;
  localparam int unsigned SCAN_W = $clog2(LINES + 1);
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned WB_TAG_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int unsigned TAG_ID_W = JOB_W - 2;
  localparam level_t TOP_LEVEL = 3'd5;
  localparam level_t LEVEL_ROOT = 3'd0;
  localparam int unsigned UPDATE_RESERVE = TREE_DRAM_LEVELS;

  // Walk length bound. Let M bound one node read from request to last beat,
  // H one tree MAC from request to result, and P = 2 * (SLOTS + MSHRS) + 4
  // the wait for one node cache command. A verify walk that meets no
  // write-back or update hazard answers within
  // 5 * (P + 5) + (DN_RETRIES + 1) * M + H + 8 * MSHRS + 12 cycles
  // (5M + H + 425 at the default sizes). A walk that must first wait for
  // node entries, a pending write-back of its node or an update of its node
  // waits at most one more such period, one write-back of
  // (DN_RETRIES + 1) * M, or one update walk.

  logic gclk;

  slot_t [SLOTS-1:0] slot_r, slot_nxt;
  entry_t [MSHRS-1:0] entry_r, entry_nxt;

  // Room in the node entries for each need, a cycle old
  logic [TREE_DRAM_LEVELS:0] room_ok_r;
  logic [TREE_DRAM_LEVELS:0] verify_ok_r;
  logic acquired_r, acquired_nxt;

  // Lines waiting for the hash engine: walk blocks, updated nodes, fetched nodes
  logic block_valid_r, block_valid_nxt;
  logic [JOB_W-1:0] block_job_r;
  line_t block_line_r;
  logic update_valid_r, update_valid_nxt;
  logic update_reserved_r, update_reserved_nxt;
  logic [JOB_W-1:0] update_job_r, update_job_nxt;
  line_t update_line_r, update_line_nxt;
  logic fetch_valid;
  logic [JOB_W-1:0] fetch_job;
  line_t fetch_line;

  // Commit engine
  logic [MSHR_W-1:0] commit_entry;
  line_t commit_line;
  logic commit_fill_want;
  logic commit_fill_taken;
  logic commit_done;
  logic commit_buffer_re;
  logic commit_cast_valid;
  logic commit_cast_pass;
  logic [MSHR_W-1:0] commit_cast_entry;
  level_t commit_cast_level;
  logic commit_retire;
  logic commit_err_valid;
  err_evt_t commit_err;
  logic commit_busy;

  // Region drop
  logic drop_sweep;
  logic [SET_W-1:0] drop_set;
  logic drop_busy;

  // Flush bookkeeping
  logic flush_active;
  logic [SCAN_W-1:0] scan_r, scan_nxt;
  logic [1:0] flush_out_r, flush_out_nxt;
  logic flush_fail_r, flush_fail_nxt;

  // Write-back buffer
  logic wb_push;
  level_t miss_level;
  logic [NODE_IDX_W-1:0] miss_index;
  logic wb_claim;
  logic wb_release;
  logic wb_credit;
  logic wb_query_hit;
  logic wb_span_hit;
  logic wb_empty;
  logic wb_fatal;
  logic wb_err_valid;
  err_evt_t wb_err;
  logic wb_err_ready;
  logic rd_valid;
  logic [MSHR_W-1:0] rd_entry;
  line_addr_t rd_line_addr;
  logic rd_accept;

  // Outputs held in registers
  logic report_busy;
  logic rsp_clear;
  logic [SLOT_W-1:0] rsp_slot;
  logic err_clear;
  logic [SLOT_W-1:0] err_slot;
  logic stat_hit_r, stat_hit_nxt;
  logic stat_miss_r, stat_miss_nxt;

  // Node cache
  logic cache_cmd_valid;
  logic cache_cmd_ready;
  node_op_e cache_cmd_op;
  logic [JOB_W-1:0] cache_cmd_tag;
  level_t cache_cmd_level;
  logic [NODE_IDX_W-1:0] cache_cmd_index;
  logic [2:0] cache_cmd_entry;
  mac_t cache_cmd_mac;
  logic cache_rsp_valid;
  node_op_e cache_rsp_op;
  logic [JOB_W-1:0] cache_rsp_tag;
  logic cache_rsp_hit;
  tree_node_t cache_rsp_node;
  logic cache_rsp_victim;
  level_t cache_rsp_victim_level;
  logic [NODE_IDX_W-1:0] cache_rsp_victim_index;
  logic cache_busy;

  // Entry buffer
  line_t buffer_line;

  // Node fetch path
  logic fetch_rsp;
  logic [MSHR_W-1:0] fetch_rsp_entry;
  fetch_update_t fetch_rsp_update;
  logic fetch_hash;
  logic [MSHR_W-1:0] fetch_hash_entry;
  logic fetch_stage;
  logic [MSHR_W-1:0] fetch_stage_entry;
  logic fetch_busy;

  // Hash engine
  logic [2:0] hash_src_valid;
  logic [2:0] hash_src_ready;
  logic [2:0][JOB_W-1:0] hash_src_job;
  line_t [2:0] hash_src_line;
  logic [JOB_W-1:0] hash_addr_job;
  line_addr_t hash_line_addr;
  logic [AES_LANES-1:0] mac_valid;
  logic [AES_LANES-1:0][JOB_W-1:0] mac_job;
  mac_t [AES_LANES-1:0] mac_value;
  logic hash_busy;

  // Work in flight, for the clock gate
  logic busy;

  function automatic logic [JOB_W-1:0] slot_job(input logic [SLOT_W-1:0] slot);
    return {2'b00, TAG_ID_W'(slot)};
  endfunction

  function automatic logic [JOB_W-1:0] entry_job(input logic [MSHR_W-1:0] entry);
    return {2'b01, TAG_ID_W'(entry)};
  endfunction

  // Levels a requester may still need
  function automatic level_t need(input level_t level);
    return TOP_LEVEL - level;
  endfunction

  // The metadata base only changes while the engine is idle, so a registered
  // copy keeps its adds off the input path.
  logic [PAGE_ADDR_W-1:0] meta_base_r;
  logic meta_base_moved;
  logic meta_base_settle_r;

  assign meta_base_moved = i_meta_base != meta_base_r;

  always_ff @(posedge gclk) begin
    meta_base_r <= i_meta_base;
    meta_base_settle_r <= meta_base_moved;
  end

  // Clock gate
  assign o_clk_en = !i_rst_n || i_walk_req_valid || i_init_valid || i_inval || busy ||
      meta_base_moved || meta_base_settle_r;

  ume_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     (o_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  ume_node_cache #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_cache (
      .i_clk             (gclk),
      .i_rst_n           (i_rst_n),
      .i_cmd_valid       (cache_cmd_valid),
      .o_cmd_ready       (cache_cmd_ready),
      .i_cmd_op          (cache_cmd_op),
      .i_cmd_tag         (cache_cmd_tag),
      .i_cmd_level       (cache_cmd_level),
      .i_cmd_index       (cache_cmd_index),
      .i_cmd_entry       (cache_cmd_entry),
      .i_cmd_mac         (cache_cmd_mac),
      .i_cmd_node        (commit_line),
      .o_rsp_valid       (cache_rsp_valid),
      .o_rsp_op          (cache_rsp_op),
      .o_rsp_tag         (cache_rsp_tag),
      .o_rsp_level       (miss_level),
      .o_rsp_index       (miss_index),
      .o_rsp_hit         (cache_rsp_hit),
      .o_rsp_node        (cache_rsp_node),
      .o_rsp_victim      (cache_rsp_victim),
      .o_rsp_victim_level(cache_rsp_victim_level),
      .o_rsp_victim_index(cache_rsp_victim_index),
      .i_drop_valid      (drop_sweep),
      .i_drop_set        (drop_set),
      .i_span            (i_span),
      .o_busy            (cache_busy)
  );

  ume_walk_wb #(
      .DEPTH     (WB_DEPTH),
      .READ_TAG_W(MSHR_W)
  ) u_wb (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_meta_base   (meta_base_r),
      .i_locked      (i_locked),
      .i_claim       (wb_claim),
      .i_release     (wb_release),
      .i_push_valid  (wb_push),
      .i_push_level  (cache_rsp_victim_level),
      .i_push_index  (cache_rsp_victim_index),
      .i_push_line   (cache_rsp_node),
      .o_credit      (wb_credit),
      .i_query_level (miss_level),
      .i_query_index (miss_index),
      .o_query_hit   (wb_query_hit),
      .i_span        (i_span),
      .o_span_hit    (wb_span_hit),
      .i_rd_valid    (rd_valid),
      .i_rd_tag      (rd_entry),
      .i_rd_line_addr(rd_line_addr),
      .o_rd_accept   (rd_accept),
      .o_dn_req_valid(o_dn_req_valid),
      .i_dn_req_ready(i_dn_req_ready),
      .o_dn_req      (o_dn_req),
      .i_wr_rsp_valid(i_dn_rsp_valid && i_dn_rsp.write),
      .i_wr_rsp_tag  (WB_TAG_W'(i_dn_rsp.tag)),
      .i_wr_rsp_ok   (i_dn_rsp.resp == RESP_OKAY),
      .o_err_valid   (wb_err_valid),
      .o_err         (wb_err),
      .i_err_ready   (wb_err_ready),
      .o_fatal       (wb_fatal),
      .o_empty       (wb_empty)
  );

  // Node fetches, their retries, the entry buffer and its reads
  ume_walk_fetch #(
      .MSHRS(MSHRS)
  ) u_fetch (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_entry       (entry_r),
      .i_dn_rsp_valid(i_dn_rsp_valid),
      .i_dn_rsp      (i_dn_rsp),
      .o_rsp         (fetch_rsp),
      .o_rsp_entry   (fetch_rsp_entry),
      .o_rsp_update  (fetch_rsp_update),
      .i_commit_re   (commit_buffer_re),
      .i_commit_entry(commit_cast_entry),
      .o_buffer      (buffer_line),
      .o_hash        (fetch_hash),
      .o_hash_entry  (fetch_hash_entry),
      .o_hash_valid  (fetch_valid),
      .i_hash_ready  (hash_src_ready[0]),
      .o_hash_job    (fetch_job),
      .o_hash_line   (fetch_line),
      .o_stage       (fetch_stage),
      .o_stage_entry (fetch_stage_entry),
      .o_rd_valid    (rd_valid),
      .o_rd_entry    (rd_entry),
      .o_rd_line_addr(rd_line_addr),
      .i_rd_accept   (rd_accept),
      .o_busy        (fetch_busy)
  );

  assign hash_src_valid = {update_valid_r, block_valid_r, fetch_valid};
  assign hash_src_job   = {update_job_r, block_job_r, fetch_job};
  assign hash_src_line  = {update_line_r, block_line_r, fetch_line};

  // Address of the item behind a GHASH result
  always_comb begin
    if (hash_addr_job[JOB_W-2]) begin
      hash_line_addr = entry_r[MSHR_W'(hash_addr_job)].line_addr;
    end else begin
      hash_line_addr = slot_r[SLOT_W'(hash_addr_job)].line_addr;
    end
  end

  // Address of a node that misses, kept with its entry
  // The level and index only reach bit 27 of the node offset, so the add is
  // split into 22 low bits and a precomputed choice of the bits above.
  localparam int unsigned LOW_W = META_LEVEL_SHIFT + TREE_LEVEL_W - LINE_OFS_W;
  localparam logic [ADDR_W-1:0] LEVEL_ONE = ADDR_W'(1) << META_LEVEL_SHIFT;

  logic [LINE_ADDR_W-1:0] node_base_r;
  logic [LINE_ADDR_W-LOW_W-1:0] node_base_next_r;
  logic [LOW_W:0] miss_low;
  line_addr_t miss_line_addr;
  line_addr_t level6_line_r, level7_line_r;

  always_ff @(posedge gclk) begin
    node_base_r <= LINE_ADDR_W'((page_base(meta_base_r) + META_NODE_OFS - LEVEL_ONE) >> LINE_OFS_W);
    node_base_next_r <= node_base_r[LINE_ADDR_W-1:LOW_W] + 1'b1;
  end

  assign miss_low = {1'b0, node_base_r[LOW_W-1:0]} + {1'b0, miss_level, miss_index};
  assign miss_line_addr = {
    miss_low[LOW_W] ? node_base_next_r : node_base_r[LINE_ADDR_W-1:LOW_W], miss_low[LOW_W-1:0]
  };

  ume_walk_hash #(
      .SOURCES(3)
  ) u_hash (
      .i_clk          (gclk),
      .i_rst_n        (i_rst_n),
      .i_src_valid    (hash_src_valid),
      .o_src_ready    (hash_src_ready),
      .i_src_job      (hash_src_job),
      .i_src_line     (hash_src_line),
      .o_addr_job     (hash_addr_job),
      .i_line_addr    (hash_line_addr),
      .o_gh_req_valid (o_gh_req_valid),
      .i_gh_req_ready (i_gh_req_ready),
      .o_gh_req       (o_gh_req),
      .i_gh_rsp_valid (i_gh_rsp_valid),
      .o_gh_rsp_ready (o_gh_rsp_ready),
      .i_gh_rsp       (i_gh_rsp),
      .o_aes_req_valid(o_aes_req_valid),
      .i_aes_req_ready(i_aes_req_ready),
      .o_aes_req      (o_aes_req),
      .i_aes_rsp_valid(i_aes_rsp_valid),
      .o_aes_rsp_ready(o_aes_rsp_ready),
      .i_aes_rsp      (i_aes_rsp),
      .o_mac_valid    (mac_valid),
      .o_mac_job      (mac_job),
      .o_mac          (mac_value),
      .o_busy         (hash_busy)
  );

  // Reservation of node entries for walks that may still allocate
  ume_walk_budget #(
      .SLOTS  (SLOTS),
      .MSHRS  (MSHRS),
      .RESERVE(UPDATE_RESERVE)
  ) u_budget (
      .i_clk      (gclk),
      .i_rst_n    (i_rst_n),
      .i_slot     (slot_r),
      .i_entry    (entry_r),
      .o_room_ok  (room_ok_r),
      .o_verify_ok(verify_ok_r)
  );

  logic top_update;

  // An on-chip update write this cycle holds off the update port
  always_comb begin
    top_update = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if ((slot_r[s].state == SLOT_UP_WRITE) && (slot_r[s].level >= TOP_LEVEL) &&
          ((slot_r[s].level == 3'd7) || (!update_valid_r && !update_reserved_r))) begin
        top_update = slot_r[s].level != 3'd7;
      end
    end
  end

  // Node cache port: commit, flush scan, then lookups and update writes
  logic port_scan;
  logic [SLOT_W-1:0] port_scan_slot;
  logic port_scan_last;
  logic port_slot_grant;
  logic [SLOT_W-1:0] port_slot;
  logic port_slot_write;
  logic port_entry_grant;
  logic [MSHR_W-1:0] port_entry;

  ume_walk_port #(
      .SLOTS(SLOTS),
      .MSHRS(MSHRS),
      .LINES(LINES)
  ) u_port (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_slot        (slot_r),
      .i_entry       (entry_r),
      .i_room_ok     (room_ok_r),
      .i_verify_ok   (verify_ok_r),
      .i_acquired    (acquired_r),
      .i_update_busy (update_valid_r || update_reserved_r),
      .i_top_update  (top_update),
      .i_commit_fill (commit_fill_want),
      .i_commit_entry(commit_entry),
      .i_wb_credit   (wb_credit),
      .i_scan        (scan_r),
      .i_cmd_ready   (cache_cmd_ready),
      .o_cmd_valid   (cache_cmd_valid),
      .o_cmd_op      (cache_cmd_op),
      .o_cmd_tag     (cache_cmd_tag),
      .o_cmd_level   (cache_cmd_level),
      .o_cmd_index   (cache_cmd_index),
      .o_cmd_entry   (cache_cmd_entry),
      .o_cmd_mac     (cache_cmd_mac),
      .o_fill_taken  (commit_fill_taken),
      .o_claim       (wb_claim),
      .o_scan        (port_scan),
      .o_scan_slot   (port_scan_slot),
      .o_scan_last   (port_scan_last),
      .o_slot_grant  (port_slot_grant),
      .o_slot        (port_slot),
      .o_slot_write  (port_slot_write),
      .o_entry_grant (port_entry_grant),
      .o_entry       (port_entry),
      .o_acquired    (acquired_nxt)
  );

  logic updates_active;

  always_comb begin
    flush_active   = 1'b0;
    updates_active = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_r[s].state inside {SLOT_FL_WAIT, SLOT_FL_SCAN, SLOT_FL_DRAIN}) begin
        flush_active = 1'b1;
      end
      if ((slot_r[s].state != SLOT_IDLE) && (slot_r[s].op == WALK_UPDATE)) begin
        updates_active = 1'b1;
      end
    end
  end

  // Requester behind a cache response
  logic [1:0] rsp_kind;
  logic [TAG_ID_W-1:0] rsp_id;
  logic req_for_update;

  assign rsp_kind = cache_rsp_tag[JOB_W-1-:2];
  assign rsp_id   = cache_rsp_tag[TAG_ID_W-1:0];

  always_comb begin
    if (rsp_kind == KIND_ENTRY) begin
      req_for_update = entry_r[MSHR_W'(rsp_id)].for_update;
    end else begin
      req_for_update = slot_r[SLOT_W'(rsp_id)].op == WALK_UPDATE;
    end
  end


  // Match a missing node against entries, write-backs and update carriers
  logic cam_hit;
  logic [MSHR_W-1:0] cam_idx;
  logic cam_resolved;
  logic miss_blocked;
  logic any_free;
  logic [MSHR_W-1:0] free_idx;

  always_comb begin
    cam_hit  = 1'b0;
    cam_idx  = '0;
    any_free = 1'b0;
    free_idx = '0;
    for (int e = MSHRS - 1; e >= 0; e--) begin
      if (entry_r[e].valid && (entry_r[e].level == miss_level) && (entry_r[e].index == miss_index)) begin
        cam_hit = 1'b1;
        cam_idx = MSHR_W'(e);
      end
      if (!entry_r[e].valid) begin
        any_free = 1'b1;
        free_idx = MSHR_W'(e);
      end
    end
    cam_resolved = entry_r[cam_idx].result != RESULT_NONE;
    miss_blocked = wb_query_hit;
    for (int s = 0; s < SLOTS; s++) begin
      if ((slot_r[s].op == WALK_UPDATE) &&
          (slot_r[s].state inside {SLOT_UP_HASH, SLOT_UP_WRITE, SLOT_UP_WRITE_WAIT, SLOT_UP_FETCH}) &&
          (slot_r[s].level == miss_level) && (slot_r[s].index == page_idx_t'(miss_index))) begin
        miss_blocked = 1'b1;
      end
    end
  end

  // Commit engine: installs passed nodes top down and retires failed ones
  assign commit_done = cache_rsp_valid && (rsp_kind == KIND_COMMIT);

  ume_walk_commit #(
      .MSHRS(MSHRS)
  ) u_commit (
      .i_clk       (gclk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_buffer    (buffer_line),
      .i_fill_taken(commit_fill_taken),
      .i_done      (commit_done),
      .o_buffer_re (commit_buffer_re),
      .o_cast_valid(commit_cast_valid),
      .o_cast_pass (commit_cast_pass),
      .o_cast_entry(commit_cast_entry),
      .o_cast_level(commit_cast_level),
      .o_retire    (commit_retire),
      .o_fill_want (commit_fill_want),
      .o_entry     (commit_entry),
      .o_line      (commit_line),
      .o_err_valid (commit_err_valid),
      .o_err       (commit_err),
      .o_busy      (commit_busy)
  );

  // Walk responses and error events
  ume_walk_report #(
      .SLOTS(SLOTS)
  ) u_report (
      .i_clk             (gclk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot_r),
      .o_walk_rsp_valid  (o_walk_rsp_valid),
      .i_walk_rsp_ready  (i_walk_rsp_ready),
      .o_walk_rsp        (o_walk_rsp),
      .o_rsp_clear       (rsp_clear),
      .o_rsp_slot        (rsp_slot),
      .i_commit_err_valid(commit_err_valid),
      .i_commit_err      (commit_err),
      .i_wb_err_valid    (wb_err_valid),
      .i_wb_err          (wb_err),
      .o_wb_err_ready    (wb_err_ready),
      .o_err_clear       (err_clear),
      .o_err_slot        (err_slot),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err),
      .o_busy            (report_busy)
  );

  // Walk request slot
  logic free_general;
  logic free_any;
  logic [SLOT_W-1:0] general_idx;
  logic [SLOT_W-1:0] any_idx;

  always_comb begin
    free_general = 1'b0;
    free_any = 1'b0;
    general_idx = '0;
    any_idx = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_r[s].state == SLOT_IDLE) begin
        free_any = 1'b1;
        any_idx  = SLOT_W'(s);
        if (s < SLOTS - 1) begin
          free_general = 1'b1;
          general_idx  = SLOT_W'(s);
        end
      end
    end
    case (i_walk_req.op)
      WALK_VERIFY: o_walk_req_ready = i_rst_n && free_general && !block_valid_r;
      WALK_UPDATE: o_walk_req_ready = i_rst_n && free_any && !block_valid_r && !flush_active;
      WALK_FLUSH: o_walk_req_ready = i_rst_n && free_general && !flush_active;
      default: o_walk_req_ready = 1'b0;
    endcase
    o_init_ready = i_rst_n && free_any && !flush_active && !(i_walk_req_valid && o_walk_req_ready);
  end

  // Broadcast of a resolved entry, kills and overwrites
  logic cast_valid;
  logic cast_pass;
  logic [MSHR_W-1:0] cast_entry;
  level_t cast_fail_level;
  tree_node_t cast_node;
  logic [1:0] kill_valid;
  level_t [1:0] kill_level;
  page_idx_t [1:0] kill_index;
  logic [1:0][SLOT_W-1:0] kill_slot;
  logic [1:0] overwrite_valid;
  level_t [1:0] overwrite_level;
  page_idx_t [1:0] overwrite_index;
  mac_t [1:0] overwrite_mac;
  logic accept;
  logic [SLOT_W-1:0] accept_slot;

  // Pick the lowest entry waiting on an on-chip parent
  // The pick is registered a cycle ahead of the read, because picking, reading
  // the on-chip level and writing the expected MAC did not fit in one cycle.
  // A read whose entry has since moved on or changed node writes nothing.
  logic [MSHRS-1:0] top_wait;
  logic [MSHRS-1:0] top_pick;
  logic [NODE_IDX_W-1:0] top_index;
  logic top_read_valid_r;
  logic [MSHRS-1:0] top_read_entry_r;
  logic [NODE_IDX_W-1:0] top_read_index_r;
  logic top_read_go;
  logic [MSHRS-1:0] top_read_hit;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      top_wait[e] = entry_r[e].valid && (entry_r[e].parent == PARENT_TOP) && (entry_r[e].result == RESULT_NONE) &&
          !top_read_entry_r[e];
      top_read_hit[e] = top_read_entry_r[e] && entry_r[e].valid && (entry_r[e].parent == PARENT_TOP) &&
          (entry_r[e].result == RESULT_NONE) && (entry_r[e].index == top_read_index_r);
    end
    top_pick  = top_wait & (~top_wait + 1'b1);
    top_index = '0;
    for (int e = 0; e < MSHRS; e++) begin
      top_index |= top_pick[e] ? entry_r[e].index : '0;
    end
  end

  // Load the next pick once the port has taken the last one
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      top_read_valid_r <= 1'b0;
      top_read_entry_r <= '0;
      top_read_index_r <= '0;
    end else if (!top_read_valid_r || top_read_go) begin
      top_read_valid_r <= |top_pick;
      top_read_entry_r <= top_pick;
      top_read_index_r <= top_index;
    end
  end

  always_comb begin
    logic picked;
    logic retry;
    logic [SLOT_W-1:0] slot_id;
    logic [MSHR_W-1:0] entry_id;
    logic overwrite_hit;
    tree_node_t modified;

    slot_nxt = slot_r;
    entry_nxt = entry_r;
    block_valid_nxt = block_valid_r;
    update_valid_nxt = update_valid_r;
    update_reserved_nxt = update_reserved_r;
    update_job_nxt = update_job_r;
    update_line_nxt = update_line_r;
    scan_nxt = scan_r;
    flush_out_nxt = flush_out_r;
    flush_fail_nxt = flush_fail_r;
    wb_release = 1'b0;
    stat_hit_nxt = 1'b0;
    stat_miss_nxt = 1'b0;
    o_top_rd_level = 3'd6;
    o_top_rd_index = '0;
    top_read_go = 1'b0;
    o_top_wr_valid = 1'b0;
    o_top_wr_level = '0;
    o_top_wr_index = '0;
    o_top_wr_entry = '0;
    o_top_wr_mac = '0;
    cast_valid = 1'b0;
    cast_pass = 1'b0;
    cast_entry = '0;
    cast_fail_level = '0;
    cast_node = buffer_line;
    kill_valid = '0;
    kill_level = '0;
    kill_index = '0;
    kill_slot = '0;
    overwrite_valid = '0;
    overwrite_level = '0;
    overwrite_index = '0;
    overwrite_mac = '0;
    wb_push = 1'b0;
    accept = 1'b0;
    accept_slot = '0;
    picked = 1'b0;
    retry = 1'b0;
    slot_id = '0;
    entry_id = '0;
    overwrite_hit = 1'b0;
    modified = '0;

    // Take lines the hash engine accepted
    if (hash_src_ready[1]) block_valid_nxt = 1'b0;
    if (hash_src_ready[2]) begin
      update_valid_nxt = 1'b0;
      update_reserved_nxt = 1'b0;
    end

    // Collect finished MACs
    for (int l = 0; l < AES_LANES; l++) begin
      if (mac_valid[l]) begin
        if (mac_job[l][JOB_W-2]) begin
          entry_id = MSHR_W'(mac_job[l]);
          entry_nxt[entry_id].mac = mac_value[l];
          entry_nxt[entry_id].mac_valid = 1'b1;
          entry_nxt[entry_id].hash_busy = 1'b0;
        end else begin
          slot_id = SLOT_W'(mac_job[l]);
          slot_nxt[slot_id].mac = mac_value[l];
          slot_nxt[slot_id].mac_valid = 1'b1;
          slot_nxt[slot_id].hash_busy = 1'b0;
          if (slot_r[slot_id].state == SLOT_UP_HASH) begin
            slot_nxt[slot_id].state = SLOT_UP_WRITE;
          end
        end
      end
    end

    // Each step clears the pick variables, so that no step's logic hangs
    // off the picks of the steps before it
    slot_id  = '0;
    entry_id = '0;

    // Node fetch responses
    if (wb_fatal && flush_active) begin
      flush_fail_nxt = 1'b1;
    end
    if (fetch_rsp) begin
      entry_nxt[fetch_rsp_entry].beat_err = fetch_rsp_update.beat_err;
      entry_nxt[fetch_rsp_entry].fetch_busy = fetch_rsp_update.fetch_busy;
      entry_nxt[fetch_rsp_entry].fetch_req = fetch_rsp_update.fetch_req;
      entry_nxt[fetch_rsp_entry].retries = fetch_rsp_update.retries;
      entry_nxt[fetch_rsp_entry].result = fetch_rsp_update.result;
      entry_nxt[fetch_rsp_entry].fail_level = fetch_rsp_update.fail_level;
      entry_nxt[fetch_rsp_entry].raise = fetch_rsp_update.raise;
      entry_nxt[fetch_rsp_entry].cause = fetch_rsp_update.cause;
      entry_nxt[fetch_rsp_entry].hash_req = fetch_rsp_update.hash_req;
    end

    // Cache responses
    if (cache_rsp_valid) begin
      case (rsp_kind)
        KIND_COMMIT, KIND_FLUSH: begin
          wb_release = 1'b1;
          if (rsp_kind == KIND_COMMIT) begin
            entry_nxt[commit_entry].valid = 1'b0;
          end else begin
            flush_out_nxt = flush_out_nxt - 1'b1;
          end
          wb_push = cache_rsp_victim;
        end
        default: begin
          stat_hit_nxt  = cache_rsp_hit;
          stat_miss_nxt = !cache_rsp_hit;
          if (cache_rsp_hit) begin
            if (rsp_kind == KIND_ENTRY) begin
              entry_id = MSHR_W'(rsp_id);
              entry_nxt[entry_id].expected =
                  lanes_to_mac(cache_rsp_node.entry[entry_r[entry_id].index[2:0]]);
              entry_nxt[entry_id].parent = PARENT_EXP;
              entry_nxt[entry_id].token = 1'b0;
            end else if (slot_r[SLOT_W'(rsp_id)].op == WALK_VERIFY) begin
              slot_id = SLOT_W'(rsp_id);
              slot_nxt[slot_id].expected =
                  lanes_to_mac(cache_rsp_node.entry[slot_r[slot_id].index[2:0]]);
              slot_nxt[slot_id].expected_valid = 1'b1;
              slot_nxt[slot_id].state = SLOT_CHECK;
              slot_nxt[slot_id].token = 1'b0;
            end else begin
              // The entry is written, so carry the parent upwards
              slot_id = SLOT_W'(rsp_id);
              update_valid_nxt = 1'b1;
              update_job_nxt = slot_job(slot_id);
              update_line_nxt = cache_rsp_node;
              slot_nxt[slot_id].token = 1'b0;
              slot_nxt[slot_id].level = miss_level;
              slot_nxt[slot_id].line_addr = miss_line_addr;
              slot_nxt[slot_id].index = page_idx_t'(miss_index);
              slot_nxt[slot_id].state = SLOT_UP_HASH;
              slot_nxt[slot_id].hash_busy = 1'b1;
              slot_nxt[slot_id].mac_valid = 1'b0;
              if (!slot_r[slot_id].rsp_done) begin
                slot_nxt[slot_id].rsp_pending = 1'b1;
                slot_nxt[slot_id].rsp_done = 1'b1;
              end
              kill_valid[0] = 1'b1;
              kill_level[0] = miss_level;
              kill_index[0] = page_idx_t'(miss_index);
              kill_slot[0] = slot_id;
              overwrite_valid[0] = 1'b1;
              overwrite_level[0] = slot_r[slot_id].level;
              overwrite_index[0] = slot_r[slot_id].index;
              overwrite_mac[0] = slot_r[slot_id].mac;
            end
          end else begin
            // Miss: join a node entry, allocate one or try again later
            entry_id = cam_idx;
            if (cam_hit && !cam_resolved) begin
            end else if (!cam_hit && !miss_blocked && any_free) begin
              entry_id = free_idx;
              entry_nxt[entry_id] = '0;
              entry_nxt[entry_id].valid = 1'b1;
              entry_nxt[entry_id].level = miss_level;
              entry_nxt[entry_id].index = miss_index;
              entry_nxt[entry_id].fetch_req = 1'b1;
              entry_nxt[entry_id].parent = (miss_level == TOP_LEVEL) ? PARENT_TOP : PARENT_NEED;
              entry_nxt[entry_id].token = miss_level != TOP_LEVEL;
              entry_nxt[entry_id].for_update = req_for_update;
              entry_nxt[entry_id].line_addr = miss_line_addr;
            end else begin
              retry = 1'b1;
            end
            // A verify walk keeps its reservation while it retries, so it
            // never has to win entries back in the middle of its chain
            if (rsp_kind == KIND_ENTRY) begin
              entry_nxt[MSHR_W'(rsp_id)].token  = retry && !req_for_update;
              entry_nxt[MSHR_W'(rsp_id)].parent = retry ? PARENT_NEED : PARENT_LINK;
              entry_nxt[MSHR_W'(rsp_id)].link   = entry_id;
            end else begin
              slot_id = SLOT_W'(rsp_id);
              slot_nxt[slot_id].token = retry && !req_for_update;
              slot_nxt[slot_id].link = entry_id;
              slot_nxt[slot_id].linked = !retry;
              if (slot_r[slot_id].op == WALK_VERIFY) begin
                slot_nxt[slot_id].state = retry ? SLOT_LOOKUP : SLOT_CHECK;
              end else begin
                update_reserved_nxt = 1'b0;
                slot_nxt[slot_id].state = retry ? SLOT_UP_WRITE : SLOT_UP_FETCH;
              end
            end
            if (req_for_update && !retry) begin
              entry_nxt[entry_id].for_update = 1'b1;
            end
          end
        end
      endcase
    end

    slot_id  = '0;
    entry_id = '0;

    // On-chip levels: update writes first, then level-5 parent reads
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if ((slot_r[s].state == SLOT_UP_WRITE) && (slot_r[s].level >= TOP_LEVEL) &&
          ((slot_r[s].level == 3'd7) || (!update_valid_r && !update_reserved_r))) begin
        picked  = 1'b1;
        slot_id = SLOT_W'(s);
      end
    end
    if (picked) begin
      o_top_rd_level = (slot_r[slot_id].level == 3'd7) ? LEVEL_ROOT : slot_r[slot_id].level + 1'b1;
      o_top_rd_index = TOP_IDX_W'(slot_r[slot_id].index >> 3);
      o_top_wr_valid = i_rst_n;
      o_top_wr_level = o_top_rd_level;
      o_top_wr_index = o_top_rd_index;
      o_top_wr_entry = (slot_r[slot_id].level == 3'd7) ? {2'b00, slot_r[slot_id].index[0]} : slot_r[slot_id].index[2:0];
      o_top_wr_mac = slot_r[slot_id].mac;
      if (slot_r[slot_id].level == 3'd7) begin
        slot_nxt[slot_id].state = SLOT_DONE;
      end else begin
        modified = i_top_rd_node;
        modified.entry[slot_r[slot_id].index[2:0]] = mac_to_lanes(slot_r[slot_id].mac);
        update_valid_nxt = 1'b1;
        update_job_nxt = slot_job(slot_id);
        update_line_nxt = modified;
        slot_nxt[slot_id].level = slot_r[slot_id].level + 1'b1;
        slot_nxt[slot_id].line_addr =
            ((slot_r[slot_id].level == TOP_LEVEL) ? level6_line_r : level7_line_r) |
            line_addr_t'(TOP_IDX_W'(slot_r[slot_id].index >> 3));
        slot_nxt[slot_id].index = slot_r[slot_id].index >> 3;
        slot_nxt[slot_id].state = SLOT_UP_HASH;
        slot_nxt[slot_id].hash_busy = 1'b1;
        slot_nxt[slot_id].mac_valid = 1'b0;
        kill_valid[1] = 1'b1;
        kill_level[1] = slot_r[slot_id].level + 1'b1;
        kill_index[1] = slot_r[slot_id].index >> 3;
        kill_slot[1] = slot_id;
        overwrite_valid[1] = 1'b1;
        overwrite_level[1] = slot_r[slot_id].level;
        overwrite_index[1] = slot_r[slot_id].index;
        overwrite_mac[1] = slot_r[slot_id].mac;
      end
    end else begin
      top_read_go = top_read_valid_r;
      o_top_rd_level = 3'd6;
      o_top_rd_index = TOP_IDX_W'(top_read_index_r >> 3);
      for (int e = 0; e < MSHRS; e++) begin
        if (top_read_valid_r && top_read_hit[e]) begin
          entry_nxt[e].expected = lanes_to_mac(i_top_rd_node.entry[top_read_index_r[2:0]]);
          entry_nxt[e].parent   = PARENT_EXP;
        end
      end
    end
    picked = 1'b0;

    // Stop update walks whose node a later update has rewritten
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (kill_valid[k] && (SLOT_W'(s) != kill_slot[k]) && (slot_r[s].op == WALK_UPDATE) &&
            (slot_r[s].state inside {SLOT_UP_HASH, SLOT_UP_WRITE, SLOT_UP_FETCH}) &&
            (slot_r[s].level == kill_level[k]) && (slot_r[s].index == kill_index[k])) begin
          slot_nxt[s].state  = SLOT_UP_DRAIN;
          slot_nxt[s].linked = 1'b0;
        end
      end
    end

    slot_id = '0;
    entry_id = '0;

    // Commit engine
    cast_valid = commit_cast_valid;
    cast_pass = commit_cast_pass;
    cast_entry = commit_cast_entry;
    cast_fail_level = commit_cast_level;
    if (commit_retire) begin
      entry_nxt[commit_cast_entry].valid = 1'b0;
    end

    // Apply the broadcast to linked slots and entries
    if (cast_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_r[s].linked && (slot_r[s].link == cast_entry) && (slot_r[s].state inside {SLOT_CHECK, SLOT_UP_FETCH})) begin
          slot_nxt[s].linked = 1'b0;
          if (cast_pass && (slot_r[s].state == SLOT_CHECK)) begin
            slot_nxt[s].expected = lanes_to_mac(cast_node.entry[slot_r[s].index[2:0]]);
            slot_nxt[s].expected_valid = 1'b1;
          end else if (cast_pass) begin
            slot_nxt[s].state = SLOT_UP_WRITE;
          end else begin
            slot_nxt[s].fail = 1'b1;
            slot_nxt[s].fail_level = cast_fail_level;
            slot_nxt[s].state = SLOT_DONE;
            if (!slot_r[s].rsp_done) begin
              slot_nxt[s].rsp_pending = 1'b1;
              slot_nxt[s].rsp_done = 1'b1;
            end
          end
        end
      end
      for (int e = 0; e < MSHRS; e++) begin
        if (entry_r[e].valid && (entry_r[e].parent == PARENT_LINK) && (entry_r[e].link == cast_entry)) begin
          entry_nxt[e].parent = PARENT_EXP;
          if (cast_pass) begin
            entry_nxt[e].expected = lanes_to_mac(cast_node.entry[entry_r[e].index[2:0]]);
          end else begin
            entry_nxt[e].result = RESULT_FAIL;
            entry_nxt[e].fail_level = cast_fail_level;
            entry_nxt[e].raise = 1'b0;
            entry_nxt[e].fetch_req = 1'b0;
            entry_nxt[e].hash_req = 1'b0;
          end
        end
      end
    end

    // Pass update marks to the entries they wait on
    for (int e = 0; e < MSHRS; e++) begin
      if (entry_r[e].valid && entry_r[e].for_update && (entry_r[e].parent == PARENT_LINK)) begin
        entry_nxt[entry_r[e].link].for_update = 1'b1;
      end
    end

    // Overwrite expected MACs of children whose entry an update rewrote
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (overwrite_valid[k] && (overwrite_level[k] == 3'd0) && (slot_r[s].state == SLOT_CHECK) && slot_r[s].expected_valid &&
            (slot_r[s].index == overwrite_index[k])) begin
          slot_nxt[s].expected = overwrite_mac[k];
        end
      end
      for (int e = 0; e < MSHRS; e++) begin
        if (overwrite_valid[k] && entry_r[e].valid && (entry_r[e].parent == PARENT_EXP) && (entry_r[e].level == overwrite_level[k]) &&
            (entry_r[e].index == NODE_IDX_W'(overwrite_index[k]))) begin
          entry_nxt[e].expected = overwrite_mac[k];
        end
      end
    end

    // Check nodes against their expected MACs
    for (int e = 0; e < MSHRS; e++) begin
      overwrite_hit = 1'b0;
      for (int k = 0; k < 2; k++) begin
        overwrite_hit |= overwrite_valid[k] && (entry_r[e].level == overwrite_level[k]) && (entry_r[e].index == NODE_IDX_W'(overwrite_index[k]));
      end
      if (entry_r[e].valid && (entry_r[e].result == RESULT_NONE) && (entry_r[e].parent == PARENT_EXP) &&
          entry_r[e].mac_valid && !overwrite_hit) begin
        if (entry_r[e].mac == entry_r[e].expected) begin
          entry_nxt[e].result = RESULT_PASS;
        end else begin
          entry_nxt[e].result = RESULT_FAIL;
          entry_nxt[e].fail_level = entry_r[e].level + 1'b1;
          entry_nxt[e].raise = 1'b1;
          entry_nxt[e].cause = CAUSE_TREE_MAC;
        end
      end
    end

    // Check counter blocks and retire slots
    for (int s = 0; s < SLOTS; s++) begin
      overwrite_hit = 1'b0;
      for (int k = 0; k < 2; k++) begin
        overwrite_hit |= overwrite_valid[k] && (overwrite_level[k] == 3'd0) && (slot_r[s].index == overwrite_index[k]);
      end
      case (slot_r[s].state)
        SLOT_CHECK: begin
          if (slot_r[s].expected_valid && slot_r[s].mac_valid && !overwrite_hit) begin
            slot_nxt[s].state = SLOT_DONE;
            slot_nxt[s].rsp_pending = 1'b1;
            slot_nxt[s].rsp_done = 1'b1;
            if (slot_r[s].mac != slot_r[s].expected) begin
              slot_nxt[s].fail = 1'b1;
              slot_nxt[s].fail_level = 3'd1;
              slot_nxt[s].err_pending = 1'b1;
            end
          end
        end
        SLOT_DONE: begin
          if (!slot_r[s].rsp_pending && !slot_r[s].hash_busy && !slot_r[s].err_pending) begin
            slot_nxt[s].state = SLOT_IDLE;
          end
        end
        SLOT_UP_DRAIN: begin
          if (!slot_r[s].hash_busy) begin
            slot_nxt[s].state = SLOT_IDLE;
          end
        end
        SLOT_FL_WAIT: begin
          if (!updates_active) begin
            slot_nxt[s].state = SLOT_FL_SCAN;
          end
        end
        SLOT_FL_DRAIN: begin
          if ((flush_out_r == '0) && wb_empty) begin
            slot_nxt[s].state = SLOT_DONE;
            slot_nxt[s].rsp_pending = 1'b1;
            slot_nxt[s].rsp_done = 1'b1;
            slot_nxt[s].fail = flush_fail_r;
          end
        end
        default: ;
      endcase
    end

    // Node cache commands
    if (port_scan) begin
      scan_nxt = scan_r + 1'b1;
      flush_out_nxt = flush_out_nxt + 1'b1;
      if (port_scan_last) begin
        slot_nxt[port_scan_slot].state = SLOT_FL_DRAIN;
      end
    end
    if (port_slot_grant) begin
      slot_nxt[port_slot].state = port_slot_write ? SLOT_UP_WRITE_WAIT : SLOT_LOOKUP_WAIT;
      slot_nxt[port_slot].token = 1'b1;
      if (port_slot_write) begin
        update_reserved_nxt = 1'b1;
      end
    end
    if (port_entry_grant) begin
      entry_nxt[port_entry].parent = PARENT_WAIT;
      if (!entry_r[port_entry].token) begin
        entry_nxt[port_entry].token = 1'b1;
      end
    end

    // Entry buffer reads for hashing, after the commit engine
    if (fetch_hash) begin
      entry_nxt[fetch_hash_entry].hash_req  = 1'b0;
      entry_nxt[fetch_hash_entry].hash_busy = 1'b1;
    end

    // Stage one node fetch for the downstream port
    if (fetch_stage) begin
      entry_nxt[fetch_stage_entry].fetch_req  = 1'b0;
      entry_nxt[fetch_stage_entry].fetch_busy = 1'b1;
    end

    // Walk responses and error events
    if (rsp_clear) begin
      slot_nxt[rsp_slot].rsp_pending = 1'b0;
    end
    if (err_clear) begin
      slot_nxt[err_slot].err_pending = 1'b0;
    end

    // Accept a walk
    if (i_walk_req_valid && o_walk_req_ready) begin
      slot_id = (i_walk_req.op == WALK_UPDATE) ? any_idx : general_idx;
      accept = 1'b1;
      accept_slot = slot_id;
      slot_nxt[slot_id] = '0;
      slot_nxt[slot_id].op = i_walk_req.op;
      slot_nxt[slot_id].tag = i_walk_req.tag;
      slot_nxt[slot_id].index = i_walk_req.page;
      slot_nxt[slot_id].line_addr =
          line_addr_t'(ctr_block_addr(meta_base_r, i_walk_req.page) >> LINE_OFS_W);
      case (i_walk_req.op)
        WALK_VERIFY: begin
          slot_nxt[slot_id].state = SLOT_LOOKUP;
          slot_nxt[slot_id].hash_busy = 1'b1;
          block_valid_nxt = 1'b1;
        end
        WALK_UPDATE: begin
          slot_nxt[slot_id].state = SLOT_UP_HASH;
          slot_nxt[slot_id].hash_busy = 1'b1;
          block_valid_nxt = 1'b1;
        end
        default: begin
          slot_nxt[slot_id].state = SLOT_FL_WAIT;
          scan_nxt = '0;
          flush_fail_nxt = 1'b0;
        end
      endcase
    end else if (i_init_valid && o_init_ready) begin
      // Start with the MAC in hand and no response owed
      slot_nxt[any_idx] = '0;
      slot_nxt[any_idx].op = WALK_UPDATE;
      slot_nxt[any_idx].init = 1'b1;
      slot_nxt[any_idx].level = i_init_walk.level;
      slot_nxt[any_idx].index = i_init_walk.index;
      slot_nxt[any_idx].mac = i_init_walk.mac;
      slot_nxt[any_idx].mac_valid = 1'b1;
      slot_nxt[any_idx].rsp_done = 1'b1;
      slot_nxt[any_idx].state = SLOT_UP_WRITE;
    end
  end

  // Control registers
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_r[s].state <= SLOT_IDLE;
        slot_r[s].linked <= 1'b0;
        slot_r[s].token <= 1'b0;
        slot_r[s].rsp_pending <= 1'b0;
        slot_r[s].err_pending <= 1'b0;
        slot_r[s].hash_busy <= 1'b0;
      end
      for (int e = 0; e < MSHRS; e++) begin
        entry_r[e].valid <= 1'b0;
      end
      acquired_r <= 1'b0;
      block_valid_r <= 1'b0;
      update_valid_r <= 1'b0;
      update_reserved_r <= 1'b0;
      scan_r <= '0;
      flush_out_r <= '0;
      flush_fail_r <= 1'b0;
      stat_hit_r <= 1'b0;
      stat_miss_r <= 1'b0;
    end else begin
      slot_r <= slot_nxt;
      entry_r <= entry_nxt;
      acquired_r <= acquired_nxt;
      block_valid_r <= block_valid_nxt;
      update_valid_r <= update_valid_nxt;
      update_reserved_r <= update_reserved_nxt;
      scan_r <= scan_nxt;
      flush_out_r <= flush_out_nxt;
      flush_fail_r <= flush_fail_nxt;
      stat_hit_r <= stat_hit_nxt;
      stat_miss_r <= stat_miss_nxt;
    end
  end

  // Data registers
  always_ff @(posedge gclk) begin
    if (accept && (i_walk_req.op != WALK_FLUSH)) begin
      block_job_r  <= slot_job(accept_slot);
      block_line_r <= line_t'(i_walk_req.block);
    end
    update_job_r  <= update_job_nxt;
    update_line_r <= update_line_nxt;
  end

  // Keep the on-chip node addresses ready, because an update walk that climbs
  // to level 6 or 7 has no time left for the metadata base add.
  always_ff @(posedge gclk) begin
    level6_line_r <= line_addr_t'(node_addr(meta_base_r, 3'd6, '0) >> LINE_OFS_W);
    level7_line_r <= line_addr_t'(node_addr(meta_base_r, 3'd7, '0) >> LINE_OFS_W);
  end

  assign o_stat_node_hit  = stat_hit_r;
  assign o_stat_node_miss = stat_miss_r;

  // Region drop for initialization
  ume_walk_drop #(
      .SLOTS(SLOTS),
      .MSHRS(MSHRS),
      .SETS (SETS)
  ) u_drop (
      .i_clk      (gclk),
      .i_rst_n    (i_rst_n),
      .i_inval    (i_inval),
      .i_span     (i_span),
      .i_slot     (slot_r),
      .i_entry    (entry_r),
      .i_wb_hit   (wb_span_hit),
      .o_sweep    (drop_sweep),
      .o_set      (drop_set),
      .o_done     (o_inval_done),
      .o_busy     (drop_busy),
      .o_init_busy(o_init_busy)
  );

  // Activity for the clock gate
  always_comb begin
    busy = block_valid_r || update_valid_r || update_reserved_r || fetch_busy || commit_busy ||
        report_busy || !wb_empty || o_dn_req_valid || stat_hit_r || stat_miss_r || cache_busy || hash_busy ||
        drop_busy;
    for (int s = 0; s < SLOTS; s++) begin
      busy |= slot_r[s].state != SLOT_IDLE;
    end
    for (int e = 0; e < MSHRS; e++) begin
      busy |= entry_r[e].valid;
    end
  end

  // Handshakes and invariants
  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_walk_rsp_valid && !i_walk_rsp_ready) |=> (o_walk_rsp_valid && $stable(
        o_walk_rsp
    ));
  endproperty
  a_rsp_stable :
  assert property (p_rsp_stable);

  property p_idle_gate;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!busy && !i_walk_req_valid && !i_init_valid && !i_inval && i_rst_n && !meta_base_moved &&
       !meta_base_settle_r) |->
      !o_clk_en;
  endproperty
  a_idle_gate :
  assert property (p_idle_gate);

  property p_block_stage_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
      (block_valid_r && !hash_src_ready[1]) |=> (block_valid_r && $stable(
        block_job_r
    ) && $stable(
        block_line_r
    ));
  endproperty
  a_block_stage_kept :
  assert property (p_block_stage_kept);

  property p_response_owner;
    @(posedge i_clk) disable iff (!i_rst_n)
      cache_rsp_valid |-> (((rsp_kind == KIND_COMMIT) && (cache_rsp_op == NODE_FILL)) ||
                        ((rsp_kind == KIND_FLUSH) && (cache_rsp_op == NODE_FLUSH)) ||
                        ((rsp_kind == KIND_ENTRY) && (rsp_id < TAG_ID_W'(MSHRS))) ||
                        ((rsp_kind == KIND_SLOT) && (rsp_id < TAG_ID_W'(SLOTS))));
  endproperty
  a_response_owner :
  assert property (p_response_owner);

  // Sizes
  initial begin
    if (MSHRS > WALK_MAX_MSHRS) $error("MSHRS must fit the walker's entry links");
    if (MSHRS < 2 * TREE_DRAM_LEVELS)
      $error("MSHRS must hold a verify chain and the update reserve");
    if (SLOTS < 2) $error("SLOTS must leave one slot to update walks");
  end

  property p_no_dn_rsp_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_dn_rsp_valid |-> busy;
  endproperty
  a_no_dn_rsp_when_idle :
  assert property (p_no_dn_rsp_when_idle);

  // An update never meets a node entry that holds its expected MAC. A miss on
  // a node is held while an update carries the node's MAC, and an update that
  // finds the node in flight joins its entry, so the entry overwrite above is
  // kept only as a guard.
  logic entry_overwrite;

  always_comb begin
    entry_overwrite = 1'b0;
    for (int k = 0; k < 2; k++) begin
      for (int e = 0; e < MSHRS; e++) begin
        entry_overwrite |= overwrite_valid[k] && entry_r[e].valid && (entry_r[e].parent == PARENT_EXP) &&
            (entry_r[e].level == overwrite_level[k]) && (entry_r[e].index == NODE_IDX_W'(overwrite_index[k]));
      end
    end
  end

  property p_entry_overwrite_unreached;
    @(posedge i_clk) disable iff (!i_rst_n) !entry_overwrite;
  endproperty
  a_entry_overwrite_unreached :
  assert property (p_entry_overwrite_unreached);

  // One on-chip parent read in flight
  a_top_read_onehot :
  assert property (@(posedge gclk) disable iff (!i_rst_n) $onehot0(
      top_read_entry_r
  ) && (top_read_valid_r == (|top_read_entry_r)));

endmodule
