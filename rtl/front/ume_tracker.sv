// Request tracker

module ume_tracker
  import ume_pkg::*;
  import ume_tracker_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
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
    output logic                        o_rd_all_held,
    input  trk_alloc_t                  i_rd_alloc,
    input  logic       [      ID_W-1:0] i_rd_alloc_id,
    input  logic                        i_rd_alloc_last,
    output logic       [  RD_IDX_W-1:0] o_rd_alloc_idx,
    input  logic                        i_wr_alloc_valid,
    output logic                        o_wr_alloc_ready,
    input  trk_alloc_t                  i_wr_alloc,
    input  logic       [      ID_W-1:0] i_wr_alloc_id,
    output logic       [  WR_IDX_W-1:0] o_wr_alloc_idx,
    input  logic                        i_wr_data_valid,
    input  logic       [  WR_IDX_W-1:0] i_wr_data_idx,
    input  line_t                       i_wr_data,
    input  logic       [LINE_BYTES-1:0] i_wr_strb,

    // Completions, in allocation order per ID
    output logic                     o_rd_rsp_valid,
    input  logic                     i_rd_rsp_ready,
    output logic      [RD_IDX_W-1:0] o_rd_rsp_idx,
    output line_t                    o_rd_rsp_data,
    output axi_resp_e                o_rd_rsp_resp,
    output logic                     o_wr_rsp_valid,
    input  logic                     i_wr_rsp_ready,
    output logic      [WR_IDX_W-1:0] o_wr_rsp_idx,
    output axi_resp_e                o_wr_rsp_resp,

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

    // Downstream arbiters, one request port per channel
    input  chan_setting_t                i_chan,
    output logic          [CHANNELS-1:0] o_dn_req_valid,
    input  logic          [CHANNELS-1:0] i_dn_req_ready,
    output dn_req_t       [CHANNELS-1:0] o_dn_req,
    input  logic                         i_dn_rsp_valid,
    input  dn_rsp_t                      i_dn_rsp,
    input  logic                         i_dn_rd_valid,
    input  dn_rsp_t                      i_dn_rd,

    // Errors, key slots and re-encryption
    output logic                     o_err_valid,
    output err_evt_t                 o_err,
    output logic                     o_refuse_valid,
    output refuse_e                  o_refuse_reason,
    output logic      [NUM_KEYS-1:0] o_slot_busy,
    input  logic                     i_reenc_active,
    input  page_idx_t                i_reenc_page,
    output logic                     o_reenc_hold,

    // Region under initialization, and the entries its drain waits for
    input  logic                          i_init_active,
    input  page_idx_t                     i_init_page,
    input  logic      [  WIN_PAGES_W-1:0] i_init_pages,
    output logic      [ READ_ENTRIES-1:0] o_rd_init_wait,
    output logic      [WRITE_ENTRIES-1:0] o_wr_init_wait,
    output logic                          o_busy
);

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
  logic [READ_ENTRIES-1:0][WRITE_ENTRIES-1:0] rd_dep;
  logic [READ_ENTRIES-1:0] rd_chan_r;
  logic two_r;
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
  logic [WRITE_ENTRIES-1:0] wr_data_in;
  logic [WRITE_ENTRIES-1:0][READ_ENTRIES-1:0] wr_dep_rd;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] wr_dep_wr;
  logic [WRITE_ENTRIES-1:0] wr_chan_r;
  logic dn_wr_fatal;
  line_addr_t dn_wr_fatal_addr;

  logic ctr_load;
  logic ctr_load_retry;
  tag_t ctr_load_tag;
  logic ctr_refuse;
  logic [WR_IDX_W-1:0] ctr_refuse_idx;

  // Issue choices, declared ahead of the entries that see them
  logic [RD_IDX_W-1:0] rd_aes_idx;
  logic [WR_IDX_W-1:0] wr_aes_idx;
  logic aes_take_rd;
  logic aes_take_wr;
  logic aes_take_old;
  logic [AES_LANES-1:0] aes_fire;
  logic [AES_LANES-1:0] aes_rsp_write;
  logic [CHANNELS-1:0][RD_IDX_W-1:0] rd_dn_idx;
  logic [CHANNELS-1:0] dn_take_rd;
  logic [CHANNELS-1:0][WR_IDX_W-1:0] old_dn_idx;
  logic [CHANNELS-1:0] dn_take_old;
  logic [RD_IDX_W-1:0] rd_mac_idx;
  logic [WR_IDX_W-1:0] wr_mac_idx;
  logic mac_take_rd;
  logic mac_take_wr;
  logic mac_take_old;
  logic mac_write_taken;
  logic [WR_IDX_W-1:0] mac_write_taken_idx;
  logic [RD_IDX_W-1:0] rd_gh_idx;
  logic gh_rd_issue;
  logic [WR_IDX_W-1:0] old_gh_idx;
  logic gh_old_issue;
  logic [WR_IDX_W-1:0] stage_idx;
  logic st_issue;
  logic st_gh_take;
  logic st_dn_take;
  logic st_unstage;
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
      .i_aes_idx(rd_aes_idx),
      .i_dn_sent(dn_take_rd),
      .i_dn_idx(rd_dn_idx),
      .i_mac_sent(mac_take_rd),
      .i_mac_idx(rd_mac_idx),
      .i_gh_sent(gh_rd_issue),
      .i_gh_idx(rd_gh_idx),
      .i_ctr_rsp_valid(i_ctr_rsp_valid && !i_ctr_rsp.tag[TRK_TAG_W-1]),
      .i_ctr_rsp(i_ctr_rsp),
      .i_aes_fire(aes_fire & ~aes_rsp_write),
      .i_aes_rsp(i_aes_rsp),
      .i_dn_rsp_valid(i_dn_rsp_valid && !i_dn_rsp.write && !i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_dn_rsp(i_dn_rsp),
      .i_dn_rd_valid(i_dn_rd_valid),
      .i_dn_rd(i_dn_rd),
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
      .o_clear(rd_clear),
      .o_dep(rd_dep)
  );

  ume_tracker_writes #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_writes (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_locked(i_locked),
      .i_alloc(wr_alloc_fire),
      .i_alloc_idx(wr_tail),
      .i_alloc_op(i_wr_alloc),
      .i_alloc_id(i_wr_alloc_id),
      .i_alloc_dep_rd(wr_alloc_dep_rd),
      .i_alloc_dep_wr(wr_alloc_dep_wr),
      .i_rd_clear(rd_clear),
      .i_free(wr_rsp_fire),
      .i_free_idx(wr_free_idx),
      .i_data(i_wr_data_valid),
      .i_data_idx(i_wr_data_idx),
      .i_data_strb(i_wr_strb),
      .i_ctr_sent(ctr_load && ctr_load_tag[TRK_TAG_W-1]),
      .i_ctr_retry(ctr_load_retry),
      .i_ctr_idx(WR_IDX_W'(ctr_load_tag)),
      .i_ctr_refuse(ctr_refuse),
      .i_ctr_refuse_idx(ctr_refuse_idx),
      .i_aes_sent(aes_take_wr),
      .i_aes_old(aes_take_old),
      .i_aes_idx(wr_aes_idx),
      .i_staged(st_issue),
      .i_staged_idx(stage_idx),
      .i_gh_sent(st_gh_take),
      .i_dn_sent(st_dn_take),
      .i_unstage(st_unstage),
      .i_stage_idx(st_idx_r),
      .i_mac_sent(mac_take_wr && !mac_take_old),
      .i_mac_idx(wr_mac_idx),
      .i_mac_taken(mac_write_taken),
      .i_mac_taken_idx(mac_write_taken_idx),
      .i_old_dn_sent(dn_take_old),
      .i_old_dn_idx(old_dn_idx),
      .i_old_mac_sent(mac_take_old),
      .i_old_mac_idx(wr_mac_idx),
      .i_old_gh_sent(gh_old_issue),
      .i_old_gh_idx(old_gh_idx),
      .i_ctr_rsp_valid(i_ctr_rsp_valid && i_ctr_rsp.tag[TRK_TAG_W-1]),
      .i_ctr_rsp(i_ctr_rsp),
      .i_aes_fire(aes_fire & aes_rsp_write),
      .i_aes_rsp(i_aes_rsp),
      .i_dn_rsp_valid(i_dn_rsp_valid && i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_dn_rsp(i_dn_rsp),
      .i_gh_rsp_valid(i_gh_rsp_valid && i_gh_rsp.job[TRK_TAG_W-1]),
      .i_gh_rsp(i_gh_rsp),
      .i_mac_rsp_valid(i_mac_rsp_valid && (i_mac_rsp.src == MAC_SRC_TRACKER) &&
                       i_mac_rsp.tag[TRK_TAG_W-1] && i_mac_rsp.tag[OLD_BIT]),
      .i_mac_rsp(i_mac_rsp),
      .o_tag_fail(wr_tag_fail),
      .o_fatal(dn_wr_fatal),
      .o_fatal_addr(dn_wr_fatal_addr),
      .o_mac_fatal(mac_wr_fatal),
      .o_mac_fatal_addr(mac_wr_fatal_addr),
      .o_valid(wr_valid),
      .o_cls(wr_cls),
      .o_line_addr(wr_line_addr),
      .o_page(wr_page),
      .o_line(wr_line),
      .o_key(wr_key),
      .o_strb(wr_strb),
      .o_cs(wr_cs),
      .o_overflow(wr_ovf),
      .o_major(wr_major),
      .o_minor(wr_minor),
      .o_partial(wr_partial),
      .o_old_major(wr_old_major),
      .o_old_minor(wr_old_minor),
      .o_tag(wr_tag),
      .o_staged(wr_staged),
      .o_resp(wr_resp),
      .o_same_id(wr_same_id),
      .o_data_in(wr_data_in),
      .o_dep_rd(wr_dep_rd),
      .o_dep_wr(wr_dep_wr),
      .o_aes_want(wr_aes_want),
      .o_stage_want(wr_stage_want),
      .o_mac_want(wr_mac_want),
      .o_old_aes_want(wr_old_aes_want),
      .o_old_dn_want(wr_old_dn_want),
      .o_old_mac_want(wr_old_mac_want),
      .o_old_gh_want(wr_old_gh_want),
      .o_prot(wr_prot),
      .o_written(wr_written),
      .o_done(wr_done),
      .o_clear(wr_clear)
  );

  // -------------------------------------------------------------------------
  // Counter requests, each sent from its own entry
  // -------------------------------------------------------------------------

  ume_tracker_ctr #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES),
      .RETRY_DELAY  (RETRY_DELAY)
  ) u_ctr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_alloc    (rd_alloc_fire),
      .i_rd_alloc_idx(rd_tail),
      .i_wr_alloc    (wr_alloc_fire),
      .i_wr_alloc_idx(wr_tail),
      .i_rd_valid    (rd_valid),
      .i_rd_page     (rd_page),
      .i_rd_line     (rd_line),
      .i_rd_key      (rd_key),
      .i_rd_cs       (rd_cs),
      .i_rd_dep      (rd_dep),
      .i_rd_older    (rd_older),
      .i_wr_valid    (wr_valid),
      .i_wr_page     (wr_page),
      .i_wr_line     (wr_line),
      .i_wr_key      (wr_key),
      .i_wr_cs       (wr_cs),
      .i_wr_data_in  (wr_data_in),
      .i_wr_dep_rd   (wr_dep_rd),
      .i_wr_dep_wr   (wr_dep_wr),
      .i_wr_older    (wr_older),
      .i_reenc_active(i_reenc_active),
      .i_reenc_page  (i_reenc_page),
      .i_init_active (i_init_active),
      .i_init_page   (i_init_page),
      .i_init_pages  (i_init_pages),
      .o_rd_init_wait(o_rd_init_wait),
      .o_wr_init_wait(o_wr_init_wait),
      .o_sent        (ctr_load),
      .o_sent_retry  (ctr_load_retry),
      .o_sent_tag    (ctr_load_tag),
      .o_refuse      (ctr_refuse),
      .o_refuse_idx  (ctr_refuse_idx),
      .o_req_valid   (o_ctr_req_valid),
      .i_req_ready   (i_ctr_req_ready),
      .o_req         (o_ctr_req),
      .i_rsp_valid   (i_ctr_rsp_valid),
      .i_rsp         (i_ctr_rsp)
  );

  assign o_ctr_rsp_ready = 1'b1;
  // Report refusals a cycle late, from registers, for the statistics. A
  // write refused for initialization never shares a cycle with an answer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_refuse_valid  <= 1'b0;
      o_refuse_reason <= REFUSE_NONE;
    end else begin
      o_refuse_valid  <= ctr_refuse ||
          (i_ctr_rsp_valid && (i_ctr_rsp.status == CTR_ST_KEY_MISMATCH));
      o_refuse_reason <= ctr_refuse ? REFUSE_INIT : REFUSE_KEY_MISMATCH;
    end
  end

  // -------------------------------------------------------------------------
  // Allocation and same-line hazards
  // -------------------------------------------------------------------------

  // Take the lowest free entry, and keep the age of every entry
  assign rd_tail = rd_free(rd_valid);
  assign wr_tail = wr_free(wr_valid);
  assign o_rd_alloc_idx = rd_tail;
  assign o_wr_alloc_idx = wr_tail;
  assign o_rd_alloc_ready = !(&rd_valid);
  assign o_wr_alloc_ready = !(&wr_valid);

  // Flag read entries that all wait for write data not yet in. A refused or
  // failed write is clear and holds no read.
  logic [READ_ENTRIES-1:0] rd_wait_data;

  always_comb begin
    for (int r = 0; r < READ_ENTRIES; r++) begin
      rd_wait_data[r] = rd_valid[r] && ((rd_dep[r] & ~wr_data_in & ~wr_clear) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_all_held <= 1'b0;
    end else begin
      o_rd_all_held <= &rd_wait_data;
    end
  end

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

  // Keep the channel of every entry. The setting only changes under reset.
  // The stage sees the mode from a flop of its own, which follows the setting
  // in reset too, so no port path reaches its pick.
  always_ff @(posedge i_clk) begin
    two_r <= i_chan.two;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_chan_r <= '0;
      wr_chan_r <= '0;
    end else begin
      if (rd_alloc_fire) begin
        rd_chan_r[rd_tail] <= line_channel(i_rd_alloc.line_addr, i_chan);
      end
      if (wr_alloc_fire) begin
        wr_chan_r[wr_tail] <= line_channel(i_wr_alloc.line_addr, i_chan);
      end
    end
  end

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

  logic [BLOCKS_PER_LINE-1:0] rpad_we;
  logic [BLOCKS_PER_LINE-1:0][RD_IDX_W-1:0] rpad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] rpad_wdata;
  logic [BLOCKS_PER_LINE-1:0] wpad_we;
  logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] wpad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] wpad_wdata;
  logic [BLOCKS_PER_LINE-1:0] opad_we;
  logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] opad_widx;
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] opad_wdata;

  ume_tracker_pads #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_pads (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_want      (rd_aes_want),
      .i_wr_want      (wr_aes_want),
      .i_wr_old_want  (wr_old_aes_want),
      .i_rd_older     (rd_older),
      .i_wr_older     (wr_older),
      .i_rd_key       (rd_key),
      .i_rd_line_addr (rd_line_addr),
      .i_rd_major     (rd_major),
      .i_rd_minor     (rd_minor),
      .i_wr_key       (wr_key),
      .i_wr_line_addr (wr_line_addr),
      .i_wr_major     (wr_major),
      .i_wr_minor     (wr_minor),
      .i_wr_old_major (wr_old_major),
      .i_wr_old_minor (wr_old_minor),
      .o_take_rd      (aes_take_rd),
      .o_take_wr      (aes_take_wr),
      .o_take_old     (aes_take_old),
      .o_rd_idx       (rd_aes_idx),
      .o_wr_idx       (wr_aes_idx),
      .o_aes_req_valid(o_aes_req_valid),
      .i_aes_req_ready(i_aes_req_ready),
      .o_aes_req      (o_aes_req),
      .i_aes_rsp_valid(i_aes_rsp_valid),
      .o_aes_rsp_ready(o_aes_rsp_ready),
      .i_aes_rsp      (i_aes_rsp),
      .o_aes_fire     (aes_fire),
      .o_rpad_we      (rpad_we),
      .o_rpad_widx    (rpad_widx),
      .o_rpad_wdata   (rpad_wdata),
      .o_wpad_we      (wpad_we),
      .o_wpad_widx    (wpad_widx),
      .o_wpad_wdata   (wpad_wdata),
      .o_opad_we      (opad_we),
      .o_opad_widx    (opad_widx),
      .o_opad_wdata   (opad_wdata)
  );

  // Split AES results between read and write entries
  always_comb begin
    for (int l = 0; l < AES_LANES; l++) begin
      aes_rsp_write[l] = i_aes_rsp[l].job[TRK_TAG_W-1];
    end
  end

  // -------------------------------------------------------------------------
  // Read line buffer use: responses first, then GHASH
  // -------------------------------------------------------------------------

  logic rsp_read;
  logic [RD_IDX_W-1:0] rsp_idx;
  line_t rbuf_rdata;
  line_t rpad_rdata;

  ume_tracker_rsp #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_alloc    (rd_alloc_fire),
      .i_rd_alloc_idx(rd_tail),
      .i_rd_alloc_id (i_rd_alloc_id),
      .i_rd_done     (rd_done),
      .i_rd_same_id  (rd_same_id),
      .i_rd_older    (rd_older),
      .i_rd_id       (rd_id),
      .i_rd_last     (rd_last),
      .i_rd_cls      (rd_cls),
      .i_rd_resp     (rd_resp),
      .i_port_busy   (gh_rd_issue),
      .o_read        (rsp_read),
      .o_issue_idx   (rsp_idx),
      .i_rbuf_rdata  (rbuf_rdata),
      .i_rpad_rdata  (rpad_rdata),
      .i_wr_done     (wr_done),
      .i_wr_same_id  (wr_same_id),
      .i_wr_older    (wr_older),
      .i_wr_resp     (wr_resp),
      .o_rd_rsp_valid(o_rd_rsp_valid),
      .i_rd_rsp_ready(i_rd_rsp_ready),
      .o_rd_rsp_idx  (o_rd_rsp_idx),
      .o_rd_rsp_data (o_rd_rsp_data),
      .o_rd_rsp_resp (o_rd_rsp_resp),
      .o_wr_rsp_valid(o_wr_rsp_valid),
      .o_wr_rsp_idx  (o_wr_rsp_idx),
      .o_wr_rsp_resp (o_wr_rsp_resp)
  );

  assign rd_rsp_fire = o_rd_rsp_valid && i_rd_rsp_ready;
  assign rd_free_idx = o_rd_rsp_idx;
  assign wr_rsp_fire = o_wr_rsp_valid && i_wr_rsp_ready;
  assign wr_free_idx = o_wr_rsp_idx;

  // -------------------------------------------------------------------------
  // Hashes, merge and downstream requests
  // -------------------------------------------------------------------------

  line_t wbuf_rdata;
  line_t wpad_rdata;
  line_t obuf_rdata;
  line_t opad_rdata;

  ume_tracker_stage #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_stage (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_two           (two_r),
      .i_rd_gh_want    (rd_gh_want),
      .i_wr_old_gh_want(wr_old_gh_want),
      .i_wr_stage_want (wr_stage_want),
      .i_rd_dn_want    (rd_dn_want),
      .i_wr_old_dn_want(wr_old_dn_want),
      .i_rd_older      (rd_older),
      .i_wr_older      (wr_older),
      .i_wr_partial    (wr_partial),
      .i_wr_staged     (wr_staged),
      .i_wr_cls        (wr_cls),
      .i_wr_strb       (wr_strb),
      .i_rd_key        (rd_key),
      .i_wr_key        (wr_key),
      .i_rd_line_addr  (rd_line_addr),
      .i_wr_line_addr  (wr_line_addr),
      .i_rd_chan       (rd_chan_r),
      .i_wr_chan       (wr_chan_r),
      .i_rbuf_rdata    (rbuf_rdata),
      .i_wbuf_rdata    (wbuf_rdata),
      .i_wpad_rdata    (wpad_rdata),
      .i_obuf_rdata    (obuf_rdata),
      .i_opad_rdata    (opad_rdata),
      .o_gh_rd_issue   (gh_rd_issue),
      .o_rd_gh_idx     (rd_gh_idx),
      .o_gh_old_issue  (gh_old_issue),
      .o_old_gh_idx    (old_gh_idx),
      .o_st_issue      (st_issue),
      .o_stage_idx     (stage_idx),
      .o_st_gh_take    (st_gh_take),
      .o_st_dn_take    (st_dn_take),
      .o_st_unstage    (st_unstage),
      .o_st_idx        (st_idx_r),
      .o_dn_take_rd    (dn_take_rd),
      .o_rd_dn_idx     (rd_dn_idx),
      .o_dn_take_old   (dn_take_old),
      .o_old_dn_idx    (old_dn_idx),
      .o_gh_req_valid  (o_gh_req_valid),
      .i_gh_req_ready  (i_gh_req_ready),
      .o_gh_req        (o_gh_req),
      .o_gh_rsp_ready  (o_gh_rsp_ready),
      .o_dn_req_valid  (o_dn_req_valid),
      .i_dn_req_ready  (i_dn_req_ready),
      .o_dn_req        (o_dn_req)
  );

  logic [RD_IDX_W-1:0] gh_rsp_idx;

  assign gh_rsp_idx = RD_IDX_W'(i_gh_rsp.job);

  // -------------------------------------------------------------------------
  // MAC requests
  // -------------------------------------------------------------------------

  ume_tracker_mac #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_mac (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_want        (rd_mac_want),
      .i_wr_want        (wr_mac_want),
      .i_wr_old_want    (wr_old_mac_want),
      .i_rd_older       (rd_older),
      .i_wr_older       (wr_older),
      .i_rd_page        (rd_page),
      .i_rd_line        (rd_line),
      .i_wr_page        (wr_page),
      .i_wr_line        (wr_line),
      .i_wr_tag         (wr_tag),
      .o_take_rd        (mac_take_rd),
      .o_take_wr        (mac_take_wr),
      .o_take_old       (mac_take_old),
      .o_rd_idx         (rd_mac_idx),
      .o_wr_idx         (wr_mac_idx),
      .o_write_taken    (mac_write_taken),
      .o_write_taken_idx(mac_write_taken_idx),
      .o_mac_req_valid  (o_mac_req_valid),
      .i_mac_req_ready  (i_mac_req_ready),
      .o_mac_req        (o_mac_req)
  );

  assign o_mac_rsp_ready = 1'b1;

  // -------------------------------------------------------------------------
  // Data buffers
  // -------------------------------------------------------------------------

  ume_tracker_buffers #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_buffers (
      .i_clk        (i_clk),
      .i_rbuf_we    (i_dn_rsp_valid && !i_dn_rsp.write && !i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_rbuf_beat  (i_dn_rsp.beat),
      .i_rbuf_widx  (RD_IDX_W'(i_dn_rsp.tag)),
      .i_rbuf_wdata (i_dn_rsp.data),
      .i_rbuf2_we   (i_dn_rd_valid),
      .i_rbuf2_beat (i_dn_rd.beat),
      .i_rbuf2_widx (RD_IDX_W'(i_dn_rd.tag)),
      .i_rbuf2_wdata(i_dn_rd.data),
      .i_rbuf_re    (rsp_read || gh_rd_issue),
      .i_rbuf_ridx  (gh_rd_issue ? rd_gh_idx : rsp_idx),
      .o_rbuf_rdata (rbuf_rdata),
      .i_rpad_we    (rpad_we),
      .i_rpad_widx  (rpad_widx),
      .i_rpad_wdata (rpad_wdata),
      .i_rpad_re    (rsp_read),
      .o_rpad_rdata (rpad_rdata),
      .i_wbuf_we    (i_wr_data_valid),
      .i_wbuf_widx  (i_wr_data_idx),
      .i_wbuf_wdata (i_wr_data),
      .i_wpad_we    (wpad_we),
      .i_wpad_widx  (wpad_widx),
      .i_wpad_wdata (wpad_wdata),
      .i_wbuf_re    (st_issue),
      .i_wbuf_ridx  (stage_idx),
      .o_wbuf_rdata (wbuf_rdata),
      .o_wpad_rdata (wpad_rdata),
      .i_obuf_we    (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.tag[TRK_TAG_W-1]),
      .i_obuf_beat  (i_dn_rsp.beat),
      .i_obuf_widx  (WR_IDX_W'(i_dn_rsp.tag)),
      .i_obuf_wdata (i_dn_rsp.data),
      .i_obuf_re    (gh_old_issue || (st_issue && wr_partial[stage_idx])),
      .i_obuf_ridx  (gh_old_issue ? old_gh_idx : stage_idx),
      .o_obuf_rdata (obuf_rdata),
      .i_opad_we    (opad_we),
      .i_opad_widx  (opad_widx),
      .i_opad_wdata (opad_wdata),
      .i_opad_re    (st_issue && wr_partial[stage_idx]),
      .o_opad_rdata (opad_rdata)
  );

  // -------------------------------------------------------------------------
  // Errors, key slots and re-encryption
  // -------------------------------------------------------------------------

  logic tag_fail;
  line_addr_t tag_fail_addr;

  // A read and an old line check never get a hash in the same cycle
  assign tag_fail = gh_tag_fail || wr_tag_fail;
  assign tag_fail_addr = gh_tag_fail ? rd_line_addr[gh_rsp_idx] : wr_line_addr[WR_IDX_W'(gh_rsp_idx)];

  ume_tracker_errors u_errors (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tag_fail      (tag_fail),
      .i_tag_fail_addr (tag_fail_addr),
      .i_dn_fatal      (dn_wr_fatal),
      .i_dn_fatal_addr (dn_wr_fatal_addr),
      .i_mac_fatal     (mac_wr_fatal),
      .i_mac_fatal_addr(mac_wr_fatal_addr),
      .o_err_valid     (o_err_valid),
      .o_err           (o_err)
  );

  // Slots in use and old counter copies on the page under re-encryption.
  // Every entry with a copy of the page counts, whatever its age. An entry
  // whose request is still out is left out, because the counter cache
  // answers requests to one block in order, so an answer taken before the
  // overflow reaches its entry before the engine looks at the hold, and one
  // taken after it is busy.
  always_comb begin
    o_slot_busy  = '0;
    o_reenc_hold = 1'b0;
    for (int e = 0; e < READ_ENTRIES; e++) begin
      if (rd_prot[e]) begin
        o_slot_busy[rd_key[e]] = 1'b1;
      end
      if (rd_prot[e] && !rd_settled[e] && (rd_page[e] == i_reenc_page) && (rd_cs[e] == TRK_CS_OK)) begin
        o_reenc_hold = 1'b1;
      end
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      if (wr_prot[e]) begin
        o_slot_busy[wr_key[e]] = 1'b1;
      end
      if (wr_prot[e] && !wr_written[e] && !wr_ovf[e] && (wr_page[e] == i_reenc_page) &&
          (wr_cs[e] == TRK_CS_OK)) begin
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
  a_all_held_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_all_held |-> $past(&rd_valid));

  // Each port carries only lines of its own channel
  logic [CHANNELS-1:0] dn_line_channel;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      dn_line_channel[c] = line_channel(o_dn_req[c].line_addr, i_chan);
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    a_dn_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dn_req_valid[c] |-> dn_line_channel[c] == 1'(c));
  end
`endif

endmodule
