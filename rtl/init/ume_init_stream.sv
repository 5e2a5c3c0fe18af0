// Initialization streaming of lines, counters and tree

module ume_init_stream
  import ume_pkg::*;
#(
    parameter int unsigned DATA_SLOTS = 8,
    parameter int unsigned CTR_SLOTS = 4,
    parameter int unsigned WRITE_SLOTS = 16,
    localparam int unsigned SLOT_W = $clog2(DATA_SLOTS),
    localparam int unsigned TOP_IDX_W = $clog2(L6_NODES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command and its phases from the control
    input  logic       [PAGE_ADDR_W-1:0] i_win_base,
    input  logic       [PAGE_ADDR_W-1:0] i_meta_base,
    input  logic                         i_start,
    input  logic                         i_settle,
    input  logic                         i_run,
    input  logic                         i_stop,
    input  page_idx_t                    i_page,
    input  logic       [WIN_PAGES_W-1:0] i_pages,
    input  key_id_t                      i_key_id,
    input  major_t                       i_major,
    input  init_span_t                   i_span,
    input  logic                         i_root,
    input  logic                         i_half,
    output logic                         o_run_done,
    output logic                         o_drained,
    output logic                         o_dn_fatal,

    // Update walks for nodes that straddle the region's edge
    output logic       o_walk_valid,
    input  logic       i_walk_ready,
    output init_walk_t o_walk,
    input  logic       i_walks_busy,

    // Tree top writes of the builder
    output logic                       o_top_valid,
    output level_t                     o_top_level,
    output logic       [TOP_IDX_W-1:0] o_top_index,
    output tree_node_t                 o_top_node,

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

  localparam int unsigned LINE_CNT_W = WIN_LINE_W + 1;
  localparam int unsigned OUTSTANDING_W = 10;
  localparam logic [ADDR_W-1:0] LINE_STEP = ADDR_W'(LINE_BYTES);
  localparam logic [BLOCKS_PER_LINE:0] ALL_BLOCKS = '1;

  // Job kinds in the top bits of every AES and GHASH job
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_CTR = 2'd1;

  // Request choices, one code per port
  localparam int unsigned SEL_W = 3;
  localparam logic [SEL_W-1:0] SEL_TREE = 3'd0;
  localparam logic [SEL_W-1:0] SEL_CTR = 3'd1;
  localparam logic [SEL_W-1:0] SEL_MAC = 3'd2;
  localparam logic [SEL_W-1:0] SEL_DATA = 3'd3;
  localparam logic [SEL_W-1:0] SEL_NONE = 3'd4;

  function automatic logic [JOB_W-1:0] make_job(input logic [1:0] kind,
                                                input logic [JOB_W-3:0] index);
    return {kind, index};
  endfunction

  // Ready once out of reset
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Port decisions, set further down
  logic aes_fire;
  logic gh_fire;
  logic dn_fire;
  logic port_fire;
  logic [SEL_W-1:0] aes_sel;
  logic [SEL_W-1:0] gh_sel;
  logic [SEL_W-1:0] dn_sel;

  // Downstream write responses
  logic [OUTSTANDING_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if (port_fire && !i_dn_rsp_valid) begin
      outstanding_r <= outstanding_r + 1'b1;
    end else if (!port_fire && i_dn_rsp_valid) begin
      outstanding_r <= outstanding_r - 1'b1;
    end
  end

  // Metadata base of the region
  logic [ADDR_W-1:0] mac_base_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mac_base_r <= mac_line_addr(i_meta_base, {i_page, {LINE_IN_PAGE_W{1'b0}}});
    end
  end

  // Work still in flight
  logic writes_idle;
  logic [OUTSTANDING_W-1:0] aes_pending_r;
  logic [OUTSTANDING_W-1:0] gh_pending_r;

  // Cipher results still owed to this client
  logic [OUTSTANDING_W-1:0] aes_issued;
  logic [OUTSTANDING_W-1:0] aes_returned;

  assign aes_issued = !aes_fire ? '0 : o_aes_req.raw ? OUTSTANDING_W'(1) :
      OUTSTANDING_W'(BLOCKS_PER_LINE + 1);

  always_comb begin
    aes_returned = '0;
    for (int lane = 0; lane < AES_LANES; lane++) begin
      aes_returned = aes_returned + OUTSTANDING_W'(i_aes_rsp_valid[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aes_pending_r <= '0;
      gh_pending_r  <= '0;
    end else begin
      aes_pending_r <= aes_pending_r + aes_issued - aes_returned;
      if (gh_fire && !i_gh_rsp_valid) begin
        gh_pending_r <= gh_pending_r + 1'b1;
      end else if (!gh_fire && i_gh_rsp_valid) begin
        gh_pending_r <= gh_pending_r - 1'b1;
      end
    end
  end

  // Data lines
  // A pad slot is freed once its line has been hashed and written. The tag
  // slot taken at the hash keeps only the mask until the tag is retired in
  // line order, so the wide pad storage turns over quickly. The slot
  // advances the cycle after both flags are set, so the port handshakes
  // reach only the two flags and not the wide pointer logic.
  logic running;
  logic [LINE_CNT_W-1:0] total_lines;
  logic [LINE_CNT_W-1:0] issue_count_r;
  logic [LINE_CNT_W-1:0] retire_count_r;
  line_addr_t issue_line_r;
  line_addr_t write_line_r;
  logic [SLOT_W-1:0] tail_r;
  logic [SLOT_W-1:0] mid_r;
  logic [DATA_SLOTS-1:0] slot_busy_r;
  logic [DATA_SLOTS-1:0][BLOCKS_PER_LINE:0] got_r;
  logic [DATA_SLOTS-1:0][BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] pad_r;
  mac_t [DATA_SLOTS-1:0] mask_r;
  logic [SLOT_W-1:0] tag_tail_r;
  logic [SLOT_W-1:0] tag_head_r;
  logic [DATA_SLOTS-1:0] tag_busy_r;
  logic [DATA_SLOTS-1:0] tag_valid_r;
  mac_t [DATA_SLOTS-1:0] tag_mask_r;
  mac_t [DATA_SLOTS-1:0] tag_r;
  logic mid_hashed_r;
  logic mid_written_r;
  logic issue_want;
  logic mid_ready_r;
  logic mid_hash_want;
  logic mid_write_want;
  logic mid_hash_fire;
  logic mid_write_fire;
  logic mid_advance;
  logic retire;
  line_t mid_line;

  assign running = i_run;
  assign total_lines = LINE_CNT_W'(i_pages) << LINE_IN_PAGE_W;
  assign issue_want = running && !slot_busy_r[tail_r] && (issue_count_r != total_lines);
  assign mid_hash_want = mid_ready_r && !mid_hashed_r && !tag_busy_r[tag_tail_r];
  assign mid_write_want = mid_ready_r && !mid_written_r;
  assign mid_hash_fire = gh_fire && (gh_sel == SEL_DATA);
  assign mid_write_fire = dn_fire && (dn_sel == SEL_DATA);
  assign mid_advance = mid_ready_r && mid_hashed_r && mid_written_r;
  assign mid_line = blocks_to_line(pad_r[mid_r]);

  // Prefetch whether the next line is complete
  // The flag for the current slot and for the one after it are both formed
  // from this cycle's AES results, so the late advance only picks one.
  logic [SLOT_W-1:0] mid_next;
  logic mid_full_now;
  logic mid_full_next;

  function automatic logic slot_full(
      input logic [SLOT_W-1:0] slot, input logic [DATA_SLOTS-1:0] busy,
      input logic [DATA_SLOTS-1:0][BLOCKS_PER_LINE:0] got, input logic [AES_LANES-1:0] rsp_valid,
      input aes_rsp_t [AES_LANES-1:0] rsp);
    logic [BLOCKS_PER_LINE:0] blocks;
    blocks = got[slot];
    for (int lane = 0; lane < AES_LANES; lane++) begin
      if (rsp_valid[lane] && (rsp[lane].job[JOB_W-1-:2] == KIND_DATA) &&
          (SLOT_W'(rsp[lane].job) == slot)) begin
        blocks[rsp[lane].counter-1'b1] = 1'b1;
      end
    end
    return busy[slot] && (blocks == ALL_BLOCKS);
  endfunction

  assign mid_next = mid_r + 1'b1;
  assign mid_full_now = slot_full(mid_r, slot_busy_r, got_r, i_aes_rsp_valid, i_aes_rsp);
  assign mid_full_next = slot_full(mid_next, slot_busy_r, got_r, i_aes_rsp_valid, i_aes_rsp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mid_ready_r <= 1'b0;
    end else begin
      mid_ready_r <= mid_advance ? mid_full_next : mid_full_now;
    end
  end

  // Slot pointers and flags
  logic issue_fire;
  logic mac_line_full;
  logic [SLOT_W-1:0] rsp_tag_slot;

  assign issue_fire = aes_fire && (aes_sel == SEL_DATA);
  assign retire = tag_valid_r[tag_head_r] && !mac_line_full;
  assign rsp_tag_slot = SLOT_W'(i_gh_rsp.job);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      tail_r <= '0;
      mid_r <= '0;
      slot_busy_r <= '0;
      tag_tail_r <= '0;
      tag_head_r <= '0;
      tag_busy_r <= '0;
      tag_valid_r <= '0;
      mid_hashed_r <= 1'b0;
      mid_written_r <= 1'b0;
      issue_count_r <= '0;
      retire_count_r <= '0;
    end else begin
      if (issue_fire) begin
        slot_busy_r[tail_r] <= 1'b1;
        tail_r <= tail_r + 1'b1;
        issue_count_r <= issue_count_r + 1'b1;
      end
      if (mid_hash_fire) begin
        tag_busy_r[tag_tail_r] <= 1'b1;
      end
      if (mid_advance) begin
        slot_busy_r[mid_r] <= 1'b0;
        mid_r <= mid_next;
        tag_tail_r <= tag_tail_r + 1'b1;
        mid_hashed_r <= 1'b0;
        mid_written_r <= 1'b0;
      end else begin
        mid_hashed_r  <= mid_hashed_r || mid_hash_fire;
        mid_written_r <= mid_written_r || mid_write_fire;
      end
      if (i_gh_rsp_valid && (i_gh_rsp.job[JOB_W-1-:2] == KIND_DATA)) begin
        tag_valid_r[rsp_tag_slot] <= 1'b1;
      end
      if (retire) begin
        tag_busy_r[tag_head_r] <= 1'b0;
        tag_valid_r[tag_head_r] <= 1'b0;
        tag_head_r <= tag_head_r + 1'b1;
        retire_count_r <= retire_count_r + 1'b1;
      end
    end
  end

  // Line addresses advance one line per issue and per write
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      issue_line_r <= {i_win_base + PAGE_ADDR_W'(i_page), {LINE_IN_PAGE_W{1'b0}}};
      write_line_r <= {i_win_base + PAGE_ADDR_W'(i_page), {LINE_IN_PAGE_W{1'b0}}};
    end else begin
      if (issue_fire) begin
        issue_line_r <= issue_line_r + 1'b1;
      end
      if (mid_advance) begin
        write_line_r <= write_line_r + 1'b1;
      end
    end
  end

  // AES results land in their slot by counter number
  always_ff @(posedge i_clk) begin
    if (issue_fire) begin
      got_r[tail_r] <= '0;
    end
    for (int lane = 0; lane < AES_LANES; lane++) begin
      if (i_aes_rsp_valid[lane] && (i_aes_rsp[lane].job[JOB_W-1-:2] == KIND_DATA)) begin
        got_r[SLOT_W'(i_aes_rsp[lane].job)][i_aes_rsp[lane].counter-1'b1] <= 1'b1;
        if (i_aes_rsp[lane].counter == 3'd1) begin
          mask_r[SLOT_W'(i_aes_rsp[lane].job)] <= i_aes_rsp[lane].result[BLOCK_W-1-:MAC_W];
        end else begin
          pad_r[SLOT_W'(i_aes_rsp[lane].job)][i_aes_rsp[lane].counter-2'd2] <=
              i_aes_rsp[lane].result;
        end
      end
    end
  end

  // Tag is the hash XOR the mask
  always_ff @(posedge i_clk) begin
    if (mid_hash_fire) begin
      tag_mask_r[tag_tail_r] <= mask_r[mid_r];
    end
    if (i_gh_rsp_valid && (i_gh_rsp.job[JOB_W-1-:2] == KIND_DATA)) begin
      tag_r[rsp_tag_slot] <= i_gh_rsp.hash[BLOCK_W-1-:MAC_W] ^ tag_mask_r[rsp_tag_slot];
    end
  end

  // MAC lines collect eight tags
  tree_node_t mac_line_r;
  logic [2:0] mac_fill_r;
  logic mac_write_fire;
  logic [ADDR_W-1:0] mac_addr_r;

  assign mac_write_fire = dn_fire && (dn_sel == SEL_MAC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mac_fill_r <= '0;
      mac_line_full <= 1'b0;
    end else begin
      if (retire) begin
        mac_fill_r <= mac_fill_r + 1'b1;
        if (mac_fill_r == 3'd7) begin
          mac_line_full <= 1'b1;
        end
      end
      if (mac_write_fire) begin
        mac_line_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      mac_line_r.entry[mac_fill_r] <= mac_to_lanes(tag_r[tag_head_r]);
    end
    if (i_settle) begin
      mac_addr_r <= mac_base_r;
    end else if (mac_write_fire) begin
      mac_addr_r <= mac_addr_r + LINE_STEP;
    end
  end

  // Counter lines inside the region share one content, so one hash serves
  // them all. Only the last line of a window with an odd page count differs,
  // because its second page entry stays zero, and it gets a hash of its own.
  ctr_page_t ctr_page;
  ctr_line_t ctr_full;
  ctr_line_t ctr_half;
  logic [1:0] ctr_hash_sent_r;
  logic [1:0] ctr_hash_valid_r;
  block_t [1:0] ctr_hash_r;
  logic [1:0] ctr_hash_need;
  logic ctr_hash_sel;
  logic ctr_hashes_valid;
  logic [WIN_PAGES_W-1:0] ctr_lines_r;
  logic [WIN_PAGES_W-1:0] ctr_write_count_r;
  logic [ADDR_W-1:0] ctr_write_addr_r;
  logic ctr_write_last;
  logic ctr_write_want;
  logic ctr_write_fire;
  logic ctr_hash_want;
  logic rsp_ctr;

  assign ctr_page = '{written: '0, base: '0, key_id: i_key_id, major: i_major};
  assign ctr_full = '{zero: '0, ext: '0, entry: {ctr_page, ctr_page}};
  assign ctr_half = '{zero: '0, ext: '0, entry: {ctr_page_t'('0), ctr_page}};
  assign ctr_hash_need = {i_half, 1'b1};
  assign ctr_hash_sel = ctr_hash_sent_r[0];
  assign ctr_hashes_valid = ((ctr_hash_valid_r | ~ctr_hash_need) == 2'b11);
  assign ctr_write_last = i_half && (ctr_write_count_r + 1'b1 == ctr_lines_r);
  assign ctr_write_want = running && (ctr_write_count_r != ctr_lines_r);
  assign ctr_write_fire = dn_fire && (dn_sel == SEL_CTR);
  assign ctr_hash_want = running && ((ctr_hash_sent_r | ~ctr_hash_need) != 2'b11);
  assign rsp_ctr = i_gh_rsp_valid && (i_gh_rsp.job[JOB_W-1-:2] == KIND_CTR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ctr_hash_sent_r   <= '0;
      ctr_hash_valid_r  <= '0;
      ctr_write_count_r <= '0;
    end else begin
      if (gh_fire && (gh_sel == SEL_CTR)) begin
        ctr_hash_sent_r[ctr_hash_sel] <= 1'b1;
      end
      if (rsp_ctr) begin
        ctr_hash_valid_r[i_gh_rsp.job[0]] <= 1'b1;
      end
      if (ctr_write_fire) begin
        ctr_write_count_r <= ctr_write_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_ctr) begin
      ctr_hash_r[i_gh_rsp.job[0]] <= i_gh_rsp.hash;
    end
    if (i_settle) begin
      ctr_lines_r <= i_span.hi[0] - i_span.lo[0];
      ctr_write_addr_r <= ctr_line_addr(i_meta_base, i_span.lo[0][CTR_IDX_W-1:0]);
    end else if (ctr_write_fire) begin
      ctr_write_addr_r <= ctr_write_addr_r + LINE_STEP;
    end
  end

  // Tree builder
  logic tree_done;
  logic tree_aes_valid;
  logic tree_aes_ready;
  aes_req_t tree_aes_req;
  logic tree_gh_valid;
  logic tree_gh_ready;
  gh_req_t tree_gh_req;
  logic tree_dn_valid;
  logic tree_dn_ready;
  dn_req_t tree_dn_req;

  ume_init_tree #(
      .CTR_SLOTS(CTR_SLOTS)
  ) u_tree (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_settle        (i_settle),
      .i_run           (running),
      .i_meta_base     (i_meta_base),
      .i_span          (i_span),
      .i_root          (i_root),
      .i_half          (i_half),
      .i_ctr_lines     (ctr_lines_r),
      .i_ctr_hash_valid(ctr_hashes_valid),
      .i_ctr_hash      (ctr_hash_r[0]),
      .i_ctr_half_hash (ctr_hash_r[1]),
      .o_done          (tree_done),
      .o_aes_req_valid (tree_aes_valid),
      .i_aes_req_ready (tree_aes_ready),
      .o_aes_req       (tree_aes_req),
      .i_aes_rsp_valid (i_aes_rsp_valid),
      .i_aes_rsp       (i_aes_rsp),
      .o_gh_req_valid  (tree_gh_valid),
      .i_gh_req_ready  (tree_gh_ready),
      .o_gh_req        (tree_gh_req),
      .i_gh_rsp_valid  (i_gh_rsp_valid),
      .i_gh_rsp        (i_gh_rsp),
      .o_dn_req_valid  (tree_dn_valid),
      .i_dn_req_ready  (tree_dn_ready),
      .o_dn_req        (tree_dn_req),
      .o_walk_valid    (o_walk_valid),
      .i_walk_ready    (i_walk_ready),
      .o_walk          (o_walk),
      .o_top_valid     (o_top_valid),
      .o_top_level     (o_top_level),
      .o_top_index     (o_top_index),
      .o_top_node      (o_top_node)
  );

  // A tag can retire before its line is written, so the pad slots must be empty too
  assign o_run_done = tree_done && !i_walks_busy && (retire_count_r == total_lines) &&
      !mac_line_full && (slot_busy_r == '0) && (ctr_write_count_r == ctr_lines_r);

  // Port multiplexers
  // A request that was offered and not taken keeps its place, so the
  // payload stays stable until accepted. Tree work goes first.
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
    if (running) begin
      if (issue_want) begin
        aes_pick = SEL_DATA;
      end
      if (tree_aes_valid) begin
        aes_pick = SEL_TREE;
      end
      if (mid_hash_want) begin
        gh_pick = SEL_DATA;
      end
      if (ctr_hash_want) begin
        gh_pick = SEL_CTR;
      end
      if (tree_gh_valid) begin
        gh_pick = SEL_TREE;
      end
      if (mid_write_want) begin
        dn_pick = SEL_DATA;
      end
      if (ctr_write_want) begin
        dn_pick = SEL_CTR;
      end
      if (mac_line_full) begin
        dn_pick = SEL_MAC;
      end
      if (tree_dn_valid) begin
        dn_pick = SEL_TREE;
      end
    end
  end

  assign aes_sel = (aes_held_r != SEL_NONE) ? aes_held_r : aes_pick;
  assign gh_sel = (gh_held_r != SEL_NONE) ? gh_held_r : gh_pick;
  assign dn_sel = (dn_held_r != SEL_NONE) ? dn_held_r : dn_pick;
  assign aes_fire = o_aes_req_valid && i_aes_req_ready;
  assign gh_fire = o_gh_req_valid && i_gh_req_ready;
  assign tree_aes_ready = i_aes_req_ready && (aes_sel == SEL_TREE);
  assign tree_gh_ready = i_gh_req_ready && (gh_sel == SEL_TREE);

  // Writes pass through the retry buffer
  logic write_valid;
  logic write_ready;
  dn_req_t write_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aes_held_r <= SEL_NONE;
      gh_held_r  <= SEL_NONE;
      dn_held_r  <= SEL_NONE;
    end else begin
      aes_held_r <= (o_aes_req_valid && !i_aes_req_ready) ? aes_sel : SEL_NONE;
      gh_held_r  <= (o_gh_req_valid && !i_gh_req_ready) ? gh_sel : SEL_NONE;
      dn_held_r  <= (write_valid && !write_ready) ? dn_sel : SEL_NONE;
    end
  end

  // AES requests
  always_comb begin
    o_aes_req_valid = (aes_sel != SEL_NONE);
    o_aes_req = tree_aes_req;
    if (aes_sel == SEL_DATA) begin
      o_aes_req = '0;
      o_aes_req.job = make_job(KIND_DATA, (JOB_W - 2)'(tail_r));
      o_aes_req.key = '{tree: 1'b0, slot: i_key_id};
      o_aes_req.mask = ALL_BLOCKS;
      o_aes_req.data = {issue_line_r, i_major, {MINOR_W{1'b0}}, 32'd0};
    end
  end

  assign o_aes_rsp_ready = {AES_LANES{active_r}};

  // GHASH requests
  always_comb begin
    o_gh_req_valid = (gh_sel != SEL_NONE);
    o_gh_req = tree_gh_req;
    if (gh_sel == SEL_DATA) begin
      o_gh_req = '0;
      o_gh_req.job = make_job(KIND_DATA, (JOB_W - 2)'(tag_tail_r));
      o_gh_req.key = '{tree: 1'b0, slot: i_key_id};
      o_gh_req.mode = GH_MODE_LINE;
      o_gh_req.data = mid_line;
    end else if (gh_sel == SEL_CTR) begin
      o_gh_req = '0;
      o_gh_req.job = make_job(KIND_CTR, (JOB_W - 2)'(ctr_hash_sel));
      o_gh_req.key = '{tree: 1'b1, slot: '0};
      o_gh_req.mode = GH_MODE_NODE;
      o_gh_req.data = ctr_hash_sel ? ctr_half : ctr_full;
    end
  end

  assign o_gh_rsp_ready = active_r;

  // Downstream writes
  assign dn_fire = write_valid && write_ready;
  assign tree_dn_ready = write_ready && (dn_sel == SEL_TREE);

  always_comb begin
    write_valid = (dn_sel != SEL_NONE);
    write_req   = tree_dn_req;
    if (dn_sel != SEL_TREE) begin
      write_req.cls = DN_META_WR;
      write_req.tag = '0;
      write_req.strb = '1;
      write_req.line_addr = ctr_write_addr_r[ADDR_W-1:LINE_OFS_W];
      write_req.data = ctr_write_last ? ctr_half : ctr_full;
    end
    if (dn_sel == SEL_DATA) begin
      write_req.cls = DN_DATA_WR;
      write_req.line_addr = write_line_r;
      write_req.data = mid_line;
    end else if (dn_sel == SEL_MAC) begin
      write_req.line_addr = mac_addr_r[ADDR_W-1:LINE_OFS_W];
      write_req.data = mac_line_r;
    end
  end

  // Retry failed writes, then report the line as fatal
  ume_init_retry #(
      .SLOTS(WRITE_SLOTS)
  ) u_retry (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stop        (i_stop),
      .i_req_valid   (write_valid),
      .o_req_ready   (write_ready),
      .i_req         (write_req),
      .o_dn_req_valid(o_dn_req_valid),
      .i_dn_req_ready(i_dn_req_ready),
      .o_dn_req      (o_dn_req),
      .i_dn_rsp_valid(i_dn_rsp_valid),
      .i_dn_rsp      (i_dn_rsp),
      .o_idle        (writes_idle),
      .o_fatal       (o_dn_fatal),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err)
  );

  assign port_fire = o_dn_req_valid && i_dn_req_ready;

  // An aborted command may still offer requests it made before the stop, and
  // those must be taken before the command ends.
  assign o_drained = writes_idle && !write_valid && !o_aes_req_valid && !o_gh_req_valid &&
      !o_walk_valid && !i_walks_busy && (aes_pending_r == '0) && (gh_pending_r == '0);

  // Channel handshakes
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(
      o_aes_req
  ));
  a_gh_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gh_req_valid && !i_gh_req_ready |=> o_gh_req_valid && $stable(
      o_gh_req
  ));
  a_dn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dn_req_valid && !i_dn_req_ready |=> o_dn_req_valid && $stable(
      o_dn_req
  ));
  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid && !write_ready |=> write_valid && $stable(
      write_req
  ));

  // Results only for jobs in flight
  a_mid_ready_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mid_ready_r == (slot_busy_r[mid_r] && (got_r[mid_r] == ALL_BLOCKS)));
  a_gh_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gh_rsp_valid && (i_gh_rsp.job[JOB_W-1-:2] == KIND_DATA) |->
      tag_busy_r[rsp_tag_slot] && !tag_valid_r[rsp_tag_slot]);
  a_no_write_response_leak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rsp_valid |-> i_dn_rsp.write && (outstanding_r != '0 || port_fire));
  a_writes_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire |-> running || (dn_held_r != SEL_NONE));

endmodule
