// Walker node cache port

module ume_walk_port
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS    = WALK_SLOTS,
    parameter  int unsigned MSHRS    = 16,
    parameter  int unsigned LINES    = NODE_SETS * NODE_WAYS,
    parameter  int unsigned LEVELS   = TREE_DRAM_LEVELS,
    localparam int unsigned SLOT_W   = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned MSHR_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned SCAN_W   = $clog2(LINES + 1),
    localparam int unsigned TAG_ID_W = JOB_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requesters and their room
    input slot_t  [ SLOTS-1:0] i_slot,
    input entry_t [ MSHRS-1:0] i_entry,
    input logic   [  LEVELS:0] i_room_ok,
    input logic   [  LEVELS:0] i_verify_ok,
    input logic                i_acquired,
    input logic                i_update_busy,
    input logic                i_top_update,
    input logic                i_commit_fill,
    input logic   [MSHR_W-1:0] i_commit_entry,
    input logic                i_wb_credit,
    input logic   [SCAN_W-1:0] i_scan,

    // Node cache command
    output logic                      o_cmd_valid,
    input  logic                      i_cmd_ready,
    output node_op_e                  o_cmd_op,
    output logic     [     JOB_W-1:0] o_cmd_tag,
    output level_t                    o_cmd_level,
    output logic     [NODE_IDX_W-1:0] o_cmd_index,
    output logic     [           2:0] o_cmd_entry,
    output mac_t                      o_cmd_mac,

    // Grants taken this cycle
    output logic              o_fill_taken,
    output logic              o_claim,
    output logic              o_scan,
    output logic [SLOT_W-1:0] o_scan_slot,
    output logic              o_scan_last,
    output logic [ SLOTS-1:0] o_slot_grant,
    output logic              o_slot_write,
    output logic [ MSHRS-1:0] o_entry_grant,
    output logic              o_acquired
);

  localparam level_t TOP_LEVEL = level_t'(LEVELS);
  localparam int unsigned REQS = SLOTS + MSHRS;
  localparam int unsigned REQ_W = $clog2(REQS + 1);

  logic [ REQS-1:0] port_req;
  logic [SLOTS-1:0] port_want;
  logic [ REQS-1:0] port_update;
  logic waiter_valid_r, waiter_valid_nxt;
  logic [REQ_W-1:0] waiter_r, waiter_nxt;
  logic [REQ_W-1:0] pick_next;
  logic [REQ_W-1:0] port_next_r, port_next_nxt;
  logic [REQ_W-1:0] update_next_r, update_next_nxt;
  logic [REQS-1:0] rr_grant;
  logic [REQS-1:0] write_grant;
  logic [REQS-1:0] pick_grant;
  level_t [REQS-1:0] req_level;
  logic [REQS-1:0][NODE_IDX_W-1:0] req_index;
  logic [REQS-1:0][JOB_W-1:0] req_tag;
  logic [REQS-1:0] req_token;
  level_t [REQS-1:0] req_own_level;

  // Room flags over every level value. Levels above the DRAM levels never ask
  // for the node cache, so their rows are zero and no index leaves the vector.
  localparam int unsigned LEVEL_ROWS = 2 ** $bits(level_t);

  logic [LEVEL_ROWS-1:0] room_ok_rows;
  logic [LEVEL_ROWS-1:0] verify_ok_rows;

  assign room_ok_rows   = LEVEL_ROWS'(i_room_ok);
  assign verify_ok_rows = LEVEL_ROWS'(i_verify_ok);

  // Levels a requester may still need
  function automatic level_t need(input level_t level);
    return TOP_LEVEL - level;
  endfunction

  // Lowest request at or above the pointer, else the lowest one
  function automatic logic [REQS-1:0] round_robin(input logic [REQS-1:0] req,
                                                  input logic [REQ_W-1:0] next);
    logic [REQS-1:0] upper;
    logic [REQS-1:0] grant;
    logic [REQS-1:0] below;
    for (int r = 0; r < REQS; r++) begin
      upper[r] = req[r] && (REQ_W'(r) >= next);
    end
    for (int r = 0; r < REQS; r++) begin
      below = (REQS'(1) << r) - 1'b1;
      grant[r] = (upper != '0) ? (upper[r] && ((upper & below) == '0)) :
          (req[r] && ((req & below) == '0));
    end
    return grant;
  endfunction

  // Form every requester's command before the pick, so the pick only
  // selects it
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      req_level[s] = i_slot[s].level + 1'b1;
      req_index[s] = NODE_IDX_W'(i_slot[s].index >> 3);
      req_tag[s] = {KIND_SLOT, TAG_ID_W'(s)};
      req_token[s] = i_slot[s].token;
      req_own_level[s] = i_slot[s].level;
    end
    for (int e = 0; e < MSHRS; e++) begin
      req_level[SLOTS+e] = i_entry[e].level + 1'b1;
      req_index[SLOTS+e] = NODE_IDX_W'(i_entry[e].index >> 3);
      req_tag[SLOTS+e] = {KIND_ENTRY, TAG_ID_W'(e)};
      req_token[SLOTS+e] = i_entry[e].token;
      req_own_level[SLOTS+e] = i_entry[e].level;
    end
  end

  always_comb begin
    logic granted;
    logic picked;
    logic writing;
    logic [SLOTS-1:0] slot_pick;

    o_cmd_valid = 1'b0;
    o_cmd_op = NODE_LOOKUP;
    o_cmd_tag = '0;
    o_cmd_level = '0;
    o_cmd_index = '0;
    o_cmd_entry = '0;
    o_cmd_mac = '0;
    o_fill_taken = 1'b0;
    o_claim = 1'b0;
    o_scan = 1'b0;
    o_scan_slot = '0;
    o_scan_last = 1'b0;
    o_slot_grant = '0;
    o_slot_write = 1'b0;
    o_entry_grant = '0;
    o_acquired = 1'b0;
    port_req = '0;
    port_want = '0;
    port_update = '0;
    waiter_valid_nxt = 1'b0;
    waiter_nxt = '0;
    port_next_nxt = port_next_r;
    update_next_nxt = update_next_r;
    granted = 1'b0;
    picked = 1'b0;
    writing = 1'b0;

    // Commit first
    if (i_commit_fill && i_wb_credit) begin
      o_cmd_valid = 1'b1;
      o_cmd_op = NODE_FILL;
      o_cmd_tag = {KIND_COMMIT, TAG_ID_W'(i_commit_entry)};
      o_cmd_level = i_entry[i_commit_entry].level;
      o_cmd_index = i_entry[i_commit_entry].index;
      if (i_cmd_ready) begin
        o_fill_taken = 1'b1;
        o_claim = 1'b1;
      end
      granted = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!granted && (i_slot[s].state == SLOT_FL_SCAN) && i_wb_credit) begin
        granted = 1'b1;
        o_cmd_valid = 1'b1;
        o_cmd_op = NODE_FLUSH;
        o_cmd_tag = {KIND_FLUSH, TAG_ID_W'(s)};
        o_cmd_index = NODE_IDX_W'(i_scan);
        if (i_cmd_ready) begin
          o_scan = 1'b1;
          o_scan_slot = SLOT_W'(s);
          o_claim = 1'b1;
          o_scan_last = i_scan == SCAN_W'(LINES - 1);
        end
      end
    end

    // Lookups and update writes share the rest of the port round robin.
    // Verify walks never hold the last UPDATE_RESERVE node entries, and a
    // new verify walk short of entries holds off the later ones.
    for (int s = 0; s < SLOTS; s++) begin
      port_want[s] = (i_slot[s].state == SLOT_LOOKUP) && !i_slot[s].token;
      port_update[s] = (i_slot[s].state == SLOT_UP_WRITE) && (i_slot[s].level < TOP_LEVEL) && !i_update_busy &&
          !i_top_update && !i_acquired && room_ok_rows[need(i_slot[s].level)];
      port_req[s] = port_update[s] || ((i_slot[s].state == SLOT_LOOKUP) && i_slot[s].token) ||
          (port_want[s] && !i_acquired && room_ok_rows[need(3'd0)] && verify_ok_rows[need(3'd0)] &&
          (!waiter_valid_r || (waiter_r == REQ_W'(s))));
    end
    for (int e = 0; e < MSHRS; e++) begin
      port_req[SLOTS+e] = i_entry[e].valid && (i_entry[e].parent == PARENT_NEED) && (i_entry[e].result == RESULT_NONE) &&
          (i_entry[e].token || (!i_acquired && room_ok_rows[need(i_entry[e].level)] &&
          (i_entry[e].for_update || verify_ok_rows[need(i_entry[e].level)])));
    end

    // Pick one-hot, round robin from the pointer, so the command fields
    // pass one AND-OR level. Only update writes set port_update, so the pick
    // is an update write exactly when one waits.
    picked = |port_req;
    writing = |port_update;
    rr_grant = round_robin(port_req, port_next_r);
    write_grant = round_robin(port_update, update_next_r);
    pick_grant = writing ? write_grant : rr_grant;
    slot_pick = pick_grant[SLOTS-1:0];
    pick_next = '0;
    for (int r = 0; r < REQS; r++) begin
      pick_next |= pick_grant[r] ? REQ_W'(r + 1) : '0;
    end

    // Select the update write alone to keep the MAC mux off the arbiter path
    for (int s = 0; s < SLOTS; s++) begin
      o_cmd_entry |= write_grant[s] ? i_slot[s].index[2:0] : '0;
      o_cmd_mac |= write_grant[s] ? i_slot[s].mac : '0;
    end

    // Track the first new verify walk that found too few entries
    waiter_valid_nxt = waiter_valid_r && port_want[SLOT_W'(waiter_r)];
    waiter_nxt = waiter_r;
    if (!waiter_valid_r) begin
      for (int r = SLOTS - 1; r >= 0; r--) begin
        if (port_want[r] && !port_req[r]) begin
          waiter_valid_nxt = 1'b1;
          waiter_nxt = REQ_W'(r);
        end
      end
    end
    if (!granted && i_cmd_ready && waiter_valid_r && slot_pick[SLOT_W'(waiter_r)]) begin
      waiter_valid_nxt = 1'b0;
    end

    if (!granted && picked) begin
      o_cmd_valid = 1'b1;
      for (int r = 0; r < REQS; r++) begin
        o_cmd_tag |= pick_grant[r] ? req_tag[r] : '0;
        o_cmd_level |= pick_grant[r] ? req_level[r] : '0;
        o_cmd_index |= pick_grant[r] ? req_index[r] : '0;
      end
      if (writing) begin
        o_cmd_op = NODE_WRITE;
      end
    end

    // Hand the grant to its requester one-hot, so no index is encoded and
    // decoded again between the arbiter and the tables
    if (!granted && i_cmd_ready) begin
      o_slot_grant = slot_pick;
      o_slot_write = writing;
      o_entry_grant = pick_grant[REQS-1:SLOTS];
      o_acquired = (pick_grant & ~req_token) != '0;
      if (writing) begin
        update_next_nxt = pick_next;
      end else if (picked) begin
        port_next_nxt = pick_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_next_r <= '0;
      update_next_r <= '0;
      waiter_valid_r <= 1'b0;
      waiter_r <= '0;
    end else begin
      port_next_r <= port_next_nxt;
      update_next_r <= update_next_nxt;
      waiter_valid_r <= waiter_valid_nxt;
      waiter_r <= waiter_nxt;
    end
  end

  // Only requesters at the DRAM levels ask for the node cache
  logic high_request;

  always_comb begin
    high_request = 1'b0;
    for (int r = 0; r < REQS; r++) begin
      high_request |= port_req[r] && (req_own_level[r] > TOP_LEVEL);
    end
  end

  a_dram_levels_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !high_request);

  // One grant a cycle
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fill_taken, o_scan, o_slot_grant, o_entry_grant}
  ));

endmodule
