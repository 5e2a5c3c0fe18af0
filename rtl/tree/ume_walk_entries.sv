// Walker node entry table

module ume_walk_entries
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS   = WALK_SLOTS,
    parameter  int unsigned MSHRS   = 16,
    parameter  int unsigned LEVELS  = TREE_DRAM_LEVELS,
    parameter  int unsigned RESERVE = LEVELS,
    localparam int unsigned MSHR_W  = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Room in the entries for the slots and entries that may still allocate
    input  slot_t [SLOTS-1:0] i_slot,
    output logic  [ LEVELS:0] o_room_ok,
    output logic  [ LEVELS:0] o_verify_ok,

    // Finished MACs
    input logic [AES_LANES-1:0]            i_mac_valid,
    input logic [AES_LANES-1:0][JOB_W-1:0] i_mac_job,
    input mac_t [AES_LANES-1:0]            i_mac,

    // Node reads through the write-back buffer, and their beats
    output logic                    o_rd_valid,
    output logic       [MSHR_W-1:0] o_rd_entry,
    output line_addr_t              o_rd_line_addr,
    input  logic                    i_rd_accept,
    input  logic                    i_dn_rsp_valid,
    input  dn_rsp_t                 i_dn_rsp,

    // Fetched nodes for the hash engine
    output logic              o_hash_valid,
    input  logic              i_hash_ready,
    output logic  [JOB_W-1:0] o_hash_job,
    output line_t             o_hash_line,

    // Node cache lookup answered for a slot or an entry
    input  logic                        i_lookup_valid,
    input  logic                        i_lookup_from_entry,
    input  logic       [    MSHR_W-1:0] i_lookup_entry,
    input  logic                        i_lookup_hit,
    input  tree_node_t                  i_lookup_node,
    input  level_t                      i_lookup_level,
    input  logic       [NODE_IDX_W-1:0] i_lookup_index,
    input  line_addr_t                  i_lookup_line_addr,
    input  logic                        i_lookup_for_update,
    input  logic                        i_lookup_blocked,
    output logic                        o_lookup_retry,
    output logic       [    MSHR_W-1:0] o_lookup_link,

    // Parent reads from the on-chip levels
    input  logic                        i_top_busy,
    input  tree_node_t                  i_top_node,
    output logic       [NODE_IDX_W-1:0] o_top_index,

    // Node cache fill of a committed node
    output logic               o_fill_want,
    input  logic               i_fill_taken,
    output logic  [MSHR_W-1:0] o_fill_entry,
    output line_t              o_fill_line,
    input  logic               i_fill_done,

    // Broadcast of a resolved entry, and the error of a failed one
    output logic                    o_cast_valid,
    output logic                    o_cast_pass,
    output logic       [MSHR_W-1:0] o_cast_entry,
    output level_t                  o_cast_level,
    output tree_node_t              o_cast_node,
    output logic                    o_err_valid,
    output err_evt_t                o_err,

    // Expected MACs that an update rewrote
    input logic      [1:0] i_overwrite_valid,
    input level_t    [1:0] i_overwrite_level,
    input ctr_idx_t  [1:0] i_overwrite_index,
    input mac_t      [1:0] i_overwrite_mac,
    input logic            i_overwrite_hold,

    // Node cache grant, one-hot
    input logic [MSHRS-1:0] i_grant,

    output entry_t [MSHRS-1:0] o_entry,
    output logic               o_busy
);

  localparam level_t TOP_LEVEL = level_t'(LEVELS);

  entry_t [MSHRS-1:0] entry_r, entry_nxt;

  // Node fetch path
  logic fetch_rsp;
  logic [MSHR_W-1:0] fetch_rsp_entry;
  fetch_update_t fetch_rsp_update;
  logic fetch_hash;
  logic [MSHR_W-1:0] fetch_hash_entry;
  logic fetch_stage;
  logic [MSHR_W-1:0] fetch_stage_entry;
  logic fetch_busy;

  // Commit engine
  logic commit_buffer_re;
  logic commit_retire;
  logic commit_busy;

  // Node fetches, their retries, the entry buffer and its reads
  ume_walk_fetch #(
      .MSHRS(MSHRS)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_entry       (entry_r),
      .i_dn_rsp_valid(i_dn_rsp_valid),
      .i_dn_rsp      (i_dn_rsp),
      .o_rsp         (fetch_rsp),
      .o_rsp_entry   (fetch_rsp_entry),
      .o_rsp_update  (fetch_rsp_update),
      .i_commit_re   (commit_buffer_re),
      .i_commit_entry(o_cast_entry),
      .o_buffer      (o_cast_node),
      .o_hash        (fetch_hash),
      .o_hash_entry  (fetch_hash_entry),
      .o_hash_valid  (o_hash_valid),
      .i_hash_ready  (i_hash_ready),
      .o_hash_job    (o_hash_job),
      .o_hash_line   (o_hash_line),
      .o_stage       (fetch_stage),
      .o_stage_entry (fetch_stage_entry),
      .o_rd_valid    (o_rd_valid),
      .o_rd_entry    (o_rd_entry),
      .o_rd_line_addr(o_rd_line_addr),
      .i_rd_accept   (i_rd_accept),
      .o_busy        (fetch_busy)
  );

  // Commit engine: installs passed nodes top down and retires failed ones
  ume_walk_commit #(
      .MSHRS(MSHRS)
  ) u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_buffer    (o_cast_node),
      .i_fill_taken(i_fill_taken),
      .i_done      (i_fill_done),
      .o_buffer_re (commit_buffer_re),
      .o_cast_valid(o_cast_valid),
      .o_cast_pass (o_cast_pass),
      .o_cast_entry(o_cast_entry),
      .o_cast_level(o_cast_level),
      .o_retire    (commit_retire),
      .o_fill_want (o_fill_want),
      .o_entry     (o_fill_entry),
      .o_line      (o_fill_line),
      .o_err_valid (o_err_valid),
      .o_err       (o_err),
      .o_busy      (commit_busy)
  );

  // Reservation of entries for walks that may still allocate
  ume_walk_budget #(
      .SLOTS  (SLOTS),
      .MSHRS  (MSHRS),
      .LEVELS (LEVELS),
      .RESERVE(RESERVE)
  ) u_budget (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_slot     (i_slot),
      .i_entry    (entry_r),
      .o_room_ok  (o_room_ok),
      .o_verify_ok(o_verify_ok)
  );

  // Match a missing node against the entries, lowest first and one-hot
  logic [MSHRS-1:0] cam_match;
  logic [MSHRS-1:0] cam_pick;
  logic [MSHRS-1:0] free;
  logic [MSHRS-1:0] free_pick;
  logic [MSHRS-1:0] resolved;
  logic cam_hit;
  logic [MSHR_W-1:0] cam_idx;
  logic cam_resolved;
  logic any_free;
  logic [MSHR_W-1:0] free_idx;
  logic lookup_alloc;
  logic lookup_join;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      cam_match[e] = entry_r[e].valid && (entry_r[e].level == i_lookup_level) && (entry_r[e].index == i_lookup_index);
      free[e] = !entry_r[e].valid;
      resolved[e] = entry_r[e].result != RESULT_NONE;
    end
    cam_pick = cam_match & (~cam_match + 1'b1);
    free_pick = free & (~free + 1'b1);
    cam_hit = |cam_match;
    any_free = |free;
    cam_resolved = |(cam_pick & resolved);
    cam_idx = '0;
    free_idx = '0;
    for (int e = 0; e < MSHRS; e++) begin
      cam_idx |= cam_pick[e] ? MSHR_W'(e) : '0;
      free_idx |= free_pick[e] ? MSHR_W'(e) : '0;
    end
  end

  // Join an unresolved entry, allocate one or try again later
  assign lookup_join    = cam_hit && !cam_resolved;
  assign lookup_alloc   = !cam_hit && !i_lookup_blocked && any_free;
  assign o_lookup_retry = !lookup_join && !lookup_alloc;
  assign o_lookup_link  = lookup_alloc ? free_idx : cam_idx;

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

  // Read the level while no update write holds the on-chip port
  assign top_read_go = top_read_valid_r && !i_top_busy;
  assign o_top_index = top_read_index_r;

  // Load the next pick once the port has taken the last one
  always_ff @(posedge i_clk) begin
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

  // Expected MACs that an update rewrote, applied a cycle later
  // The match against every entry follows the slot table's pick of the update
  // and did not fit in the same cycle. Checks wait in the cycle of the update
  // and, for the matching entries, in the cycle of the overwrite.
  logic [1:0] overwrite_valid_r;
  level_t [1:0] overwrite_level_r;
  logic [1:0][NODE_IDX_W-1:0] overwrite_index_r;
  mac_t [1:0] overwrite_mac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overwrite_valid_r <= '0;
    end else begin
      overwrite_valid_r <= i_overwrite_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      overwrite_level_r[k] <= i_overwrite_level[k];
      overwrite_index_r[k] <= NODE_IDX_W'(i_overwrite_index[k]);
      overwrite_mac_r[k]   <= i_overwrite_mac[k];
    end
  end

  always_comb begin
    logic [MSHR_W-1:0] entry_id;
    logic overwrite_hit;

    entry_nxt = entry_r;
    entry_id = '0;
    overwrite_hit = 1'b0;

    // Collect finished MACs
    for (int l = 0; l < AES_LANES; l++) begin
      if (i_mac_valid[l] && i_mac_job[l][JOB_W-2]) begin
        entry_id = MSHR_W'(i_mac_job[l]);
        entry_nxt[entry_id].mac = i_mac[l];
        entry_nxt[entry_id].mac_valid = 1'b1;
        entry_nxt[entry_id].hash_busy = 1'b0;
      end
    end

    // Node fetch responses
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

    // Free the entry whose node the commit engine installed
    if (i_fill_done) begin
      entry_nxt[o_fill_entry].valid = 1'b0;
    end

    // Write the expected MAC read from the on-chip level
    for (int e = 0; e < MSHRS; e++) begin
      if (top_read_go && top_read_hit[e]) begin
        entry_nxt[e].expected = lanes_to_mac(i_top_node.entry[top_read_index_r[2:0]]);
        entry_nxt[e].parent   = PARENT_EXP;
      end
    end

    // Retire a failed entry
    if (commit_retire) begin
      entry_nxt[o_cast_entry].valid = 1'b0;
    end

    // Apply the broadcast to linked entries
    // A pass is broadcast from the commit engine's held entry, which is the
    // fill entry, so the expected MAC write leaves out the failed-entry pick.
    for (int e = 0; e < MSHRS; e++) begin
      if (o_cast_pass && entry_r[e].valid && (entry_r[e].parent == PARENT_LINK) &&
          (entry_r[e].link == o_fill_entry)) begin
        entry_nxt[e].parent   = PARENT_EXP;
        entry_nxt[e].expected = lanes_to_mac(o_cast_node.entry[entry_r[e].index[2:0]]);
      end else if (o_cast_valid && !o_cast_pass && entry_r[e].valid && (entry_r[e].parent == PARENT_LINK) &&
                   (entry_r[e].link == o_cast_entry)) begin
        entry_nxt[e].parent = PARENT_EXP;
        entry_nxt[e].result = RESULT_FAIL;
        entry_nxt[e].fail_level = o_cast_level;
        entry_nxt[e].raise = 1'b0;
        entry_nxt[e].fetch_req = 1'b0;
        entry_nxt[e].hash_req = 1'b0;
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
      for (int e = 0; e < MSHRS; e++) begin
        if (overwrite_valid_r[k] && entry_r[e].valid && (entry_r[e].parent == PARENT_EXP) &&
            (entry_r[e].level == overwrite_level_r[k]) && (entry_r[e].index == overwrite_index_r[k])) begin
          entry_nxt[e].expected = overwrite_mac_r[k];
        end
      end
    end

    // Check nodes against their expected MACs
    for (int e = 0; e < MSHRS; e++) begin
      overwrite_hit = 1'b0;
      for (int k = 0; k < 2; k++) begin
        overwrite_hit |= overwrite_valid_r[k] && (entry_r[e].level == overwrite_level_r[k]) &&
            (entry_r[e].index == overwrite_index_r[k]);
      end
      if (entry_r[e].valid && (entry_r[e].result == RESULT_NONE) && (entry_r[e].parent == PARENT_EXP) &&
          entry_r[e].mac_valid && !overwrite_hit && !i_overwrite_hold) begin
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

    // Node cache grant
    for (int e = 0; e < MSHRS; e++) begin
      if (i_grant[e]) begin
        entry_nxt[e].parent = PARENT_WAIT;
        entry_nxt[e].token  = 1'b1;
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

    // Answers to lookups come last, so the match decides only the final
    // select. The requester waits on the port and an allocated entry was
    // free, so no write above touches these fields of the same entry.

    // Take the parent's MAC on a hit
    entry_id = i_lookup_entry;
    if (i_lookup_valid && i_lookup_hit && i_lookup_from_entry) begin
      entry_nxt[entry_id].expected =
          lanes_to_mac(i_lookup_node.entry[entry_r[entry_id].index[2:0]]);
      entry_nxt[entry_id].parent = PARENT_EXP;
      entry_nxt[entry_id].token = 1'b0;
    end

    // Link the requester to the entry it joined or allocated
    if (i_lookup_valid && !i_lookup_hit && i_lookup_from_entry) begin
      // A verify walk keeps its reservation while it retries, so it never has
      // to win entries back in the middle of its chain
      entry_nxt[entry_id].token  = o_lookup_retry && !i_lookup_for_update;
      entry_nxt[entry_id].parent = o_lookup_retry ? PARENT_NEED : PARENT_LINK;
      entry_nxt[entry_id].link   = o_lookup_link;
    end
    for (int e = 0; e < MSHRS; e++) begin
      if (i_lookup_valid && !i_lookup_hit && i_lookup_for_update && lookup_join && cam_pick[e]) begin
        entry_nxt[e].for_update = 1'b1;
      end
    end

    // Allocate an entry on a miss
    // The MAC and the expected MAC are left as they are, because each is
    // read only after its own write, and the allocate select then drives
    // 128 fewer flops of every entry.
    for (int e = 0; e < MSHRS; e++) begin
      if (i_lookup_valid && !i_lookup_hit && lookup_alloc && free_pick[e]) begin
        entry_nxt[e].valid = 1'b1;
        entry_nxt[e].level = i_lookup_level;
        entry_nxt[e].index = i_lookup_index;
        entry_nxt[e].fetch_req = 1'b1;
        entry_nxt[e].fetch_busy = 1'b0;
        entry_nxt[e].beat_err = 1'b0;
        entry_nxt[e].retries = '0;
        entry_nxt[e].hash_req = 1'b0;
        entry_nxt[e].hash_busy = 1'b0;
        entry_nxt[e].mac_valid = 1'b0;
        entry_nxt[e].parent = (i_lookup_level == TOP_LEVEL) ? PARENT_TOP : PARENT_NEED;
        entry_nxt[e].link = '0;
        entry_nxt[e].token = i_lookup_level != TOP_LEVEL;
        entry_nxt[e].result = RESULT_NONE;
        entry_nxt[e].fail_level = '0;
        entry_nxt[e].raise = 1'b0;
        entry_nxt[e].cause = CAUSE_NONE;
        entry_nxt[e].for_update = i_lookup_for_update;
        entry_nxt[e].line_addr = i_lookup_line_addr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < MSHRS; e++) begin
        entry_r[e].valid <= 1'b0;
      end
    end else begin
      entry_r <= entry_nxt;
    end
  end

  assign o_entry = entry_r;

  always_comb begin
    o_busy = fetch_busy || commit_busy;
    for (int e = 0; e < MSHRS; e++) begin
      o_busy |= entry_r[e].valid;
    end
  end

  // An update never meets a node entry that holds its expected MAC. A miss on
  // a node is held while an update carries the node's MAC, and an update that
  // finds the node in flight joins its entry, so the entry overwrite above is
  // kept only as a guard.
  logic entry_overwrite;

  always_comb begin
    entry_overwrite = 1'b0;
    for (int k = 0; k < 2; k++) begin
      for (int e = 0; e < MSHRS; e++) begin
        entry_overwrite |= overwrite_valid_r[k] && entry_r[e].valid && (entry_r[e].parent == PARENT_EXP) &&
            (entry_r[e].level == overwrite_level_r[k]) && (entry_r[e].index == overwrite_index_r[k]);
      end
    end
  end

  a_entry_overwrite_unreached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !entry_overwrite);

  // One on-chip parent read in flight
  a_top_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      top_read_entry_r
  ) && (top_read_valid_r == (|top_read_entry_r)));

endmodule
