// Walk slot table

module ume_walk_slots
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS     = WALK_SLOTS,
    parameter  int unsigned MSHRS     = 16,
    parameter  int unsigned LINES     = NODE_SETS * NODE_WAYS,
    parameter  int unsigned LEVELS    = TREE_DRAM_LEVELS,
    localparam int unsigned SLOT_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned MSHR_W    = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned SCAN_W    = $clog2(LINES + 1),
    localparam int unsigned TAG_ID_W  = JOB_W - 2,
    localparam int unsigned TOP_IDX_W = $clog2(L6_NODES)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [PAGE_ADDR_W-1:0] i_meta_base,

    // Walk requests and update walks of initialization
    input  logic       i_walk_req_valid,
    output logic       o_walk_req_ready,
    input  walk_req_t  i_walk_req,
    input  logic       i_init_valid,
    output logic       o_init_ready,
    input  init_walk_t i_init_walk,

    // Counter lines and updated nodes for the hash engine
    output logic              o_block_valid,
    input  logic              i_block_ready,
    output logic  [JOB_W-1:0] o_block_job,
    output line_t             o_block_line,
    output logic              o_update_valid,
    input  logic              i_update_ready,
    output logic  [JOB_W-1:0] o_update_job,
    output line_t             o_update_line,
    output logic              o_update_busy,

    // Finished MACs
    input logic [AES_LANES-1:0]            i_mac_valid,
    input logic [AES_LANES-1:0][JOB_W-1:0] i_mac_job,
    input mac_t [AES_LANES-1:0]            i_mac,

    // Node cache lookup answered for a slot, and the entry taken on a miss
    output logic                        o_lookup_held,
    input  logic                        i_lookup_valid,
    input  logic       [    SLOT_W-1:0] i_lookup_slot,
    input  logic                        i_lookup_hit,
    input  tree_node_t                  i_lookup_node,
    input  level_t                      i_lookup_level,
    input  logic       [NODE_IDX_W-1:0] i_lookup_index,
    input  line_addr_t                  i_lookup_line_addr,
    input  logic                        i_lookup_for_update,
    input  logic                        i_lookup_retry,
    input  logic       [    MSHR_W-1:0] i_lookup_link,

    // Update writes to the on-chip levels
    output logic                       o_top_write,
    output logic                       o_top_update,
    output level_t                     o_top_level,
    output logic       [TOP_IDX_W-1:0] o_top_index,
    output logic       [          2:0] o_top_entry,
    output mac_t                       o_top_mac,
    input  tree_node_t                 i_top_node,

    // Broadcast of a resolved entry
    input logic                    i_cast_valid,
    input logic                    i_cast_pass,
    input logic       [MSHR_W-1:0] i_cast_entry,
    input level_t                  i_cast_level,
    input tree_node_t              i_cast_node,

    // Expected MACs that an update rewrote
    output logic      [1:0] o_overwrite_valid,
    output level_t    [1:0] o_overwrite_level,
    output ctr_idx_t  [1:0] o_overwrite_index,
    output mac_t      [1:0] o_overwrite_mac,
    output logic            o_overwrite_hold,

    // Node cache grants and the flush scan
    input  logic [ SLOTS-1:0] i_grant,
    input  logic              i_grant_write,
    input  logic              i_scan,
    input  logic [SLOT_W-1:0] i_scan_slot,
    input  logic              i_scan_last,
    output logic [SCAN_W-1:0] o_scan,
    input  logic              i_flush_done,
    input  logic              i_wb_fatal,
    input  logic              i_wb_empty,

    // Walk responses and error events
    output logic      o_walk_rsp_valid,
    input  logic      i_walk_rsp_ready,
    output walk_rsp_t o_walk_rsp,
    input  logic      i_commit_err_valid,
    input  err_evt_t  i_commit_err,
    input  logic      i_wb_err_valid,
    input  err_evt_t  i_wb_err,
    output logic      o_wb_err_ready,
    output logic      o_err_valid,
    output err_evt_t  o_err,

    output slot_t [SLOTS-1:0] o_slot,
    output logic              o_busy
);

  localparam level_t TOP_LEVEL = level_t'(LEVELS);
  localparam level_t LEVEL_LAST = TOP_LEVEL + 3'd1;
  localparam level_t LEVEL_ROOT = 3'd0;

  slot_t [SLOTS-1:0] slot_r, slot_nxt;

  // Lines waiting for the hash engine
  logic block_valid_r, block_valid_nxt;
  logic [JOB_W-1:0] block_job_r;
  line_t block_line_r;
  logic update_valid_r, update_valid_nxt;
  logic update_reserved_r, update_reserved_nxt;
  logic [JOB_W-1:0] update_job_r, update_job_nxt;
  line_t update_line_r, update_line_nxt;

  // Flush bookkeeping
  logic flush_active;
  logic updates_active;
  logic [SCAN_W-1:0] scan_r, scan_nxt;
  logic [1:0] flush_out_r, flush_out_nxt;
  logic flush_fail_r, flush_fail_nxt;

  // Responses and errors reported
  logic rsp_clear;
  logic [SLOT_W-1:0] rsp_slot;
  logic err_clear;
  logic [SLOT_W-1:0] err_slot;
  logic report_busy;

  function automatic logic [JOB_W-1:0] slot_job(input logic [SLOT_W-1:0] slot);
    return {2'b00, TAG_ID_W'(slot)};
  endfunction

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

  // Hold a miss on a node that an update walk still carries
  always_comb begin
    o_lookup_held = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if ((slot_r[s].op == WALK_UPDATE) &&
          (slot_r[s].state inside {SLOT_UP_HASH, SLOT_UP_WRITE, SLOT_UP_WRITE_WAIT, SLOT_UP_FETCH}) &&
          (slot_r[s].level == i_lookup_level) && (slot_r[s].index == ctr_idx_t'(i_lookup_index))) begin
        o_lookup_held = 1'b1;
      end
    end
  end

  // Walk request slot
  logic free_general;
  logic free_any;
  logic [SLOT_W-1:0] general_idx;
  logic [SLOT_W-1:0] any_idx;
  logic accept;
  logic [SLOT_W-1:0] accept_slot;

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

  assign accept = i_walk_req_valid && o_walk_req_ready;
  assign accept_slot = (i_walk_req.op == WALK_UPDATE) ? any_idx : general_idx;

  // Pick the lowest slot with an update write to the on-chip levels, one-hot
  // so the slot's fields pass one AND-OR level
  logic [SLOTS-1:0] top_wait;
  logic [SLOTS-1:0] top_grant;
  logic [SLOTS-1:0] top_below_root;
  logic top_pick;
  logic top_root;
  level_t top_slot_level;
  ctr_idx_t top_slot_index;
  mac_t top_slot_mac;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      top_wait[s] = (slot_r[s].state == SLOT_UP_WRITE) && (slot_r[s].level >= TOP_LEVEL) &&
          ((slot_r[s].level == LEVEL_LAST) || (!update_valid_r && !update_reserved_r));
      top_below_root[s] = (slot_r[s].state == SLOT_UP_WRITE) && (slot_r[s].level >= TOP_LEVEL) &&
          (slot_r[s].level != LEVEL_LAST);
    end
    top_grant = top_wait & (~top_wait + 1'b1);
    top_pick = |top_wait;
    top_slot_level = '0;
    top_slot_index = '0;
    top_slot_mac = '0;
    for (int s = 0; s < SLOTS; s++) begin
      top_slot_level |= top_grant[s] ? slot_r[s].level : '0;
      top_slot_index |= top_grant[s] ? slot_r[s].index : '0;
      top_slot_mac |= top_grant[s] ? slot_r[s].mac : '0;
    end
    top_root = top_slot_level == LEVEL_LAST;
  end

  // Hold off the update port while any write below the root waits for the
  // on-chip port. This also holds it for a cycle in which the root write wins
  // the on-chip port, which keeps the lowest-slot pick off the arbiter path.
  assign o_top_write  = top_pick;
  assign o_top_update = |top_below_root;

  always_comb begin
    o_top_level = '0;
    o_top_index = '0;
    o_top_entry = '0;
    o_top_mac   = '0;
    if (top_pick) begin
      o_top_level = top_root ? LEVEL_ROOT : top_slot_level + 1'b1;
      o_top_index = TOP_IDX_W'(top_slot_index >> 3);
      o_top_entry = top_slot_index[2:0];
      o_top_mac   = top_slot_mac;
    end
  end

  // Hold node checks in any cycle that may rewrite an expected MAC. The
  // test for the on-chip write leaves out the lowest-slot pick, so it also
  // holds them while a root write goes first.
  assign o_overwrite_hold = o_overwrite_valid[0] ||
      ((|top_below_root) && !update_valid_r && !update_reserved_r);

  // Keep the on-chip node address ready, because an update walk that climbs
  // to level 6 has no time left for the metadata base add.
  line_addr_t level6_line_r;

  always_ff @(posedge i_clk) begin
    level6_line_r <= line_addr_t'(node_addr(i_meta_base, LEVEL_LAST, '0) >> LINE_OFS_W);
  end

  always_comb begin
    logic [1:0] kill_valid;
    level_t [1:0] kill_level;
    ctr_idx_t [1:0] kill_index;
    logic [1:0][SLOTS-1:0] kill_self;
    logic [SLOT_W-1:0] top_id;
    logic [SLOT_W-1:0] slot_id;
    logic overwrite_hit;
    tree_node_t modified;

    slot_nxt = slot_r;
    block_valid_nxt = block_valid_r;
    update_valid_nxt = update_valid_r;
    update_reserved_nxt = update_reserved_r;
    update_job_nxt = update_job_r;
    update_line_nxt = update_line_r;
    scan_nxt = scan_r;
    flush_out_nxt = flush_out_r;
    flush_fail_nxt = flush_fail_r;
    kill_valid = '0;
    kill_level = '0;
    kill_index = '0;
    kill_self = '0;
    top_id = '0;
    o_overwrite_valid = '0;
    o_overwrite_level = '0;
    o_overwrite_index = '0;
    o_overwrite_mac = '0;
    slot_id = '0;
    overwrite_hit = 1'b0;
    modified = '0;

    // Take lines the hash engine accepted
    if (i_block_ready) block_valid_nxt = 1'b0;
    if (i_update_ready) begin
      update_valid_nxt = 1'b0;
      update_reserved_nxt = 1'b0;
    end

    // Collect finished MACs
    for (int l = 0; l < AES_LANES; l++) begin
      if (i_mac_valid[l] && !i_mac_job[l][JOB_W-2]) begin
        slot_id = SLOT_W'(i_mac_job[l]);
        slot_nxt[slot_id].mac = i_mac[l];
        slot_nxt[slot_id].mac_valid = 1'b1;
        slot_nxt[slot_id].hash_busy = 1'b0;
        if (slot_r[slot_id].state == SLOT_UP_HASH) begin
          slot_nxt[slot_id].state = SLOT_UP_WRITE;
        end
      end
    end

    // Count flush write-backs
    if (i_wb_fatal && flush_active) begin
      flush_fail_nxt = 1'b1;
    end
    if (i_flush_done) begin
      flush_out_nxt = flush_out_nxt - 1'b1;
    end

    // Node cache lookups
    slot_id = i_lookup_slot;
    if (i_lookup_valid && i_lookup_hit && (slot_r[slot_id].op == WALK_VERIFY)) begin
      slot_nxt[slot_id].expected = lanes_to_mac(i_lookup_node.entry[slot_r[slot_id].index[2:0]]);
      slot_nxt[slot_id].expected_valid = 1'b1;
      slot_nxt[slot_id].state = SLOT_CHECK;
      slot_nxt[slot_id].token = 1'b0;
    end else if (i_lookup_valid && i_lookup_hit) begin
      // The entry is written, so carry the parent upwards
      update_valid_nxt = 1'b1;
      update_job_nxt = slot_job(slot_id);
      update_line_nxt = i_lookup_node;
      slot_nxt[slot_id].token = 1'b0;
      slot_nxt[slot_id].level = i_lookup_level;
      slot_nxt[slot_id].line_addr = i_lookup_line_addr;
      slot_nxt[slot_id].index = ctr_idx_t'(i_lookup_index);
      slot_nxt[slot_id].state = SLOT_UP_HASH;
      slot_nxt[slot_id].hash_busy = 1'b1;
      slot_nxt[slot_id].mac_valid = 1'b0;
      if (!slot_r[slot_id].rsp_done) begin
        slot_nxt[slot_id].rsp_pending = 1'b1;
        slot_nxt[slot_id].rsp_done = 1'b1;
      end
      kill_valid[0] = 1'b1;
      kill_level[0] = i_lookup_level;
      kill_index[0] = ctr_idx_t'(i_lookup_index);
      kill_self[0] = SLOTS'(1) << slot_id;
      o_overwrite_valid[0] = 1'b1;
      o_overwrite_level[0] = slot_r[slot_id].level;
      o_overwrite_index[0] = slot_r[slot_id].index;
      o_overwrite_mac[0] = slot_r[slot_id].mac;
    end else if (i_lookup_valid) begin
      // A verify walk keeps its reservation while it retries, so it never has
      // to win entries back in the middle of its chain
      slot_nxt[slot_id].token  = i_lookup_retry && !i_lookup_for_update;
      slot_nxt[slot_id].link   = i_lookup_link;
      slot_nxt[slot_id].linked = !i_lookup_retry;
      if (slot_r[slot_id].op == WALK_VERIFY) begin
        slot_nxt[slot_id].state = i_lookup_retry ? SLOT_LOOKUP : SLOT_CHECK;
      end else begin
        update_reserved_nxt = 1'b0;
        slot_nxt[slot_id].state = i_lookup_retry ? SLOT_UP_WRITE : SLOT_UP_FETCH;
      end
    end

    // Update writes to the on-chip levels
    for (int s = 0; s < SLOTS; s++) begin
      top_id |= top_grant[s] ? SLOT_W'(s) : '0;
      if (top_grant[s] && (slot_r[s].level == LEVEL_LAST)) begin
        slot_nxt[s].state = SLOT_DONE;
      end else if (top_grant[s]) begin
        slot_nxt[s].level = slot_r[s].level + 1'b1;
        slot_nxt[s].line_addr = level6_line_r | line_addr_t'(TOP_IDX_W'(slot_r[s].index >> 3));
        slot_nxt[s].index = slot_r[s].index >> 3;
        slot_nxt[s].state = SLOT_UP_HASH;
        slot_nxt[s].hash_busy = 1'b1;
        slot_nxt[s].mac_valid = 1'b0;
      end
    end
    if (top_pick && !top_root) begin
      modified = i_top_node;
      modified.entry[top_slot_index[2:0]] = mac_to_lanes(top_slot_mac);
      update_valid_nxt = 1'b1;
      update_job_nxt = slot_job(top_id);
      update_line_nxt = modified;
      kill_valid[1] = 1'b1;
      kill_level[1] = top_slot_level + 1'b1;
      kill_index[1] = top_slot_index >> 3;
      kill_self[1] = top_grant;
      o_overwrite_valid[1] = 1'b1;
      o_overwrite_level[1] = top_slot_level;
      o_overwrite_index[1] = top_slot_index;
      o_overwrite_mac[1] = top_slot_mac;
    end

    // Stop update walks whose node a later update has rewritten
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (kill_valid[k] && !kill_self[k][s] && (slot_r[s].op == WALK_UPDATE) &&
            (slot_r[s].state inside {SLOT_UP_HASH, SLOT_UP_WRITE, SLOT_UP_FETCH}) &&
            (slot_r[s].level == kill_level[k]) && (slot_r[s].index == kill_index[k])) begin
          slot_nxt[s].state  = SLOT_UP_DRAIN;
          slot_nxt[s].linked = 1'b0;
        end
      end
    end

    // Apply the broadcast to linked slots
    for (int s = 0; s < SLOTS; s++) begin
      if (i_cast_valid && slot_r[s].linked && (slot_r[s].link == i_cast_entry) &&
          (slot_r[s].state inside {SLOT_CHECK, SLOT_UP_FETCH})) begin
        slot_nxt[s].linked = 1'b0;
        if (i_cast_pass && (slot_r[s].state == SLOT_CHECK)) begin
          slot_nxt[s].expected = lanes_to_mac(i_cast_node.entry[slot_r[s].index[2:0]]);
          slot_nxt[s].expected_valid = 1'b1;
        end else if (i_cast_pass) begin
          slot_nxt[s].state = SLOT_UP_WRITE;
        end else begin
          slot_nxt[s].fail = 1'b1;
          slot_nxt[s].fail_level = i_cast_level;
          slot_nxt[s].state = SLOT_DONE;
          if (!slot_r[s].rsp_done) begin
            slot_nxt[s].rsp_pending = 1'b1;
            slot_nxt[s].rsp_done = 1'b1;
          end
        end
      end
    end

    // Overwrite expected MACs of counter lines whose entry an update rewrote
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (o_overwrite_valid[k] && (o_overwrite_level[k] == 3'd0) && (slot_r[s].state == SLOT_CHECK) &&
            slot_r[s].expected_valid && (slot_r[s].index == o_overwrite_index[k])) begin
          slot_nxt[s].expected = o_overwrite_mac[k];
        end
      end
    end

    // Check counter lines and retire slots
    for (int s = 0; s < SLOTS; s++) begin
      overwrite_hit = 1'b0;
      for (int k = 0; k < 2; k++) begin
        overwrite_hit |= o_overwrite_valid[k] && (o_overwrite_level[k] == 3'd0) &&
            (slot_r[s].index == o_overwrite_index[k]);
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
          if ((flush_out_r == '0) && i_wb_empty) begin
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
    if (i_scan) begin
      scan_nxt = scan_r + 1'b1;
      flush_out_nxt = flush_out_nxt + 1'b1;
      if (i_scan_last) begin
        slot_nxt[i_scan_slot].state = SLOT_FL_DRAIN;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (i_grant[s]) begin
        slot_nxt[s].state = (slot_r[s].state == SLOT_UP_WRITE) ? SLOT_UP_WRITE_WAIT : SLOT_LOOKUP_WAIT;
        slot_nxt[s].token = 1'b1;
      end
    end
    if (i_grant_write) begin
      update_reserved_nxt = 1'b1;
    end

    // Walk responses and error events
    if (rsp_clear) begin
      slot_nxt[rsp_slot].rsp_pending = 1'b0;
    end
    if (err_clear) begin
      slot_nxt[err_slot].err_pending = 1'b0;
    end

    // Accept a walk
    slot_id = accept_slot;
    if (accept) begin
      slot_nxt[slot_id] = '0;
      slot_nxt[slot_id].op = i_walk_req.op;
      slot_nxt[slot_id].tag = i_walk_req.tag;
      slot_nxt[slot_id].index = i_walk_req.index;
      slot_nxt[slot_id].line_addr =
          line_addr_t'(ctr_line_addr(i_meta_base, i_walk_req.index) >> LINE_OFS_W);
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_r[s].state <= SLOT_IDLE;
        slot_r[s].linked <= 1'b0;
        slot_r[s].token <= 1'b0;
        slot_r[s].rsp_pending <= 1'b0;
        slot_r[s].err_pending <= 1'b0;
        slot_r[s].hash_busy <= 1'b0;
      end
      block_valid_r <= 1'b0;
      update_valid_r <= 1'b0;
      update_reserved_r <= 1'b0;
      scan_r <= '0;
      flush_out_r <= '0;
      flush_fail_r <= 1'b0;
    end else begin
      slot_r <= slot_nxt;
      block_valid_r <= block_valid_nxt;
      update_valid_r <= update_valid_nxt;
      update_reserved_r <= update_reserved_nxt;
      scan_r <= scan_nxt;
      flush_out_r <= flush_out_nxt;
      flush_fail_r <= flush_fail_nxt;
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    if (accept && (i_walk_req.op != WALK_FLUSH)) begin
      block_job_r  <= slot_job(accept_slot);
      block_line_r <= line_t'(i_walk_req.block);
    end
    update_job_r  <= update_job_nxt;
    update_line_r <= update_line_nxt;
  end

  assign o_block_valid = block_valid_r;
  assign o_block_job = block_job_r;
  assign o_block_line = block_line_r;
  assign o_update_valid = update_valid_r;
  assign o_update_job = update_job_r;
  assign o_update_line = update_line_r;
  assign o_update_busy = update_valid_r || update_reserved_r;
  assign o_scan = scan_r;
  assign o_slot = slot_r;

  // Walk responses and error events
  ume_walk_report #(
      .SLOTS(SLOTS)
  ) u_report (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot_r),
      .o_walk_rsp_valid  (o_walk_rsp_valid),
      .i_walk_rsp_ready  (i_walk_rsp_ready),
      .o_walk_rsp        (o_walk_rsp),
      .o_rsp_clear       (rsp_clear),
      .o_rsp_slot        (rsp_slot),
      .i_commit_err_valid(i_commit_err_valid),
      .i_commit_err      (i_commit_err),
      .i_wb_err_valid    (i_wb_err_valid),
      .i_wb_err          (i_wb_err),
      .o_wb_err_ready    (o_wb_err_ready),
      .o_err_clear       (err_clear),
      .o_err_slot        (err_slot),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err),
      .o_busy            (report_busy)
  );

  always_comb begin
    o_busy = block_valid_r || update_valid_r || update_reserved_r || report_busy;
    for (int s = 0; s < SLOTS; s++) begin
      o_busy |= slot_r[s].state != SLOT_IDLE;
    end
  end

  // Events for a slot only in the states that expect them
  a_lookup_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid |-> slot_r[i_lookup_slot].state inside {SLOT_LOOKUP_WAIT, SLOT_UP_WRITE_WAIT});

endmodule
