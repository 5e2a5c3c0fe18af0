// Request tracker

module ume_tracker
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    parameter int unsigned CTR_QUEUE_DEPTH = 8,
    parameter int unsigned RETRY_DELAY = 16,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,

    // Line operations from the front end
    input  logic                        i_rd_alloc_valid,
    output logic                        o_rd_alloc_ready,
    input  trk_alloc_t                  i_rd_alloc,
    input  logic       [      ID_W-1:0] i_rd_alloc_id,
    input  logic                        i_rd_alloc_last,
    output logic       [  RD_IDX_W-1:0] o_rd_alloc_idx,
    input  logic                        i_wr_alloc_valid,
    output logic                        o_wr_alloc_ready,
    input  trk_alloc_t                  i_wr_alloc,
    input  logic       [      ID_W-1:0] i_wr_alloc_id,
    output logic       [  WR_IDX_W-1:0] o_wr_alloc_idx,
    input  line_t                       i_wr_data,
    input  logic       [LINE_BYTES-1:0] i_wr_strb,

    // Completions, in allocation order per ID
    output logic                  o_rd_rsp_valid,
    input  logic                  i_rd_rsp_ready,
    output logic [  RD_IDX_W-1:0] o_rd_rsp_idx,
    output line_t                 o_rd_rsp_data,
    output axi_resp_e             o_rd_rsp_resp,
    output logic                  o_wr_rsp_valid,
    input  logic                  i_wr_rsp_ready,
    output logic [  WR_IDX_W-1:0] o_wr_rsp_idx,
    output axi_resp_e             o_wr_rsp_resp,

    // Counter cache
    output logic     o_ctr_req_valid,
    input  logic     i_ctr_req_ready,
    output ctr_req_t o_ctr_req,
    input  logic     i_ctr_rsp_valid,
    output logic     o_ctr_rsp_ready,
    input  ctr_rsp_t i_ctr_rsp,

    // MAC cache
    output logic     o_mac_req_valid,
    input  logic     i_mac_req_ready,
    output mac_req_t o_mac_req,
    input  logic     i_mac_rsp_valid,
    output logic     o_mac_rsp_ready,
    input  mac_rsp_t i_mac_rsp,

    // AES pool
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // GHASH unit
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    output logic    o_gh_rsp_ready,
    input  gh_rsp_t i_gh_rsp,

    // Downstream arbiter
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Errors, key slots and re-encryption
    output logic                     o_err_valid,
    output err_evt_t                 o_err,
    output logic                     o_refuse_valid,
    output refuse_e                  o_refuse_reason,
    output logic      [NUM_KEYS-1:0] o_slot_busy,
    input  logic                     i_reenc_active,
    input  page_idx_t                i_reenc_page,
    output logic                     o_reenc_hold,
    output logic                     o_busy
);

  localparam int unsigned IDX_FIELD_W = TRK_TAG_W - 1;
  localparam int unsigned OLD_BIT = TRK_TAG_W - 2;
  localparam int unsigned AES_BITS = BLOCKS_PER_LINE + 1;
  localparam logic [AES_BITS-1:0] AES_ALL = '1;

  typedef logic [TRK_TAG_W-1:0] tag_t;

  function automatic tag_t make_tag(input logic is_write, input logic [IDX_FIELD_W-1:0] index);
    return {is_write, index};
  endfunction

  // Work on the old line of a partial write carries a flag above the index
  function automatic tag_t make_wr_tag(input logic old, input logic [WR_IDX_W-1:0] index);
    tag_t tag;
    tag = make_tag(1'b1, IDX_FIELD_W'(index));
    tag[OLD_BIT] = old;
    return tag;
  endfunction

  // AES results are GCM big-endian, buffers keep line byte order
  function automatic block_t block_to_lanes(input block_t block);
    block_t lanes;
    for (int b = 0; b < 16; b++) begin
      lanes[8*b+:8] = block[127-8*b-:8];
    end
    return lanes;
  endfunction

  // Oldest entry of a set. Every entry is tested against the age matrix at
  // once, so the pick has no search along the entries.
  function automatic logic [RD_IDX_W:0] rd_pick(
      input logic [READ_ENTRIES-1:0] vec, input logic [READ_ENTRIES-1:0][READ_ENTRIES-1:0] older);
    logic [RD_IDX_W-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < READ_ENTRIES; k++) begin
      index |= (vec[k] && ((vec & older[k]) == '0)) ? RD_IDX_W'(k) : '0;
    end
    return {vec != '0, index};
  endfunction

  function automatic logic [WR_IDX_W:0] wr_pick(
      input logic [WRITE_ENTRIES-1:0] vec,
      input logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] older);
    logic [WR_IDX_W-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < WRITE_ENTRIES; k++) begin
      index |= (vec[k] && ((vec & older[k]) == '0)) ? WR_IDX_W'(k) : '0;
    end
    return {vec != '0, index};
  endfunction

  // Lowest free entry
  function automatic logic [RD_IDX_W-1:0] rd_free(input logic [READ_ENTRIES-1:0] valid);
    logic [RD_IDX_W-1:0] index;
    index = '0;
    for (int k = READ_ENTRIES - 1; k >= 0; k--) begin
      if (!valid[k]) index = RD_IDX_W'(k);
    end
    return index;
  endfunction

  function automatic logic [WR_IDX_W-1:0] wr_free(input logic [WRITE_ENTRIES-1:0] valid);
    logic [WR_IDX_W-1:0] index;
    index = '0;
    for (int k = WRITE_ENTRIES - 1; k >= 0; k--) begin
      if (!valid[k]) index = WR_IDX_W'(k);
    end
    return index;
  endfunction

  // -------------------------------------------------------------------------
  // Entries
  // -------------------------------------------------------------------------

  logic rd_alloc_fire;
  logic wr_alloc_fire;
  logic rd_rsp_fire;
  logic wr_rsp_fire;
  logic [WRITE_ENTRIES-1:0] rd_alloc_dep;
  logic [READ_ENTRIES-1:0] wr_alloc_dep_rd;
  logic [WRITE_ENTRIES-1:0] wr_alloc_dep_wr;
  logic cq_space;

  logic [RD_IDX_W-1:0] rd_tail;
  logic [RD_IDX_W-1:0] rd_free_idx;
  logic [READ_ENTRIES-1:0][READ_ENTRIES-1:0] rd_older;
  logic [READ_ENTRIES-1:0][ID_W-1:0] rd_id;
  logic [READ_ENTRIES-1:0] rd_last;
  logic [READ_ENTRIES-1:0][READ_ENTRIES-1:0] rd_same_id;
  logic [READ_ENTRIES-1:0] rd_valid;
  trk_cls_e [READ_ENTRIES-1:0] rd_cls;
  line_addr_t [READ_ENTRIES-1:0] rd_line_addr;
  page_idx_t [READ_ENTRIES-1:0] rd_page;
  logic [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] rd_line;
  key_id_t [READ_ENTRIES-1:0] rd_key;
  trk_ctr_state_e [READ_ENTRIES-1:0] rd_cs;
  major_t [READ_ENTRIES-1:0] rd_major;
  minor_t [READ_ENTRIES-1:0] rd_minor;
  axi_resp_e [READ_ENTRIES-1:0] rd_resp;
  logic [READ_ENTRIES-1:0] rd_aes_want;
  logic [READ_ENTRIES-1:0] rd_dn_want;
  logic [READ_ENTRIES-1:0] rd_mac_want;
  logic [READ_ENTRIES-1:0] rd_gh_want;
  logic [READ_ENTRIES-1:0] rd_prot;
  logic [READ_ENTRIES-1:0] rd_settled;
  logic [READ_ENTRIES-1:0] rd_done;
  logic [READ_ENTRIES-1:0] rd_clear;
  logic gh_tag_fail;

  logic [WR_IDX_W-1:0] wr_tail;
  logic [WR_IDX_W-1:0] wr_free_idx;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] wr_older;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] wr_same_id;
  logic [WRITE_ENTRIES-1:0] wr_valid;
  trk_cls_e [WRITE_ENTRIES-1:0] wr_cls;
  line_addr_t [WRITE_ENTRIES-1:0] wr_line_addr;
  page_idx_t [WRITE_ENTRIES-1:0] wr_page;
  logic [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] wr_line;
  key_id_t [WRITE_ENTRIES-1:0] wr_key;
  logic [WRITE_ENTRIES-1:0][LINE_BYTES-1:0] wr_strb;
  trk_ctr_state_e [WRITE_ENTRIES-1:0] wr_cs;
  logic [WRITE_ENTRIES-1:0] wr_ovf;
  major_t [WRITE_ENTRIES-1:0] wr_major;
  minor_t [WRITE_ENTRIES-1:0] wr_minor;
  mac_t [WRITE_ENTRIES-1:0] wr_tag;
  logic [WRITE_ENTRIES-1:0] wr_staged;
  axi_resp_e [WRITE_ENTRIES-1:0] wr_resp;
  logic [WRITE_ENTRIES-1:0] wr_aes_want;
  logic [WRITE_ENTRIES-1:0] wr_stage_want;
  logic [WRITE_ENTRIES-1:0] wr_mac_want;
  logic [WRITE_ENTRIES-1:0] wr_partial;
  major_t [WRITE_ENTRIES-1:0] wr_old_major;
  minor_t [WRITE_ENTRIES-1:0] wr_old_minor;
  logic [WRITE_ENTRIES-1:0] wr_old_aes_want;
  logic [WRITE_ENTRIES-1:0] wr_old_dn_want;
  logic [WRITE_ENTRIES-1:0] wr_old_mac_want;
  logic [WRITE_ENTRIES-1:0] wr_old_gh_want;
  logic wr_tag_fail;
  logic mac_wr_fatal;
  line_addr_t mac_wr_fatal_addr;
  logic [WRITE_ENTRIES-1:0] wr_prot;
  logic [WRITE_ENTRIES-1:0] wr_written;
  logic [WRITE_ENTRIES-1:0] wr_done;
  logic [WRITE_ENTRIES-1:0] wr_clear;
  logic dn_wr_fatal;
  line_addr_t dn_wr_fatal_addr;

  logic ctr_load;
  logic ctr_load_retry;
  tag_t ctr_load_tag;

  // Issue choices, declared ahead of the entries that see them
  logic [RD_IDX_W:0] rd_aes_pick;
  logic [WR_IDX_W:0] wr_aes_pick;
  logic aes_take_rd;
  logic aes_take_wr;
  logic aes_take_old;
  logic [AES_LANES-1:0] aes_fire;
  logic [AES_LANES-1:0] aes_rsp_write;
  logic [RD_IDX_W:0] rd_dn_pick;
  logic dn_take_rd;
  logic [WR_IDX_W:0] old_dn_pick;
  logic dn_take_old;
  logic [RD_IDX_W:0] rd_mac_pick;
  logic [WR_IDX_W:0] wr_mac_pick;
  logic mac_take_rd;
  logic mac_take_wr;
  logic mac_take_old;
  logic mac_fire;
  mac_req_t mac_req_r;
  logic [RD_IDX_W:0] rd_gh_pick;
  logic gh_rd_issue;
  logic [WR_IDX_W:0] old_gh_pick;
  logic gh_old_issue;
  logic [WR_IDX_W:0] wr_stage_pick;
  logic st_issue;
  logic st_gh_take;
  logic st_dn_take;
  logic [WR_IDX_W-1:0] st_idx_r;

  ume_tracker_reads #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_reads (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(rd_alloc_fire),
      .i_alloc_idx(rd_tail),
      .i_alloc_op(i_rd_alloc),
      .i_alloc_id(i_rd_alloc_id),
      .i_alloc_last(i_rd_alloc_last),
      .i_alloc_dep(rd_alloc_dep),
      .i_wr_clear(wr_clear),
      .i_free(rd_rsp_fire),
      .i_free_idx(rd_free_idx),
      .i_ctr_sent(ctr_load && !ctr_load_tag[TRK_TAG_W-1]),
      .i_ctr_retry(ctr_load_retry),
      .i_ctr_idx(RD_IDX_W'(ctr_load_tag)),
      .i_aes_sent(aes_take_rd),
      .i_aes_idx(rd_aes_pick[RD_IDX_W-1:0]),
      .i_dn_sent(dn_take_rd),
      .i_dn_idx(rd_dn_pick[RD_IDX_W-1:0]),
      .i_mac_sent(mac_take_rd),
      .i_mac_idx(rd_mac_pick[RD_IDX_W-1:0]),
      .i_gh_sent(gh_rd_issue),
      .i_gh_idx(rd_gh_pick[RD_IDX_W-1:0]),
      .i_ctr_rsp_valid(i_ctr_rsp_valid && !i_ctr_rsp.tag[TRK_TAG_W-1]),
      .i_ctr_rsp(i_ctr_rsp),
      .i_aes_fire(aes_fire & ~aes_rsp_write),
      .i_aes_rsp(i_aes_rsp),
      .i_dn_rsp_valid(i_dn_rsp_valid && !i_dn_rsp.write && !i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_dn_rsp(i_dn_rsp),
      .i_mac_rsp_valid(i_mac_rsp_valid && (i_mac_rsp.src == MAC_SRC_TRACKER) &&
                       !i_mac_rsp.tag[TRK_TAG_W-1]),
      .i_mac_rsp(i_mac_rsp),
      .i_gh_rsp_valid(i_gh_rsp_valid && !i_gh_rsp.job[TRK_TAG_W-1]),
      .i_gh_rsp(i_gh_rsp),
      .o_tag_fail(gh_tag_fail),
      .o_valid(rd_valid),
      .o_cls(rd_cls),
      .o_line_addr(rd_line_addr),
      .o_page(rd_page),
      .o_line(rd_line),
      .o_key(rd_key),
      .o_cs(rd_cs),
      .o_major(rd_major),
      .o_minor(rd_minor),
      .o_resp(rd_resp),
      .o_id(rd_id),
      .o_last(rd_last),
      .o_same_id(rd_same_id),
      .o_aes_want(rd_aes_want),
      .o_dn_want(rd_dn_want),
      .o_mac_want(rd_mac_want),
      .o_gh_want(rd_gh_want),
      .o_prot(rd_prot),
      .o_settled(rd_settled),
      .o_done(rd_done),
      .o_clear(rd_clear)
  );

  ume_tracker_writes #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_writes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_locked       (i_locked),
      .i_alloc        (wr_alloc_fire),
      .i_alloc_idx    (wr_tail),
      .i_alloc_op     (i_wr_alloc),
      .i_alloc_id     (i_wr_alloc_id),
      .i_alloc_strb   (i_wr_strb),
      .i_alloc_dep_rd (wr_alloc_dep_rd),
      .i_alloc_dep_wr (wr_alloc_dep_wr),
      .i_rd_clear     (rd_clear),
      .i_free         (wr_rsp_fire),
      .i_free_idx     (wr_free_idx),
      .i_ctr_sent     (ctr_load && ctr_load_tag[TRK_TAG_W-1]),
      .i_ctr_retry    (ctr_load_retry),
      .i_ctr_idx      (WR_IDX_W'(ctr_load_tag)),
      .i_aes_sent     (aes_take_wr),
      .i_aes_old      (aes_take_old),
      .i_aes_idx      (wr_aes_pick[WR_IDX_W-1:0]),
      .i_staged       (st_issue),
      .i_staged_idx   (wr_stage_pick[WR_IDX_W-1:0]),
      .i_gh_sent      (st_gh_take),
      .i_dn_sent      (st_dn_take),
      .i_stage_idx    (st_idx_r),
      .i_mac_sent     (mac_take_wr && !mac_take_old),
      .i_mac_idx      (wr_mac_pick[WR_IDX_W-1:0]),
      .i_mac_taken    (mac_fire && mac_req_r.write),
      .i_mac_taken_idx(WR_IDX_W'(mac_req_r.tag)),
      .i_old_dn_sent  (dn_take_old),
      .i_old_dn_idx   (old_dn_pick[WR_IDX_W-1:0]),
      .i_old_mac_sent (mac_take_old),
      .i_old_mac_idx  (wr_mac_pick[WR_IDX_W-1:0]),
      .i_old_gh_sent  (gh_old_issue),
      .i_old_gh_idx   (old_gh_pick[WR_IDX_W-1:0]),
      .i_ctr_rsp_valid(i_ctr_rsp_valid && i_ctr_rsp.tag[TRK_TAG_W-1]),
      .i_ctr_rsp      (i_ctr_rsp),
      .i_aes_fire     (aes_fire & aes_rsp_write),
      .i_aes_rsp      (i_aes_rsp),
      .i_dn_rsp_valid (i_dn_rsp_valid && i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_dn_rsp       (i_dn_rsp),
      .i_gh_rsp_valid (i_gh_rsp_valid && i_gh_rsp.job[TRK_TAG_W-1]),
      .i_gh_rsp       (i_gh_rsp),
      .i_mac_rsp_valid(i_mac_rsp_valid && (i_mac_rsp.src == MAC_SRC_TRACKER) &&
                       i_mac_rsp.tag[TRK_TAG_W-1] && i_mac_rsp.tag[OLD_BIT]),
      .i_mac_rsp      (i_mac_rsp),
      .o_tag_fail     (wr_tag_fail),
      .o_fatal        (dn_wr_fatal),
      .o_fatal_addr   (dn_wr_fatal_addr),
      .o_mac_fatal    (mac_wr_fatal),
      .o_mac_fatal_addr(mac_wr_fatal_addr),
      .o_valid        (wr_valid),
      .o_cls          (wr_cls),
      .o_line_addr    (wr_line_addr),
      .o_page         (wr_page),
      .o_line         (wr_line),
      .o_key          (wr_key),
      .o_strb         (wr_strb),
      .o_cs           (wr_cs),
      .o_overflow     (wr_ovf),
      .o_major        (wr_major),
      .o_minor        (wr_minor),
      .o_partial      (wr_partial),
      .o_old_major    (wr_old_major),
      .o_old_minor    (wr_old_minor),
      .o_tag          (wr_tag),
      .o_staged       (wr_staged),
      .o_resp         (wr_resp),
      .o_same_id      (wr_same_id),
      .o_aes_want     (wr_aes_want),
      .o_stage_want   (wr_stage_want),
      .o_mac_want     (wr_mac_want),
      .o_old_aes_want (wr_old_aes_want),
      .o_old_dn_want  (wr_old_dn_want),
      .o_old_mac_want (wr_old_mac_want),
      .o_old_gh_want  (wr_old_gh_want),
      .o_prot         (wr_prot),
      .o_written      (wr_written),
      .o_done         (wr_done),
      .o_clear        (wr_clear)
  );

  // -------------------------------------------------------------------------
  // Counter requests in allocation order
  // -------------------------------------------------------------------------

  ume_tracker_ctr #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES),
      .QUEUE_DEPTH  (CTR_QUEUE_DEPTH),
      .RETRY_DELAY  (RETRY_DELAY)
  ) u_ctr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_wr     (wr_alloc_fire && (i_wr_alloc.cls == TRK_PROT)),
      .i_push_wr_idx (wr_tail),
      .i_push_rd     (rd_alloc_fire && (i_rd_alloc.cls == TRK_PROT)),
      .i_push_rd_idx (rd_tail),
      .o_space       (cq_space),
      .i_rd_valid    (rd_valid),
      .i_rd_page     (rd_page),
      .i_rd_line     (rd_line),
      .i_rd_key      (rd_key),
      .i_rd_cs       (rd_cs),
      .i_wr_valid    (wr_valid),
      .i_wr_page     (wr_page),
      .i_wr_line     (wr_line),
      .i_wr_key      (wr_key),
      .i_wr_cs       (wr_cs),
      .i_reenc_active(i_reenc_active),
      .i_reenc_page  (i_reenc_page),
      .o_sent        (ctr_load),
      .o_sent_retry  (ctr_load_retry),
      .o_sent_tag    (ctr_load_tag),
      .o_req_valid   (o_ctr_req_valid),
      .i_req_ready   (i_ctr_req_ready),
      .o_req         (o_ctr_req),
      .i_rsp_valid   (i_ctr_rsp_valid),
      .i_rsp         (i_ctr_rsp)
  );

  assign o_ctr_rsp_ready = 1'b1;
  assign o_refuse_valid = i_ctr_rsp_valid && (i_ctr_rsp.status == CTR_ST_KEY_MISMATCH);
  assign o_refuse_reason = REFUSE_KEY_MISMATCH;

  // -------------------------------------------------------------------------
  // Allocation and same-line hazards
  // -------------------------------------------------------------------------

  // Take the lowest free entry, and keep the age of every entry
  assign rd_tail = rd_free(rd_valid);
  assign wr_tail = wr_free(wr_valid);
  assign o_rd_alloc_idx = rd_tail;
  assign o_wr_alloc_idx = wr_tail;
  assign o_rd_alloc_ready = !(&rd_valid) && cq_space;
  assign o_wr_alloc_ready = !(&wr_valid) && cq_space;

  ume_tracker_age #(
      .ENTRIES(READ_ENTRIES)
  ) u_rd_age (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (rd_alloc_fire),
      .i_alloc_idx(rd_tail),
      .i_valid    (rd_valid),
      .o_older    (rd_older)
  );

  ume_tracker_age #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_wr_age (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (wr_alloc_fire),
      .i_alloc_idx(wr_tail),
      .i_valid    (wr_valid),
      .o_older    (wr_older)
  );
  assign rd_alloc_fire = i_rd_alloc_valid && o_rd_alloc_ready;
  assign wr_alloc_fire = i_wr_alloc_valid && o_wr_alloc_ready;

  // Wait for every older operation on the line. A write allocated in the
  // same cycle counts as older than the read.
  always_comb begin
    rd_alloc_dep = '0;
    wr_alloc_dep_rd = '0;
    wr_alloc_dep_wr = '0;
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      if (!wr_clear[w] && (wr_line_addr[w] == i_rd_alloc.line_addr)) begin
        rd_alloc_dep[w] = 1'b1;
      end
      if (!wr_clear[w] && (wr_line_addr[w] == i_wr_alloc.line_addr)) begin
        wr_alloc_dep_wr[w] = 1'b1;
      end
    end
    if (wr_alloc_fire && (i_wr_alloc.cls != TRK_REFUSED) &&
        (i_wr_alloc.line_addr == i_rd_alloc.line_addr)) begin
      rd_alloc_dep[wr_tail] = 1'b1;
    end
    for (int r = 0; r < READ_ENTRIES; r++) begin
      if (!rd_clear[r] && (rd_line_addr[r] == i_wr_alloc.line_addr)) begin
        wr_alloc_dep_rd[r] = 1'b1;
      end
    end
    if (i_rd_alloc.cls == TRK_REFUSED) begin
      rd_alloc_dep = '0;
    end
    if (i_wr_alloc.cls == TRK_REFUSED) begin
      wr_alloc_dep_rd = '0;
      wr_alloc_dep_wr = '0;
    end
  end

  // -------------------------------------------------------------------------
  // AES pads and tag masks
  // -------------------------------------------------------------------------

  logic aes_valid_r;
  aes_req_t aes_req_r;
  logic aes_free;
  logic aes_turn_wr_r;
  logic aes_pick_valid_r;
  logic aes_pick_write_r;
  logic aes_pick_old_r;
  logic [IDX_FIELD_W-1:0] aes_pick_idx_r;
  logic aes_load;
  logic aes_pick_free;

  // Pick in one cycle and build the request in the next, as for MAC requests
  assign rd_aes_pick = rd_pick(rd_aes_want, rd_older);
  assign wr_aes_pick = wr_pick(wr_aes_want | wr_old_aes_want, wr_older);
  assign aes_free = !aes_valid_r || i_aes_req_ready;
  assign aes_load = aes_pick_valid_r && aes_free;
  assign aes_pick_free = !aes_pick_valid_r || aes_load;
  assign aes_take_wr = aes_pick_free && wr_aes_pick[WR_IDX_W] &&
      (aes_turn_wr_r || !rd_aes_pick[RD_IDX_W]);
  assign aes_take_rd = aes_pick_free && rd_aes_pick[RD_IDX_W] && !aes_take_wr;

  // The old counter's blocks go first, because the check waits for them
  assign aes_take_old = wr_old_aes_want[wr_aes_pick[WR_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aes_pick_valid_r <= 1'b0;
      aes_valid_r <= 1'b0;
      aes_turn_wr_r <= 1'b0;
    end else begin
      if (aes_take_rd || aes_take_wr) begin
        aes_pick_valid_r <= 1'b1;
        aes_turn_wr_r <= aes_take_rd;
      end else if (aes_load) begin
        aes_pick_valid_r <= 1'b0;
      end
      if (aes_load) begin
        aes_valid_r <= 1'b1;
      end else if (i_aes_req_ready) begin
        aes_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aes_take_wr) begin
      aes_pick_write_r <= 1'b1;
      aes_pick_old_r <= aes_take_old;
      aes_pick_idx_r <= IDX_FIELD_W'(wr_aes_pick[WR_IDX_W-1:0]);
    end else if (aes_take_rd) begin
      aes_pick_write_r <= 1'b0;
      aes_pick_old_r <= 1'b0;
      aes_pick_idx_r <= IDX_FIELD_W'(rd_aes_pick[RD_IDX_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aes_load) begin
      aes_req_r.job <= JOB_W'(make_tag(aes_pick_write_r, aes_pick_idx_r));
      if (aes_pick_write_r && aes_pick_old_r) begin
        aes_req_r.job <= JOB_W'(make_wr_tag(1'b1, WR_IDX_W'(aes_pick_idx_r)));
        aes_req_r.key <= '{tree: 1'b0, slot: wr_key[WR_IDX_W'(aes_pick_idx_r)]};
        aes_req_r.data <= {
          wr_line_addr[WR_IDX_W'(aes_pick_idx_r)],
          wr_old_major[WR_IDX_W'(aes_pick_idx_r)],
          wr_old_minor[WR_IDX_W'(aes_pick_idx_r)],
          32'd0
        };
      end else if (aes_pick_write_r) begin
        aes_req_r.key <= '{tree: 1'b0, slot: wr_key[WR_IDX_W'(aes_pick_idx_r)]};
        aes_req_r.data <= {
          wr_line_addr[WR_IDX_W'(aes_pick_idx_r)],
          wr_major[WR_IDX_W'(aes_pick_idx_r)],
          wr_minor[WR_IDX_W'(aes_pick_idx_r)],
          32'd0
        };
      end else begin
        aes_req_r.key <= '{tree: 1'b0, slot: rd_key[RD_IDX_W'(aes_pick_idx_r)]};
        aes_req_r.data <= {
          rd_line_addr[RD_IDX_W'(aes_pick_idx_r)],
          rd_major[RD_IDX_W'(aes_pick_idx_r)],
          rd_minor[RD_IDX_W'(aes_pick_idx_r)],
          32'd0
        };
      end
    end
    aes_req_r.raw  <= 1'b0;
    aes_req_r.mask <= AES_ALL;
  end

  assign o_aes_req_valid = aes_valid_r;
  assign o_aes_req = aes_req_r;

  // One pad write per bank and cycle: a lane that would hit a bank already
  // written by a lower lane in the same cycle is held for a cycle. Old and
  // new pads of a write sit in separate buffers.
  always_comb begin
    for (int l = 0; l < AES_LANES; l++) begin
      o_aes_rsp_ready[l] = 1'b1;
      for (int k = 0; k < l; k++) begin
        if (i_aes_rsp_valid[k] && (i_aes_rsp[k].counter == i_aes_rsp[l].counter) &&
            (i_aes_rsp[l].counter != 3'd1) &&
            (i_aes_rsp[k].job[TRK_TAG_W-1] == i_aes_rsp[l].job[TRK_TAG_W-1]) &&
            (!i_aes_rsp[l].job[TRK_TAG_W-1] ||
             (i_aes_rsp[k].job[OLD_BIT] == i_aes_rsp[l].job[OLD_BIT]))) begin
          o_aes_rsp_ready[l] = 1'b0;
        end
      end
      aes_fire[l] = i_aes_rsp_valid[l] && o_aes_rsp_ready[l];
      aes_rsp_write[l] = i_aes_rsp[l].job[TRK_TAG_W-1];
    end
  end

  logic [BLOCKS_PER_LINE-1:0] rpad_we;
  logic [BLOCKS_PER_LINE-1:0][RD_IDX_W-1:0] rpad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] rpad_wdata;
  logic [BLOCKS_PER_LINE-1:0] wpad_we;
  logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] wpad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] wpad_wdata;
  logic [BLOCKS_PER_LINE-1:0] opad_we;
  logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] opad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] opad_wdata;

  always_comb begin
    rpad_we = '0;
    rpad_widx = '0;
    rpad_wdata = '0;
    wpad_we = '0;
    wpad_widx = '0;
    wpad_wdata = '0;
    opad_we = '0;
    opad_widx = '0;
    opad_wdata = '0;
    for (int l = 0; l < AES_LANES; l++) begin
      for (int j = 0; j < BLOCKS_PER_LINE; j++) begin
        if (aes_fire[l] && (i_aes_rsp[l].counter == 3'(j + 2))) begin
          if (i_aes_rsp[l].job[TRK_TAG_W-1] && i_aes_rsp[l].job[OLD_BIT]) begin
            opad_we[j] = 1'b1;
            opad_widx[j] = WR_IDX_W'(i_aes_rsp[l].job);
            opad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end else if (i_aes_rsp[l].job[TRK_TAG_W-1]) begin
            wpad_we[j] = 1'b1;
            wpad_widx[j] = WR_IDX_W'(i_aes_rsp[l].job);
            wpad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end else begin
            rpad_we[j] = 1'b1;
            rpad_widx[j] = RD_IDX_W'(i_aes_rsp[l].job);
            rpad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Read line buffer use: responses first, then GHASH
  // -------------------------------------------------------------------------

  logic rsp_issue;
  logic [RD_IDX_W-1:0] rsp_idx;
  logic [READ_ENTRIES-1:0] rsp_out;
  logic [READ_ENTRIES-1:0] rsp_want;
  logic [RD_IDX_W:0] rsp_pick;
  logic [RD_IDX_W-1:0] rsp_out_idx_r;
  logic rsp_lock_r;
  logic [ID_W-1:0] rsp_lock_id_r;
  logic rsp_pending_r;
  logic rsp_hold_r;
  line_t rsp_hold_data_r;
  axi_resp_e rsp_resp_r;
  logic rsp_plain_r;
  logic rsp_zero_r;
  line_t rbuf_rdata;
  line_t rpad_rdata;
  line_t rsp_data;

  logic gh_rd_pending_r;
  logic [RD_IDX_W-1:0] gh_rd_idx_r;
  logic gh_old_pending_r;
  logic [WR_IDX_W-1:0] gh_old_idx_r;

  logic gh_valid_r;
  gh_req_t gh_req_r;

  // Answer an entry once the older entries of its ID have answered, and
  // once a burst has started, only its next line. The entry being taken
  // counts as gone, so the next one is read while it leaves.
  assign rsp_out = (rsp_pending_r || rsp_hold_r) ? (READ_ENTRIES'(1) << rsp_out_idx_r) : '0;

  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      rsp_want[e] = rd_done[e] && !rsp_out[e] && ((rd_same_id[e] & ~rsp_out) == '0) &&
          (!rsp_lock_r || (rd_id[e] == rsp_lock_id_r));
    end
  end

  // Hashing goes first on the shared read port, because every later step
  // waits for it
  assign rsp_pick = rd_pick(rsp_want, rd_older);
  assign rsp_idx = rsp_pick[RD_IDX_W-1:0];
  assign rsp_issue = rsp_pick[RD_IDX_W] && (!rsp_pending_r || i_rd_rsp_ready) && !rsp_hold_r &&
      !gh_rd_issue;
  assign rd_rsp_fire = o_rd_rsp_valid && i_rd_rsp_ready;
  assign rd_free_idx = rsp_out_idx_r;
  assign o_rd_rsp_idx = rsp_out_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_pending_r <= 1'b0;
      rsp_hold_r <= 1'b0;
      rsp_lock_r <= 1'b0;
    end else begin
      rsp_pending_r <= rsp_issue;
      if (rsp_issue) begin
        rsp_lock_r <= !rd_last[rsp_idx];
      end
      if (rsp_pending_r && !i_rd_rsp_ready) begin
        rsp_hold_r <= 1'b1;
      end else if (i_rd_rsp_ready) begin
        rsp_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_issue) begin
      rsp_out_idx_r <= rsp_idx;
      rsp_lock_id_r <= rd_id[rsp_idx];
      rsp_resp_r  <= rd_resp[rsp_idx];
      rsp_plain_r <= (rd_cls[rsp_idx] == TRK_PROT);
      rsp_zero_r  <= (rd_resp[rsp_idx] != RESP_OKAY);
    end
    if (rsp_pending_r && !i_rd_rsp_ready) begin
      rsp_hold_data_r <= rsp_data;
    end
  end

  assign rsp_data = rsp_zero_r ? '0 : (rbuf_rdata ^ (rsp_plain_r ? rpad_rdata : '0));
  assign o_rd_rsp_valid = rsp_pending_r || rsp_hold_r;
  assign o_rd_rsp_data = rsp_hold_r ? rsp_hold_data_r : rsp_data;
  assign o_rd_rsp_resp = rsp_resp_r;

  // Hash a protected line once both beats, the tag and the mask are in
  assign rd_gh_pick = rd_pick(rd_gh_want, rd_older);
  assign gh_rd_issue = rd_gh_pick[RD_IDX_W] && !gh_rd_pending_r && !gh_old_pending_r &&
      (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_rd_pending_r <= 1'b0;
    end else begin
      gh_rd_pending_r <= gh_rd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gh_rd_issue) begin
      gh_rd_idx_r <= rd_gh_pick[RD_IDX_W-1:0];
    end
  end

  // Hash the old line of a partial write when no read needs the unit
  assign old_gh_pick = wr_pick(wr_old_gh_want, wr_older);
  assign gh_old_issue = old_gh_pick[WR_IDX_W] && !gh_rd_issue && !gh_rd_pending_r &&
      !gh_old_pending_r && (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_old_pending_r <= 1'b0;
    end else begin
      gh_old_pending_r <= gh_old_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gh_old_issue) begin
      gh_old_idx_r <= old_gh_pick[WR_IDX_W-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Write encryption stage
  // -------------------------------------------------------------------------

  logic st_rd_pending_r;
  logic [WR_IDX_W-1:0] st_rd_idx_r;
  logic st_rd_first_r;
  logic st_rd_prot_r;
  logic st_rd_part_r;
  logic [LINE_BYTES-1:0] st_rd_strb_r;
  logic st_valid_r;
  line_t st_data_r;
  logic [LINE_BYTES-1:0] st_strb_r;
  logic st_need_gh_r;
  logic st_need_dn_r;
  logic st_free;
  line_t wbuf_rdata;
  line_t wpad_rdata;
  line_t obuf_rdata;
  line_t opad_rdata;
  line_t st_plain;

  // The old line buffer has one read port, and its hash goes first
  assign wr_stage_pick = wr_pick(wr_stage_want, wr_older);
  assign st_free = !st_valid_r || ((!st_need_gh_r || st_gh_take) && (!st_need_dn_r || st_dn_take));
  assign st_issue = wr_stage_pick[WR_IDX_W] && !st_rd_pending_r && st_free &&
      !(gh_old_issue && wr_partial[wr_stage_pick[WR_IDX_W-1:0]]);

  // Merge the strobed bytes onto the decrypted old line
  always_comb begin
    st_plain = wbuf_rdata;
    if (st_rd_part_r) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (!st_rd_strb_r[b]) begin
          st_plain[8*b+:8] = obuf_rdata[8*b+:8] ^ opad_rdata[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_rd_pending_r <= 1'b0;
      st_valid_r <= 1'b0;
      st_need_gh_r <= 1'b0;
      st_need_dn_r <= 1'b0;
    end else begin
      st_rd_pending_r <= st_issue;
      if (st_rd_pending_r) begin
        st_valid_r   <= 1'b1;
        st_need_gh_r <= st_rd_first_r && st_rd_prot_r;
        st_need_dn_r <= 1'b1;
      end else begin
        if (st_gh_take) begin
          st_need_gh_r <= 1'b0;
        end
        if (st_dn_take) begin
          st_need_dn_r <= 1'b0;
        end
        if (st_free) begin
          st_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_issue) begin
      st_rd_idx_r   <= wr_stage_pick[WR_IDX_W-1:0];
      st_rd_first_r <= !wr_staged[wr_stage_pick[WR_IDX_W-1:0]];
      st_rd_prot_r  <= (wr_cls[wr_stage_pick[WR_IDX_W-1:0]] == TRK_PROT);
      st_rd_part_r  <= wr_partial[wr_stage_pick[WR_IDX_W-1:0]];
      st_rd_strb_r  <= wr_strb[wr_stage_pick[WR_IDX_W-1:0]];
    end
    if (st_rd_pending_r) begin
      st_idx_r  <= st_rd_idx_r;
      st_data_r <= st_plain ^ (st_rd_prot_r ? wpad_rdata : '0);
      st_strb_r <= st_rd_prot_r ? '1 : st_rd_strb_r;
    end
  end

  // -------------------------------------------------------------------------
  // GHASH requests
  // -------------------------------------------------------------------------

  logic gh_load_rd;
  logic [RD_IDX_W-1:0] gh_rsp_idx;

  assign gh_load_rd = gh_rd_pending_r;
  assign st_gh_take = st_valid_r && st_need_gh_r && !gh_rd_pending_r && !gh_rd_issue &&
      !gh_old_pending_r && !gh_old_issue && (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_valid_r <= 1'b0;
    end else if (gh_load_rd || gh_old_pending_r || st_gh_take) begin
      gh_valid_r <= 1'b1;
    end else if (i_gh_req_ready) begin
      gh_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gh_load_rd) begin
      gh_req_r.job  <= JOB_W'(make_tag(1'b0, IDX_FIELD_W'(gh_rd_idx_r)));
      gh_req_r.key  <= '{tree: 1'b0, slot: rd_key[gh_rd_idx_r]};
      gh_req_r.data <= rbuf_rdata;
    end else if (gh_old_pending_r) begin
      gh_req_r.job  <= JOB_W'(make_wr_tag(1'b1, gh_old_idx_r));
      gh_req_r.key  <= '{tree: 1'b0, slot: wr_key[gh_old_idx_r]};
      gh_req_r.data <= obuf_rdata;
    end else if (st_gh_take) begin
      gh_req_r.job  <= JOB_W'(make_tag(1'b1, IDX_FIELD_W'(st_idx_r)));
      gh_req_r.key  <= '{tree: 1'b0, slot: wr_key[st_idx_r]};
      gh_req_r.data <= st_data_r;
    end
    gh_req_r.mode <= GH_MODE_LINE;
  end

  assign o_gh_req_valid = gh_valid_r;
  assign o_gh_req = gh_req_r;
  assign o_gh_rsp_ready = 1'b1;
  assign gh_rsp_idx = RD_IDX_W'(i_gh_rsp.job);

  // -------------------------------------------------------------------------
  // Downstream requests
  // -------------------------------------------------------------------------

  logic dn_valid_r;
  dn_req_t dn_req_r;
  logic dn_free;
  logic dn_turn_wr_r;

  // Old line reads of partial writes share the write turn
  assign rd_dn_pick = rd_pick(rd_dn_want, rd_older);
  assign old_dn_pick = wr_pick(wr_old_dn_want, wr_older);
  assign dn_free = !dn_valid_r || i_dn_req_ready;
  assign st_dn_take = dn_free && st_valid_r && st_need_dn_r && (dn_turn_wr_r || !rd_dn_pick[RD_IDX_W]);
  assign dn_take_old = dn_free && old_dn_pick[WR_IDX_W] && !(st_valid_r && st_need_dn_r) &&
      (dn_turn_wr_r || !rd_dn_pick[RD_IDX_W]);
  assign dn_take_rd = dn_free && rd_dn_pick[RD_IDX_W] && !st_dn_take && !dn_take_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_valid_r   <= 1'b0;
      dn_turn_wr_r <= 1'b0;
    end else begin
      if (st_dn_take || dn_take_old || dn_take_rd) begin
        dn_valid_r   <= 1'b1;
        dn_turn_wr_r <= dn_take_rd;
      end else if (i_dn_req_ready) begin
        dn_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_dn_take) begin
      dn_req_r.cls <= DN_DATA_WR;
      dn_req_r.tag <= JOB_W'(make_tag(1'b1, IDX_FIELD_W'(st_idx_r)));
      dn_req_r.line_addr <= wr_line_addr[st_idx_r];
      dn_req_r.data <= st_data_r;
      dn_req_r.strb <= st_strb_r;
    end else if (dn_take_old) begin
      dn_req_r.cls <= DN_DATA_RD;
      dn_req_r.tag <= JOB_W'(make_wr_tag(1'b1, old_dn_pick[WR_IDX_W-1:0]));
      dn_req_r.line_addr <= wr_line_addr[old_dn_pick[WR_IDX_W-1:0]];
      dn_req_r.data <= '0;
      dn_req_r.strb <= '0;
    end else if (dn_take_rd) begin
      dn_req_r.cls <= DN_DATA_RD;
      dn_req_r.tag <= JOB_W'(make_tag(1'b0, IDX_FIELD_W'(rd_dn_pick[RD_IDX_W-1:0])));
      dn_req_r.line_addr <= rd_line_addr[rd_dn_pick[RD_IDX_W-1:0]];
      dn_req_r.data <= '0;
      dn_req_r.strb <= '0;
    end
  end

  assign o_dn_req_valid = dn_valid_r;
  assign o_dn_req = dn_req_r;

  // -------------------------------------------------------------------------
  // MAC requests
  // -------------------------------------------------------------------------

  logic mac_valid_r;
  logic mac_free;
  logic mac_turn_wr_r;
  logic mac_pick_valid_r;
  logic mac_pick_write_r;
  logic mac_pick_old_r;
  logic [IDX_FIELD_W-1:0] mac_pick_idx_r;
  logic mac_load;
  logic mac_pick_free;

  // Pick an entry one cycle and read its fields the next, because the
  // ring search and the entry mux do not fit in one cycle together.
  // The entry is marked sent when picked, so it is not picked twice.
  assign rd_mac_pick = rd_pick(rd_mac_want, rd_older);
  assign wr_mac_pick = wr_pick(wr_mac_want | wr_old_mac_want, wr_older);
  assign mac_free = !mac_valid_r || i_mac_req_ready;
  assign mac_load = mac_pick_valid_r && mac_free;
  assign mac_pick_free = !mac_pick_valid_r || mac_load;
  assign mac_take_wr = mac_pick_free && wr_mac_pick[WR_IDX_W] &&
      (mac_turn_wr_r || !rd_mac_pick[RD_IDX_W]);
  assign mac_take_rd = mac_pick_free && rd_mac_pick[RD_IDX_W] && !mac_take_wr;
  assign mac_take_old = mac_take_wr && wr_old_mac_want[wr_mac_pick[WR_IDX_W-1:0]];
  assign mac_fire = mac_valid_r && i_mac_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_pick_valid_r <= 1'b0;
      mac_valid_r <= 1'b0;
      mac_turn_wr_r <= 1'b0;
    end else begin
      if (mac_take_rd || mac_take_wr) begin
        mac_pick_valid_r <= 1'b1;
        mac_turn_wr_r <= mac_take_rd;
      end else if (mac_load) begin
        mac_pick_valid_r <= 1'b0;
      end
      if (mac_load) begin
        mac_valid_r <= 1'b1;
      end else if (i_mac_req_ready) begin
        mac_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mac_take_wr) begin
      mac_pick_write_r <= 1'b1;
      mac_pick_old_r <= mac_take_old;
      mac_pick_idx_r <= IDX_FIELD_W'(wr_mac_pick[WR_IDX_W-1:0]);
    end else if (mac_take_rd) begin
      mac_pick_write_r <= 1'b0;
      mac_pick_old_r <= 1'b0;
      mac_pick_idx_r <= IDX_FIELD_W'(rd_mac_pick[RD_IDX_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mac_load) begin
      mac_req_r.tag <= make_tag(mac_pick_write_r, mac_pick_idx_r);
      mac_req_r.write <= mac_pick_write_r && !mac_pick_old_r;
      if (mac_pick_write_r && mac_pick_old_r) begin
        mac_req_r.tag  <= make_wr_tag(1'b1, WR_IDX_W'(mac_pick_idx_r));
        mac_req_r.line <= {wr_page[WR_IDX_W'(mac_pick_idx_r)], wr_line[WR_IDX_W'(mac_pick_idx_r)]};
        mac_req_r.mac  <= '0;
      end else if (mac_pick_write_r) begin
        mac_req_r.line <= {wr_page[WR_IDX_W'(mac_pick_idx_r)], wr_line[WR_IDX_W'(mac_pick_idx_r)]};
        mac_req_r.mac  <= wr_tag[WR_IDX_W'(mac_pick_idx_r)];
      end else begin
        mac_req_r.line <= {rd_page[RD_IDX_W'(mac_pick_idx_r)], rd_line[RD_IDX_W'(mac_pick_idx_r)]};
        mac_req_r.mac  <= '0;
      end
    end
    mac_req_r.src <= MAC_SRC_TRACKER;
  end

  assign o_mac_req_valid = mac_valid_r;
  assign o_mac_req = mac_req_r;
  assign o_mac_rsp_ready = 1'b1;

  // Writes get no answer, their request being taken is enough

  // Answer a write line once the older lines of its ID have answered
  logic [WRITE_ENTRIES-1:0] wr_rsp_want;
  logic [WR_IDX_W:0] wr_rsp_pick;

  always_comb begin
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      wr_rsp_want[e] = wr_done[e] && (wr_same_id[e] == '0);
    end
  end

  assign wr_rsp_pick = wr_pick(wr_rsp_want, wr_older);
  assign wr_free_idx = wr_rsp_pick[WR_IDX_W-1:0];
  assign wr_rsp_fire = o_wr_rsp_valid && i_wr_rsp_ready;
  assign o_wr_rsp_valid = wr_rsp_pick[WR_IDX_W];
  assign o_wr_rsp_idx = wr_rsp_pick[WR_IDX_W-1:0];
  assign o_wr_rsp_resp = wr_resp[wr_rsp_pick[WR_IDX_W-1:0]];

  // -------------------------------------------------------------------------
  // Data buffers
  // -------------------------------------------------------------------------

  ume_tracker_buffers #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_buffers (
      .i_clk       (i_clk),
      .i_rbuf_we   (i_dn_rsp_valid && !i_dn_rsp.write && !i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_rbuf_beat (i_dn_rsp.beat),
      .i_rbuf_widx (RD_IDX_W'(i_dn_rsp.tag)),
      .i_rbuf_wdata(i_dn_rsp.data),
      .i_rbuf_re   (rsp_issue || gh_rd_issue),
      .i_rbuf_ridx (gh_rd_issue ? rd_gh_pick[RD_IDX_W-1:0] : rsp_idx),
      .o_rbuf_rdata(rbuf_rdata),
      .i_rpad_we   (rpad_we),
      .i_rpad_widx (rpad_widx),
      .i_rpad_wdata(rpad_wdata),
      .i_rpad_re   (rsp_issue),
      .o_rpad_rdata(rpad_rdata),
      .i_wbuf_we   (wr_alloc_fire),
      .i_wbuf_widx (wr_tail),
      .i_wbuf_wdata(i_wr_data),
      .i_wpad_we   (wpad_we),
      .i_wpad_widx (wpad_widx),
      .i_wpad_wdata(wpad_wdata),
      .i_wbuf_re   (st_issue),
      .i_wbuf_ridx (wr_stage_pick[WR_IDX_W-1:0]),
      .o_wbuf_rdata(wbuf_rdata),
      .o_wpad_rdata(wpad_rdata),
      .i_obuf_we   (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_obuf_beat (i_dn_rsp.beat),
      .i_obuf_widx (WR_IDX_W'(i_dn_rsp.tag)),
      .i_obuf_wdata(i_dn_rsp.data),
      .i_obuf_re   (gh_old_issue || (st_issue && wr_partial[wr_stage_pick[WR_IDX_W-1:0]])),
      .i_obuf_ridx (gh_old_issue ? old_gh_pick[WR_IDX_W-1:0] : wr_stage_pick[WR_IDX_W-1:0]),
      .o_obuf_rdata(obuf_rdata),
      .i_opad_we   (opad_we),
      .i_opad_widx (opad_widx),
      .i_opad_wdata(opad_wdata),
      .i_opad_re   (st_issue && wr_partial[wr_stage_pick[WR_IDX_W-1:0]]),
      .o_opad_rdata(opad_rdata)
  );

  // -------------------------------------------------------------------------
  // Errors, key slots and re-encryption
  // -------------------------------------------------------------------------

  logic err_valid_r;
  err_evt_t err_r;
  logic tag_fail;
  line_addr_t tag_fail_addr;
  logic dn_wait_r;
  line_addr_t dn_addr_r;
  logic mac_wait_r;
  line_addr_t mac_addr_r;
  logic dn_report;
  logic mac_report;

  // A read and an old line check never get a hash in the same cycle
  assign tag_fail = gh_tag_fail || wr_tag_fail;
  assign tag_fail_addr = gh_tag_fail ? rd_line_addr[gh_rsp_idx] : wr_line_addr[WR_IDX_W'(gh_rsp_idx)];

  // Report one event a cycle: tag failures first, then downstream fatal
  // errors, then failed MAC fills. A fatal error that loses waits its turn.
  assign dn_report = !tag_fail && (dn_wait_r || dn_wr_fatal);
  assign mac_report = !tag_fail && !dn_report && (mac_wait_r || mac_wr_fatal);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      dn_wait_r   <= 1'b0;
      mac_wait_r  <= 1'b0;
    end else begin
      err_valid_r <= tag_fail || dn_report || mac_report;
      dn_wait_r   <= dn_report ? (dn_wait_r && dn_wr_fatal) : (dn_wait_r || dn_wr_fatal);
      mac_wait_r  <= mac_report ? (mac_wait_r && mac_wr_fatal) : (mac_wait_r || mac_wr_fatal);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_fail) begin
      err_r.cause <= CAUSE_DATA_TAG;
      err_r.level <= '0;
      err_r.addr  <= {tag_fail_addr, {LINE_OFS_W{1'b0}}};
    end else if (dn_report) begin
      err_r.cause <= CAUSE_DN_FATAL;
      err_r.level <= '0;
      err_r.addr  <= {dn_wait_r ? dn_addr_r : dn_wr_fatal_addr, {LINE_OFS_W{1'b0}}};
    end else if (mac_report) begin
      err_r.cause <= CAUSE_DN_FATAL;
      err_r.level <= '0;
      err_r.addr  <= {mac_wait_r ? mac_addr_r : mac_wr_fatal_addr, {LINE_OFS_W{1'b0}}};
    end
    if (dn_wr_fatal && (!dn_wait_r || dn_report)) begin
      dn_addr_r <= dn_wr_fatal_addr;
    end
    if (mac_wr_fatal && (!mac_wait_r || mac_report)) begin
      mac_addr_r <= mac_wr_fatal_addr;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Slots in use and old counter copies on the page under re-encryption
  always_comb begin
    o_slot_busy  = '0;
    o_reenc_hold = 1'b0;
    for (int e = 0; e < READ_ENTRIES; e++) begin
      if (rd_prot[e]) begin
        o_slot_busy[rd_key[e]] = 1'b1;
      end
      if (rd_prot[e] && !rd_settled[e] && (rd_page[e] == i_reenc_page) &&
          ((rd_cs[e] == TRK_CS_OK) || (rd_cs[e] == TRK_CS_SENT) || (rd_cs[e] == TRK_CS_RESENT))) begin
        o_reenc_hold = 1'b1;
      end
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      if (wr_prot[e]) begin
        o_slot_busy[wr_key[e]] = 1'b1;
      end
      if (wr_prot[e] && !wr_written[e] && !wr_ovf[e] && (wr_page[e] == i_reenc_page) &&
          ((wr_cs[e] == TRK_CS_OK) || (wr_cs[e] == TRK_CS_SENT) || (wr_cs[e] == TRK_CS_RESENT))) begin
        o_reenc_hold = 1'b1;
      end
    end
  end

  assign o_busy = (rd_valid != '0) || (wr_valid != '0);

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Outputs hold while stalled
  a_ctr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctr_req_valid && !i_ctr_req_ready |=> o_ctr_req_valid && $stable(
      o_ctr_req
  ));
  a_aes_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(
      o_aes_req
  ));
  a_gh_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gh_req_valid && !i_gh_req_ready |=> o_gh_req_valid && $stable(
      o_gh_req
  ));
  a_dn_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dn_req_valid && !i_dn_req_ready |=> o_dn_req_valid && $stable(
      o_dn_req
  ));
  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_req_valid && !i_mac_req_ready |=> o_mac_req_valid && $stable(
      o_mac_req
  ));
  a_rd_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_rsp_valid && !i_rd_rsp_ready |=> o_rd_rsp_valid && $stable(
      {o_rd_rsp_data, o_rd_rsp_resp}
  ));

  // Nothing is lost or duplicated: every completion is a complete entry with
  // nothing outstanding, and no older entry of its ID is still waiting
  a_rd_rsp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_rsp_valid |-> rd_valid[rsp_out_idx_r] && rd_done[rsp_out_idx_r] &&
          (rd_same_id[rsp_out_idx_r] == '0));
  a_wr_rsp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_rsp_valid |-> wr_valid[o_wr_rsp_idx] && wr_done[o_wr_rsp_idx]);
`endif

endmodule
