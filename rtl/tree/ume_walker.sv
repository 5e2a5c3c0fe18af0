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
    parameter int unsigned LEVELS = TREE_DRAM_LEVELS,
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
  localparam int unsigned UPDATE_RESERVE = LEVELS;

  // Walk length bound. Let R bound one node read and W one node write-back,
  // from the offer on the master port to the last beat or the write response.
  // A commit fill waits for a free write-back place, so besides the wait for
  // its own node's write-back a verify walk can wait for MSHRS / WB_DEPTH
  // write-backs, each with its retries. At the default sizes a walk with no
  // hazard answers within 5R + 20W + H + 460 cycles (H one tree MAC).

  logic gclk;

  // Registers of the slot and entry tables
  slot_t [SLOTS-1:0] slot_r;
  entry_t [MSHRS-1:0] entry_r;
  logic slots_busy;
  logic entries_busy;

  // Room in the node entries for each need, a cycle old
  logic [LEVELS:0] room_ok_r;
  logic [LEVELS:0] verify_ok_r;
  logic acquired_r, acquired_nxt;

  // Lines waiting for the hash engine: counter lines, updated nodes, fetched nodes
  logic block_valid;
  logic [JOB_W-1:0] block_job;
  line_t block_line;
  logic update_valid;
  logic [JOB_W-1:0] update_job;
  line_t update_line;
  logic update_busy;
  logic fetch_valid;
  logic [JOB_W-1:0] fetch_job;
  line_t fetch_line;

  // Commit engine
  logic [MSHR_W-1:0] commit_entry;
  line_t commit_line;
  logic commit_fill_want;
  logic commit_fill_taken;
  logic commit_done;
  logic commit_cast_valid;
  logic commit_cast_pass;
  logic [MSHR_W-1:0] commit_cast_entry;
  level_t commit_cast_level;
  logic commit_err_valid;
  err_evt_t commit_err;

  // Region drop
  logic drop_sweep;
  logic [SET_W-1:0] drop_set;
  logic drop_busy;

  // Flush scan
  logic [SCAN_W-1:0] scan;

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

  assign hash_src_valid = {update_valid, block_valid, fetch_valid};
  assign hash_src_job   = {update_job, block_job, fetch_job};
  assign hash_src_line  = {update_line, block_line, fetch_line};

  // Address of the item behind a GHASH result
  always_comb begin
    if (hash_addr_job[JOB_W-2]) begin
      hash_line_addr = entry_r[MSHR_W'(hash_addr_job)].line_addr;
    end else begin
      hash_line_addr = slot_r[SLOT_W'(hash_addr_job)].line_addr;
    end
  end

  // Address of a node that misses, kept with its entry
  // The level and index only reach bit 26 of the node offset, so the add is
  // split into 21 low bits and a precomputed choice of the bits above.
  localparam int unsigned LOW_W = META_LEVEL_SHIFT + TREE_LEVEL_W - LINE_OFS_W;
  localparam logic [ADDR_W-1:0] LEVEL_ONE = ADDR_W'(1) << META_LEVEL_SHIFT;

  logic [LINE_ADDR_W-1:0] node_base_r;
  logic [LINE_ADDR_W-LOW_W-1:0] node_base_next_r;
  logic [LOW_W:0] miss_low;
  line_addr_t miss_line_addr;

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

  // Node cache port: commit, flush scan, then lookups and update writes
  logic port_scan;
  logic [SLOT_W-1:0] port_scan_slot;
  logic port_scan_last;
  logic [SLOTS-1:0] port_slot_grant;
  logic port_slot_write;
  logic [MSHRS-1:0] port_entry_grant;
  logic top_update;

  ume_walk_port #(
      .SLOTS (SLOTS),
      .MSHRS (MSHRS),
      .LINES (LINES),
      .LEVELS(LEVELS)
  ) u_port (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_slot        (slot_r),
      .i_entry       (entry_r),
      .i_room_ok     (room_ok_r),
      .i_verify_ok   (verify_ok_r),
      .i_acquired    (acquired_r),
      .i_update_busy (update_busy),
      .i_top_update  (top_update),
      .i_commit_fill (commit_fill_want),
      .i_commit_entry(commit_entry),
      .i_wb_credit   (wb_credit),
      .i_scan        (scan),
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
      .o_slot_write  (port_slot_write),
      .o_entry_grant (port_entry_grant),
      .o_acquired    (acquired_nxt)
  );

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

  // Node cache answers for the write-back buffer and statistics
  always_comb begin
    wb_release = 1'b0;
    wb_push = 1'b0;
    stat_hit_nxt = 1'b0;
    stat_miss_nxt = 1'b0;
    if (cache_rsp_valid && (rsp_kind inside {KIND_COMMIT, KIND_FLUSH})) begin
      wb_release = 1'b1;
      wb_push = cache_rsp_victim;
    end else if (cache_rsp_valid) begin
      stat_hit_nxt  = cache_rsp_hit;
      stat_miss_nxt = !cache_rsp_hit;
    end
  end

  // Entry joined or allocated for a missing node
  logic lookup_retry;
  logic [MSHR_W-1:0] lookup_link;

  // Update writes to the on-chip levels and expected MACs they rewrite
  logic top_write;
  level_t top_level;
  logic [TOP_IDX_W-1:0] top_index;
  logic [NODE_IDX_W-1:0] top_read_index;
  logic [1:0] overwrite_valid;
  level_t [1:0] overwrite_level;
  ctr_idx_t [1:0] overwrite_index;
  mac_t [1:0] overwrite_mac;
  logic overwrite_hold;

  // Hold a miss on a node that a write-back or an update walk still carries
  logic update_held;
  logic miss_blocked;

  assign miss_blocked = wb_query_hit || update_held;

  // Walk slots
  ume_walk_slots #(
      .SLOTS (SLOTS),
      .MSHRS (MSHRS),
      .LINES (LINES),
      .LEVELS(LEVELS)
  ) u_slots (
      .i_clk              (gclk),
      .i_rst_n            (i_rst_n),
      .i_meta_base        (meta_base_r),
      .i_walk_req_valid   (i_walk_req_valid),
      .o_walk_req_ready   (o_walk_req_ready),
      .i_walk_req         (i_walk_req),
      .i_init_valid       (i_init_valid),
      .o_init_ready       (o_init_ready),
      .i_init_walk        (i_init_walk),
      .o_block_valid      (block_valid),
      .i_block_ready      (hash_src_ready[1]),
      .o_block_job        (block_job),
      .o_block_line       (block_line),
      .o_update_valid     (update_valid),
      .i_update_ready     (hash_src_ready[2]),
      .o_update_job       (update_job),
      .o_update_line      (update_line),
      .o_update_busy      (update_busy),
      .i_mac_valid        (mac_valid),
      .i_mac_job          (mac_job),
      .i_mac              (mac_value),
      .o_lookup_held      (update_held),
      .i_lookup_valid     (cache_rsp_valid && (rsp_kind == KIND_SLOT)),
      .i_lookup_slot      (SLOT_W'(rsp_id)),
      .i_lookup_hit       (cache_rsp_hit),
      .i_lookup_node      (cache_rsp_node),
      .i_lookup_level     (miss_level),
      .i_lookup_index     (miss_index),
      .i_lookup_line_addr (miss_line_addr),
      .i_lookup_for_update(req_for_update),
      .i_lookup_retry     (lookup_retry),
      .i_lookup_link      (lookup_link),
      .o_top_write        (top_write),
      .o_top_update       (top_update),
      .o_top_level        (top_level),
      .o_top_index        (top_index),
      .o_top_entry        (o_top_wr_entry),
      .o_top_mac          (o_top_wr_mac),
      .i_top_node         (i_top_rd_node),
      .i_cast_valid       (commit_cast_valid),
      .i_cast_pass        (commit_cast_pass),
      .i_cast_entry       (commit_cast_entry),
      .i_cast_level       (commit_cast_level),
      .i_cast_node        (buffer_line),
      .o_overwrite_valid  (overwrite_valid),
      .o_overwrite_level  (overwrite_level),
      .o_overwrite_index  (overwrite_index),
      .o_overwrite_mac    (overwrite_mac),
      .o_overwrite_hold   (overwrite_hold),
      .i_grant            (port_slot_grant),
      .i_grant_write      (port_slot_write),
      .i_scan             (port_scan),
      .i_scan_slot        (port_scan_slot),
      .i_scan_last        (port_scan_last),
      .o_scan             (scan),
      .i_flush_done       (cache_rsp_valid && (rsp_kind == KIND_FLUSH)),
      .i_wb_fatal         (wb_fatal),
      .i_wb_empty         (wb_empty),
      .o_walk_rsp_valid   (o_walk_rsp_valid),
      .i_walk_rsp_ready   (i_walk_rsp_ready),
      .o_walk_rsp         (o_walk_rsp),
      .i_commit_err_valid (commit_err_valid),
      .i_commit_err       (commit_err),
      .i_wb_err_valid     (wb_err_valid),
      .i_wb_err           (wb_err),
      .o_wb_err_ready     (wb_err_ready),
      .o_err_valid        (o_err_valid),
      .o_err              (o_err),
      .o_slot             (slot_r),
      .o_busy             (slots_busy)
  );

  // Node entries, their fetches and commits
  assign commit_done = cache_rsp_valid && (rsp_kind == KIND_COMMIT);

  ume_walk_entries #(
      .SLOTS  (SLOTS),
      .MSHRS  (MSHRS),
      .LEVELS (LEVELS),
      .RESERVE(UPDATE_RESERVE)
  ) u_entries (
      .i_clk              (gclk),
      .i_rst_n            (i_rst_n),
      .i_slot             (slot_r),
      .o_room_ok          (room_ok_r),
      .o_verify_ok        (verify_ok_r),
      .i_mac_valid        (mac_valid),
      .i_mac_job          (mac_job),
      .i_mac              (mac_value),
      .o_rd_valid         (rd_valid),
      .o_rd_entry         (rd_entry),
      .o_rd_line_addr     (rd_line_addr),
      .i_rd_accept        (rd_accept),
      .i_dn_rsp_valid     (i_dn_rsp_valid),
      .i_dn_rsp           (i_dn_rsp),
      .o_hash_valid       (fetch_valid),
      .i_hash_ready       (hash_src_ready[0]),
      .o_hash_job         (fetch_job),
      .o_hash_line        (fetch_line),
      .i_lookup_valid     (cache_rsp_valid && (rsp_kind inside {KIND_SLOT, KIND_ENTRY})),
      .i_lookup_from_entry(rsp_kind == KIND_ENTRY),
      .i_lookup_entry     (MSHR_W'(rsp_id)),
      .i_lookup_hit       (cache_rsp_hit),
      .i_lookup_node      (cache_rsp_node),
      .i_lookup_level     (miss_level),
      .i_lookup_index     (miss_index),
      .i_lookup_line_addr (miss_line_addr),
      .i_lookup_for_update(req_for_update),
      .i_lookup_blocked   (miss_blocked),
      .o_lookup_retry     (lookup_retry),
      .o_lookup_link      (lookup_link),
      .i_top_busy         (top_write),
      .i_top_node         (i_top_rd_node),
      .o_top_index        (top_read_index),
      .o_fill_want        (commit_fill_want),
      .i_fill_taken       (commit_fill_taken),
      .o_fill_entry       (commit_entry),
      .o_fill_line        (commit_line),
      .i_fill_done        (commit_done),
      .o_cast_valid       (commit_cast_valid),
      .o_cast_pass        (commit_cast_pass),
      .o_cast_entry       (commit_cast_entry),
      .o_cast_level       (commit_cast_level),
      .o_cast_node        (buffer_line),
      .o_err_valid        (commit_err_valid),
      .o_err              (commit_err),
      .i_overwrite_valid  (overwrite_valid),
      .i_overwrite_level  (overwrite_level),
      .i_overwrite_index  (overwrite_index),
      .i_overwrite_mac    (overwrite_mac),
      .i_overwrite_hold   (overwrite_hold),
      .i_grant            (port_entry_grant),
      .o_entry            (entry_r),
      .o_busy             (entries_busy)
  );

  // On-chip level port, shared by update writes and parent reads
  assign o_top_rd_level = top_write ? top_level : level_t'(LEVELS + 1);
  assign o_top_rd_index = top_write ? top_index : TOP_IDX_W'(top_read_index >> 3);
  assign o_top_wr_valid = top_write && i_rst_n;
  assign o_top_wr_level = top_level;
  assign o_top_wr_index = top_index;

  // Control registers
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      acquired_r  <= 1'b0;
      stat_hit_r  <= 1'b0;
      stat_miss_r <= 1'b0;
    end else begin
      acquired_r  <= acquired_nxt;
      stat_hit_r  <= stat_hit_nxt;
      stat_miss_r <= stat_miss_nxt;
    end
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
  assign busy = slots_busy || entries_busy || !wb_empty ||
      o_dn_req_valid || stat_hit_r || stat_miss_r || cache_busy || hash_busy || drop_busy;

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
      (block_valid && !hash_src_ready[1]) |=> (block_valid && $stable(
        block_job
    ) && $stable(
        block_line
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
    if (MSHRS < 2 * LEVELS) $error("MSHRS must hold a verify chain and the update reserve");
    if (SLOTS < 2) $error("SLOTS must leave one slot to update walks");
  end

  property p_no_dn_rsp_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_dn_rsp_valid |-> busy;
  endproperty
  a_no_dn_rsp_when_idle :
  assert property (p_no_dn_rsp_when_idle);

endmodule
