// Walker types

package ume_walk_pkg;
  import ume_pkg::*;

  // Widths of the largest walker, smaller ones leave the top bits zero
  localparam int unsigned WALK_MAX_MSHRS = 16;
  localparam int unsigned WALK_MSHR_W = $clog2(WALK_MAX_MSHRS);
  localparam int unsigned WALK_RETRY_W = $clog2(DN_RETRIES + 1);

  // Requester kinds carried in node cache tags
  typedef enum logic [1:0] {
    KIND_SLOT,
    KIND_ENTRY,
    KIND_COMMIT,
    KIND_FLUSH
  } walk_kind_e;

  typedef enum logic [3:0] {
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_LOOKUP_WAIT,
    SLOT_CHECK,
    SLOT_DONE,
    SLOT_UP_HASH,
    SLOT_UP_WRITE,
    SLOT_UP_WRITE_WAIT,
    SLOT_UP_FETCH,
    SLOT_UP_DRAIN,
    SLOT_FL_WAIT,
    SLOT_FL_SCAN,
    SLOT_FL_DRAIN
  } slot_state_e;

  typedef enum logic [2:0] {
    PARENT_NEED,
    PARENT_WAIT,
    PARENT_LINK,
    PARENT_TOP,
    PARENT_EXP
  } parent_state_e;

  typedef enum logic [1:0] {
    RESULT_NONE,
    RESULT_PASS,
    RESULT_FAIL
  } result_e;

  typedef enum logic [2:0] {
    DROP_IDLE,
    DROP_QUIET,
    DROP_SWEEP,
    DROP_WB,
    DROP_DONE
  } drop_state_e;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_DATA,
    COMMIT_FILL,
    COMMIT_WAIT,
    COMMIT_ERR
  } commit_state_e;

  typedef struct packed {
    slot_state_e state;
    walk_op_e op;
    logic [JOB_W-1:0] tag;
    level_t level;
    ctr_idx_t index;
    logic hash_busy;
    logic mac_valid;
    mac_t mac;
    logic expected_valid;
    mac_t expected;
    logic linked;
    logic [WALK_MSHR_W-1:0] link;
    logic token;
    logic rsp_pending;
    logic rsp_done;
    logic fail;
    level_t fail_level;
    logic err_pending;
    logic init;
    line_addr_t line_addr;
  } slot_t;

  typedef struct packed {
    logic valid;
    level_t level;
    logic [NODE_IDX_W-1:0] index;
    logic fetch_req;
    logic fetch_busy;
    logic beat_err;
    logic [WALK_RETRY_W-1:0] retries;
    logic hash_req;
    logic hash_busy;
    logic mac_valid;
    mac_t mac;
    parent_state_e parent;
    mac_t expected;
    logic [WALK_MSHR_W-1:0] link;
    logic token;
    result_e result;
    level_t fail_level;
    logic raise;
    cause_e cause;
    logic for_update;
    line_addr_t line_addr;
  } entry_t;

  // Entry fields that a fetch response changes
  typedef struct packed {
    logic fetch_req;
    logic fetch_busy;
    logic beat_err;
    logic [WALK_RETRY_W-1:0] retries;
    logic hash_req;
    result_e result;
    level_t fail_level;
    logic raise;
    cause_e cause;
  } fetch_update_t;

endpackage
