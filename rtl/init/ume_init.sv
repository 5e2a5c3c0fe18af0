// Initialization engine

module ume_init
  import ume_pkg::*;
#(
    parameter  int unsigned DATA_SLOTS  = 8,
    parameter  int unsigned CTR_SLOTS   = 4,
    parameter  int unsigned WRITE_SLOTS = 16,
    localparam int unsigned TOP_IDX_W   = $clog2(L6_NODES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Command from the register block
    input  logic                        i_cmd_valid,
    output logic                        o_cmd_ready,
    input  page_idx_t                   i_cmd_page,
    input  logic      [WIN_PAGES_W-1:0] i_cmd_pages,
    input  key_id_t                     i_cmd_key_id,
    output logic                        o_busy,
    output logic                        o_accepted,
    output key_id_t                     o_key_id,
    output logic                        o_done,
    output logic                        o_refused,
    output logic                        o_failed,

    // Command checks
    input logic                i_locked,
    input logic                i_quiesce_req,
    input logic [NUM_KEYS-1:0] i_slot_valid,
    input logic                i_tree_key_valid,
    input logic                i_tree_valid,

    // Region under initialization
    output logic                         o_region_valid,
    output page_idx_t                    o_region_page,
    output logic       [WIN_PAGES_W-1:0] o_region_pages,
    output init_span_t                   o_span,
    input  logic                         i_region_drained,

    // Cache drops without write-back
    output logic o_ctr_drop,
    input  logic i_ctr_drop_done,
    output logic o_mac_drop,
    input  logic i_mac_drop_done,
    output logic o_node_drop,
    input  logic i_node_drop_done,

    // Edge pages to the counter cache
    output logic      o_edge_valid,
    input  logic      i_edge_ready,
    output ctr_edge_t o_edge,
    input  logic      i_edge_done,
    input  logic      i_edge_fail,

    // Update walks for nodes that straddle the region's edge
    output logic       o_walk_valid,
    input  logic       i_walk_ready,
    output init_walk_t o_walk,
    input  logic       i_walks_busy,

    // Tree top
    input  major_t                     i_hwm,
    output logic                       o_hwm_valid,
    output major_t                     o_hwm_value,
    output logic                       o_top_valid,
    output level_t                     o_top_level,
    output logic       [TOP_IDX_W-1:0] o_top_index,
    output tree_node_t                 o_top_node,
    output logic                       o_tree_valid_set,
    output logic                       o_clean_clear,

    // AES pool client
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // GHASH client
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    output logic    o_gh_rsp_ready,
    input  gh_rsp_t i_gh_rsp,

    // Downstream master
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Downstream-fatal error report
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned CLEAR_STEPS = L6_NODES + 1;
  localparam int unsigned CLEAR_W = $clog2(CLEAR_STEPS + 1);
  localparam int unsigned END_W = WIN_PAGES_W + 1;
  localparam int unsigned SPAN_LEVELS = TREE_DRAM_LEVELS + 2;
  localparam level_t LEVEL_ROOT = 3'd0;
  localparam level_t LEVEL_6 = 3'd6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CHECK,
    ST_DRAIN,
    ST_DROP,
    ST_EDGE,
    ST_CLEAR,
    ST_RUN,
    ST_FLUSH,
    ST_FINISH
  } state_e;

  state_e state_r;
  logic active_r;
  logic unused_inputs;
  page_idx_t cmd_page_r;
  logic [WIN_PAGES_W-1:0] cmd_pages_r;
  key_id_t key_id_r;
  major_t major_r;
  logic failed_r;

  assign unused_inputs = ^{i_cfg.arb_data_weight, i_cfg.arb_meta_weight, i_cfg.arb_meta_credits};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Steps of the new major
  localparam logic [1:0] MAJOR_TAKEN = 2'd0;
  localparam logic [1:0] MAJOR_LOW = 2'd1;
  localparam logic [1:0] MAJOR_READY = 2'd2;
  localparam logic [1:0] MAJOR_RAISED = 2'd3;

  logic [1:0] major_step_r;

  // Command sequencing
  logic refuse;
  logic start;
  logic [CLEAR_W-1:0] clear_step_r;
  logic ctr_dropped_r;
  logic mac_dropped_r;
  logic node_dropped_r;
  logic run_done;

  // Region checks
  logic [END_W-1:0] cmd_end_r;
  logic whole;
  logic whole_r;
  logic reach_end;
  logic half_r;

  assign whole = (cmd_page_r == '0) && (cmd_pages_r == i_cfg.win_pages);
  assign reach_end = (cmd_end_r == END_W'(i_cfg.win_pages));
  assign refuse = (cmd_pages_r == '0) || (cmd_end_r > END_W'(i_cfg.win_pages)) ||
      (!i_tree_valid && !whole) || !i_slot_valid[key_id_r] || !i_tree_key_valid || i_locked ||
      i_quiesce_req;

  // Stop on a lock, on a write out of retries or on a failed edge page
  logic abort;
  logic aborted_r;
  logic dn_fatal;
  logic drained;
  logic edge_failed;
  logic [1:0] edge_todo_r;
  logic edge_offer_r;
  logic edge_wait_r;

  // Abort from the drain, edge, clear and run steps
  assign abort = (i_locked || dn_fatal || edge_failed) &&
      (state_r inside {ST_DRAIN, ST_EDGE, ST_CLEAR, ST_RUN});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      aborted_r <= 1'b0;
      clear_step_r <= '0;
      ctr_dropped_r <= 1'b0;
      mac_dropped_r <= 1'b0;
      node_dropped_r <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_r   <= refuse ? ST_IDLE : ST_DRAIN;
          aborted_r <= 1'b0;
        end
        ST_DRAIN: begin
          if (i_region_drained) begin
            state_r <= ST_DROP;
            ctr_dropped_r <= 1'b0;
            mac_dropped_r <= 1'b0;
            node_dropped_r <= 1'b0;
          end
        end
        ST_DROP: begin
          ctr_dropped_r  <= ctr_dropped_r || i_ctr_drop_done;
          mac_dropped_r  <= mac_dropped_r || i_mac_drop_done;
          node_dropped_r <= node_dropped_r || i_node_drop_done;
          if (ctr_dropped_r && mac_dropped_r && node_dropped_r && (major_step_r == MAJOR_RAISED)) begin
            state_r <= ST_EDGE;
          end
        end
        ST_EDGE: begin
          if ((edge_todo_r == '0) && !edge_offer_r && !edge_wait_r) begin
            state_r <= ST_CLEAR;
            clear_step_r <= '0;
          end
        end
        ST_CLEAR: begin
          clear_step_r <= clear_step_r + 1'b1;
          if (clear_step_r == CLEAR_W'(CLEAR_STEPS - 1)) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (run_done) begin
            state_r <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          if (drained) begin
            state_r <= ST_FINISH;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
      if (abort) begin
        state_r   <= ST_FLUSH;
        aborted_r <= 1'b1;
      end
    end
  end

  // Take the mark once the region has drained, so that a re-encryption of
  // one of its pages can no longer raise that page above the new major. The
  // add runs over two cycles, low half first, to keep the carry short.
  localparam int unsigned MAJOR_LO_W = MAJOR_W / 2;

  major_t hwm_r;
  logic [MAJOR_LO_W:0] major_lo_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      cmd_page_r <= i_cmd_page;
      cmd_pages_r <= i_cmd_pages;
      cmd_end_r <= END_W'(i_cmd_page) + END_W'(i_cmd_pages);
      key_id_r <= i_cmd_key_id;
    end
    if (state_r == ST_DRAIN) begin
      hwm_r <= i_hwm;
    end
    if (state_r == ST_DROP) begin
      major_lo_r <= (MAJOR_LO_W + 1)'(hwm_r[MAJOR_LO_W-1:0]) + 1'b1;
    end
    if (state_r == ST_DROP && major_step_r == MAJOR_LOW) begin
      major_r <= {
        hwm_r[MAJOR_W-1:MAJOR_LO_W] + (MAJOR_W - MAJOR_LO_W)'(major_lo_r[MAJOR_LO_W]),
        major_lo_r[MAJOR_LO_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_DROP) begin
      major_step_r <= MAJOR_TAKEN;
    end else if (major_step_r != MAJOR_RAISED) begin
      major_step_r <= major_step_r + 1'b1;
    end
  end

  // Items wholly inside the region, per tree level, where an item of level
  // k covers 2 * 8^k pages. A region that reaches the window's end also owns
  // the items whose last pages lie beyond it. The span has no level 7.
  init_span_t span_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CHECK) begin
      whole_r <= whole;
      half_r  <= reach_end && i_cfg.win_pages[0];
      for (int level = 0; level < SPAN_LEVELS; level++) begin
        span_r.lo[level] <= WIN_PAGES_W'((END_W'(cmd_page_r) +
                                          ((END_W'(1) << (3 * level + 1)) - 1'b1)) >>
                                         (3 * level + 1));
        if (reach_end) begin
          span_r.hi[level] <= WIN_PAGES_W'((cmd_end_r + ((END_W'(1) << (3 * level + 1)) - 1'b1))
                                           >> (3 * level + 1));
        end else begin
          span_r.hi[level] <= WIN_PAGES_W'(cmd_end_r >> (3 * level + 1));
        end
      end
      for (int level = SPAN_LEVELS; level < 8; level++) begin
        span_r.lo[level] <= '0;
        span_r.hi[level] <= '0;
      end
    end
  end

  // Edge pages
  // A first page that is odd, or a last page that is even with another page
  // of the window after it, shares its counter line with a page outside the
  // region. The counter cache rewrites that page's entry, one request at a
  // time, before the stream writes any line. An offer is held until taken,
  // also after an abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_todo_r  <= '0;
      edge_offer_r <= 1'b0;
      edge_wait_r  <= 1'b0;
    end else begin
      if (state_r == ST_CHECK) begin
        edge_todo_r <= {cmd_end_r[0] && !reach_end, cmd_page_r[0]};
      end else if ((state_r == ST_EDGE) && !abort && !edge_offer_r && !edge_wait_r &&
                   (edge_todo_r != '0)) begin
        edge_offer_r <= 1'b1;
        edge_todo_r  <= edge_todo_r[0] ? {edge_todo_r[1], 1'b0} : 2'b00;
      end
      if (o_edge_valid && i_edge_ready) begin
        edge_offer_r <= 1'b0;
        edge_wait_r  <= 1'b1;
      end else if (i_edge_done) begin
        edge_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_EDGE) && !edge_offer_r && !edge_wait_r) begin
      o_edge.page   <= edge_todo_r[0] ? cmd_page_r : PAGE_IDX_W'(cmd_end_r - 1'b1);
      o_edge.key_id <= key_id_r;
      o_edge.major  <= major_r;
    end
  end

  assign o_edge_valid = edge_offer_r;
  assign edge_failed = i_edge_done && i_edge_fail && edge_wait_r && (state_r == ST_EDGE);

  assign o_span = span_r;

  // A start that arrives while a command runs is taken and dropped. Busy
  // lasts until the result pulse, so that it falls as the result is recorded.
  assign o_cmd_ready = active_r;
  assign o_busy = (state_r != ST_IDLE) || o_done || o_refused || o_failed;
  assign start = i_cmd_valid && active_r && !o_busy;

  // Tell the front end in the check cycle, so it marks the waiting requests
  // before the region is refused
  assign o_accepted = (state_r == ST_CHECK) && !refuse;
  assign o_key_id = key_id_r;
  assign o_region_valid = (state_r != ST_IDLE) && (state_r != ST_CHECK);
  assign o_region_page = cmd_page_r;
  assign o_region_pages = cmd_pages_r;
  assign o_ctr_drop = (state_r == ST_DROP) && !ctr_dropped_r;
  assign o_mac_drop = (state_r == ST_DROP) && !mac_dropped_r;
  // Nodes go after the counter blocks, whose update walks must reach the walker first
  assign o_node_drop = (state_r == ST_DROP) && ctr_dropped_r && !node_dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_refused <= 1'b0;
      o_done <= 1'b0;
      o_failed <= 1'b0;
      o_hwm_valid <= 1'b0;
      o_tree_valid_set <= 1'b0;
      o_clean_clear <= 1'b0;
    end else begin
      o_refused <= (state_r == ST_CHECK) && refuse;
      o_hwm_valid <= (state_r == ST_DROP) && (major_step_r == MAJOR_READY);
      o_clean_clear <= (state_r == ST_CHECK) && !refuse;
      o_done <= (state_r == ST_FINISH) && !failed_r && !aborted_r;
      o_failed <= (state_r == ST_FINISH) && (failed_r || aborted_r);
      o_tree_valid_set <= (state_r == ST_FINISH) && !failed_r && !aborted_r && whole_r;
    end
  end

  assign o_hwm_value = major_r;

  // Result of the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= 1'b0;
    end else if (state_r == ST_CHECK) begin
      failed_r <= 1'b0;
    end else if (dn_fatal || (i_locked && (state_r == ST_FLUSH))) begin
      failed_r <= 1'b1;
    end
  end

  // Streaming of the region
  logic stream_drained;
  logic tree_top_valid;
  level_t tree_top_level;
  logic [TOP_IDX_W-1:0] tree_top_index;
  tree_node_t tree_top_node;

  ume_init_stream #(
      .DATA_SLOTS (DATA_SLOTS),
      .CTR_SLOTS  (CTR_SLOTS),
      .WRITE_SLOTS(WRITE_SLOTS)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_win_base     (i_cfg.win_base),
      .i_meta_base    (i_cfg.meta_base),
      .i_start        (state_r == ST_CHECK),
      .i_settle       (state_r == ST_CLEAR),
      .i_run          (state_r == ST_RUN),
      .i_stop         (aborted_r || failed_r || i_locked),
      .i_page         (cmd_page_r),
      .i_pages        (cmd_pages_r),
      .i_key_id       (key_id_r),
      .i_major        (major_r),
      .i_span         (span_r),
      .i_root         (whole_r),
      .i_half         (half_r),
      .o_run_done     (run_done),
      .o_drained      (stream_drained),
      .o_dn_fatal     (dn_fatal),
      .o_walk_valid   (o_walk_valid),
      .i_walk_ready   (i_walk_ready),
      .o_walk         (o_walk),
      .i_walks_busy   (i_walks_busy),
      .o_top_valid    (tree_top_valid),
      .o_top_level    (tree_top_level),
      .o_top_index    (tree_top_index),
      .o_top_node     (tree_top_node),
      .o_aes_req_valid(o_aes_req_valid),
      .i_aes_req_ready(i_aes_req_ready),
      .o_aes_req      (o_aes_req),
      .i_aes_rsp_valid(i_aes_rsp_valid),
      .o_aes_rsp_ready(o_aes_rsp_ready),
      .i_aes_rsp      (i_aes_rsp),
      .o_gh_req_valid (o_gh_req_valid),
      .i_gh_req_ready (i_gh_req_ready),
      .o_gh_req       (o_gh_req),
      .i_gh_rsp_valid (i_gh_rsp_valid),
      .o_gh_rsp_ready (o_gh_rsp_ready),
      .i_gh_rsp       (i_gh_rsp),
      .o_dn_req_valid (o_dn_req_valid),
      .i_dn_req_ready (i_dn_req_ready),
      .o_dn_req       (o_dn_req),
      .i_dn_rsp_valid (i_dn_rsp_valid),
      .i_dn_rsp       (i_dn_rsp),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err)
  );

  // An edge offer made before an abort must be taken before the command ends
  assign drained = stream_drained && !edge_offer_r;

  // Tree top writes
  always_comb begin
    o_top_valid = tree_top_valid;
    o_top_level = tree_top_level;
    o_top_index = tree_top_index;
    o_top_node  = tree_top_node;
    if (state_r == ST_CLEAR) begin
      o_top_valid = whole_r;
      o_top_node  = '0;
      if (clear_step_r < CLEAR_W'(L6_NODES)) begin
        o_top_level = LEVEL_6;
        o_top_index = TOP_IDX_W'(clear_step_r);
      end else begin
        o_top_level = LEVEL_ROOT;
        o_top_index = '0;
      end
    end
  end

  // Command handshake
  a_check_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> state_r == ST_CHECK);
  a_edge_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_edge_valid && !i_edge_ready |=> o_edge_valid && $stable(
      o_edge
  ));
  a_edge_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_edge_done |-> edge_wait_r);
  a_edge_before_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN) |-> !edge_offer_r && !edge_wait_r);
  a_cmd_dropped_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && o_busy |=> $stable(
      cmd_page_r
  ) && $stable(
      cmd_pages_r
  ) && $stable(
      key_id_r
  ));

endmodule
