// Tracker counter requests

module ume_tracker_ctr
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    parameter int unsigned RETRY_DELAY = 16,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES),
    localparam int unsigned ENTRIES = READ_ENTRIES + WRITE_ENTRIES,
    localparam int unsigned IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocations, writes older in a shared cycle
    input logic                i_rd_alloc,
    input logic [RD_IDX_W-1:0] i_rd_alloc_idx,
    input logic                i_wr_alloc,
    input logic [WR_IDX_W-1:0] i_wr_alloc_idx,

    // Read entries, each with the older writes to its line
    input logic           [READ_ENTRIES-1:0]                     i_rd_valid,
    input page_idx_t      [READ_ENTRIES-1:0]                     i_rd_page,
    input logic           [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_rd_line,
    input key_id_t        [READ_ENTRIES-1:0]                     i_rd_key,
    input trk_ctr_state_e [READ_ENTRIES-1:0]                     i_rd_cs,
    input logic           [READ_ENTRIES-1:0][ WRITE_ENTRIES-1:0] i_rd_dep,
    input logic           [READ_ENTRIES-1:0][  READ_ENTRIES-1:0] i_rd_older,

    // Write entries, each with the older reads and writes to its line
    input logic           [WRITE_ENTRIES-1:0]                     i_wr_valid,
    input page_idx_t      [WRITE_ENTRIES-1:0]                     i_wr_page,
    input logic           [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_wr_line,
    input key_id_t        [WRITE_ENTRIES-1:0]                     i_wr_key,
    input trk_ctr_state_e [WRITE_ENTRIES-1:0]                     i_wr_cs,
    input logic           [WRITE_ENTRIES-1:0]                     i_wr_data_in,
    input logic           [WRITE_ENTRIES-1:0][  READ_ENTRIES-1:0] i_wr_dep_rd,
    input logic           [WRITE_ENTRIES-1:0][ WRITE_ENTRIES-1:0] i_wr_dep_wr,
    input logic           [WRITE_ENTRIES-1:0][ WRITE_ENTRIES-1:0] i_wr_older,

    // Page under re-encryption and region under initialization
    input  logic                          i_reenc_active,
    input  page_idx_t                     i_reenc_page,
    input  logic                          i_init_active,
    input  page_idx_t                     i_init_page,
    input  logic      [  WIN_PAGES_W-1:0] i_init_pages,
    output logic      [ READ_ENTRIES-1:0] o_rd_init_wait,
    output logic      [WRITE_ENTRIES-1:0] o_wr_init_wait,

    // Request sent, or write refused, this cycle
    output logic                 o_sent,
    output logic                 o_sent_retry,
    output logic [TRK_TAG_W-1:0] o_sent_tag,
    output logic                 o_refuse,
    output logic [ WR_IDX_W-1:0] o_refuse_idx,

    // Counter cache
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output ctr_req_t o_req,
    input  logic     i_rsp_valid,
    input  ctr_rsp_t i_rsp
);

  localparam int unsigned RETRY_W = $clog2(RETRY_DELAY + 1);
  localparam int unsigned WR_BASE = READ_ENTRIES;

  typedef logic [TRK_TAG_W-1:0] tag_t;

  function automatic logic waits_for_answer(input trk_ctr_state_e cs);
    return (cs == TRK_CS_QUEUED) || (cs == TRK_CS_SENT) || (cs == TRK_CS_RETRY) ||
        (cs == TRK_CS_RESENT);
  endfunction

  function automatic logic in_region(input page_idx_t page, input page_idx_t first,
                                     input logic [WIN_PAGES_W:0] last);
    return (page >= first) && ((WIN_PAGES_W + 1)'(page) < last);
  endfunction

  function automatic tag_t tag_of(input logic [IDX_W-1:0] index);
    if (index >= IDX_W'(WR_BASE)) begin
      return {1'b1, (TRK_TAG_W - 1)'(index - IDX_W'(WR_BASE))};
    end
    return {1'b0, (TRK_TAG_W - 1)'(index)};
  endfunction

  function automatic logic [IDX_W-1:0] index_of(input tag_t tag);
    if (tag[TRK_TAG_W-1]) begin
      return IDX_W'(WR_BASE) + IDX_W'(WR_IDX_W'(tag));
    end
    return IDX_W'(RD_IDX_W'(tag));
  endfunction

  // -------------------------------------------------------------------------
  // Entry state in one index space, reads first
  // -------------------------------------------------------------------------

  logic [ENTRIES-1:0] valid;
  page_idx_t [ENTRIES-1:0] page;
  trk_ctr_state_e [ENTRIES-1:0] cs;
  logic [READ_ENTRIES-1:0] rd_pending;
  logic [WRITE_ENTRIES-1:0] wr_pending;
  logic [ENTRIES-1:0] chain_clear;
  logic [ENTRIES-1:0] has_data;

  always_comb begin
    for (int r = 0; r < READ_ENTRIES; r++) begin
      valid[r] = i_rd_valid[r];
      page[r] = i_rd_page[r];
      cs[r] = i_rd_cs[r];
      has_data[r] = 1'b1;
      rd_pending[r] = i_rd_valid[r] && waits_for_answer(i_rd_cs[r]);
    end
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      valid[WR_BASE+w] = i_wr_valid[w];
      page[WR_BASE+w] = i_wr_page[w];
      cs[WR_BASE+w] = i_wr_cs[w];
      has_data[WR_BASE+w] = i_wr_data_in[w];
      wr_pending[w] = i_wr_valid[w] && waits_for_answer(i_wr_cs[w]);
    end
  end

  // Chain each entry behind the older entries of its line. A read waits for
  // the older writes and a write for every older entry, until each has its
  // answer, so reads after reads still go in parallel.
  always_comb begin
    for (int r = 0; r < READ_ENTRIES; r++) begin
      chain_clear[r] = (i_rd_dep[r] & wr_pending) == '0;
    end
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      chain_clear[WR_BASE+w] = ((i_wr_dep_rd[w] & rd_pending) == '0) &&
          ((i_wr_dep_wr[w] & wr_pending) == '0);
    end
  end

  // -------------------------------------------------------------------------
  // Ready entries, registered ahead of the pick
  // -------------------------------------------------------------------------

  logic [ENTRIES-1:0] on_reenc;
  logic [ENTRIES-1:0] fresh_ready_r;
  logic [ENTRIES-1:0] retry_ready_r;
  logic [READ_ENTRIES-1:0] rd_in_region_r;
  logic [WRITE_ENTRIES-1:0] in_region_r;
  logic [WRITE_ENTRIES-1:0] pass_r;
  logic region_seen_r;
  page_idx_t region_first_r;
  logic [WIN_PAGES_W:0] region_end_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      on_reenc[e] = i_reenc_active && (page[e] == i_reenc_page);
    end
  end

  // Keep entries on the page under re-encryption back, because the counter
  // cache would only answer them busy. A write waits for its beats.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_ready_r <= '0;
      retry_ready_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        fresh_ready_r[e] <= valid[e] && (cs[e] == TRK_CS_QUEUED) && has_data[e] &&
            chain_clear[e] && !on_reenc[e];
        retry_ready_r[e] <= valid[e] && (cs[e] == TRK_CS_RETRY) && !on_reenc[e];
      end
    end
  end

  // Register the bounds of the region, which are set a cycle before the
  // command becomes active and hold while it runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_first_r <= '0;
      region_end_r   <= '0;
    end else begin
      region_first_r <= i_init_page;
      region_end_r   <= (WIN_PAGES_W + 1)'(i_init_page) + (WIN_PAGES_W + 1)'(i_init_pages);
    end
  end

  // Place the entries in the region under initialization. An entry taken in
  // this cycle still shows its old page, so it waits a cycle for its place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_in_region_r <= '0;
      in_region_r <= '0;
    end else begin
      for (int r = 0; r < READ_ENTRIES; r++) begin
        rd_in_region_r[r] <= i_init_active && in_region(i_rd_page[r], region_first_r, region_end_r)
            && !(i_rd_alloc && (i_rd_alloc_idx == RD_IDX_W'(r)));
      end
      for (int w = 0; w < WRITE_ENTRIES; w++) begin
        in_region_r[w] <= i_init_active && in_region(i_wr_page[w], region_first_r, region_end_r) &&
            !(i_wr_alloc && (i_wr_alloc_idx == WR_IDX_W'(w)));
      end
    end
  end

  // Let the writes whose data is in by the first cycle of the command send
  // their increments, and refuse the others of the region
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_seen_r <= 1'b0;
      pass_r <= '0;
    end else begin
      region_seen_r <= i_init_active;
      for (int w = 0; w < WRITE_ENTRIES; w++) begin
        if (!i_init_active || (i_wr_alloc && (i_wr_alloc_idx == WR_IDX_W'(w)))) begin
          pass_r[w] <= 1'b0;
        end else if (!region_seen_r) begin
          pass_r[w] <= i_wr_valid[w] && i_wr_data_in[w];
        end
      end
    end
  end

  // Entries of the region that the command waits for
  always_comb begin
    for (int r = 0; r < READ_ENTRIES; r++) begin
      o_rd_init_wait[r] = rd_in_region_r[r] && i_rd_valid[r] && (i_rd_cs[r] != TRK_CS_NONE);
    end
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      o_wr_init_wait[w] = in_region_r[w] && i_wr_valid[w] &&
          ((i_wr_cs[w] == TRK_CS_SENT) || (i_wr_cs[w] == TRK_CS_RETRY) ||
           (i_wr_cs[w] == TRK_CS_RESENT) || (i_wr_cs[w] == TRK_CS_OK) ||
           ((i_wr_cs[w] == TRK_CS_QUEUED) && pass_r[w]));
    end
  end

  // -------------------------------------------------------------------------
  // Ages: allocation order, and the order of busy answers for retries
  // -------------------------------------------------------------------------

  // Reads allocated after each write, so that the two age matrices give one
  // order over every entry
  logic [READ_ENTRIES-1:0][WRITE_ENTRIES-1:0] rd_after_wr_r;

  for (genvar r = 0; r < READ_ENTRIES; r++) begin : g_cross
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_after_wr_r[r] <= '0;
      end else if (i_rd_alloc && (i_rd_alloc_idx == RD_IDX_W'(r))) begin
        rd_after_wr_r[r] <= i_wr_valid | (i_wr_alloc ? (WRITE_ENTRIES'(1) << i_wr_alloc_idx) : '0);
      end else if (i_wr_alloc && rd_after_wr_r[r][i_wr_alloc_idx]) begin
        rd_after_wr_r[r][i_wr_alloc_idx] <= 1'b0;
      end
    end
  end

  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  always_comb begin
    for (int r = 0; r < READ_ENTRIES; r++) begin
      older[r] = {rd_after_wr_r[r], i_rd_older[r]};
    end
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      older[WR_BASE+w][ENTRIES-1:WR_BASE] = i_wr_older[w];
      for (int r = 0; r < READ_ENTRIES; r++) begin
        older[WR_BASE+w][r] = !rd_after_wr_r[r][w];
      end
    end
  end

  // Busy answers rank the retries in the order the counter cache owes them.
  // Rank a busy answer one cycle late, from registers, because the answer
  // arrives late in the cycle. Its entry cannot retry before its rank row is
  // written, since its ready bit is registered too.
  logic [ENTRIES-1:0] retrying;
  logic retry_out_r;
  tag_t retry_tag_r;
  logic rsp_retry;
  logic rank_push_r;
  logic [IDX_W-1:0] rank_idx_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] rank_older;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retrying[e] = valid[e] && ((cs[e] == TRK_CS_RETRY) || (cs[e] == TRK_CS_RESENT));
    end
  end

  // The only answer to a retry is the one to the retry that is out
  assign rsp_retry = i_rsp_valid && retry_out_r && (i_rsp.tag == retry_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_push_r <= 1'b0;
      rank_idx_r  <= '0;
    end else begin
      rank_push_r <= i_rsp_valid && (i_rsp.status == CTR_ST_BUSY) && !rsp_retry;
      rank_idx_r  <= index_of(i_rsp.tag);
    end
  end

  ume_tracker_age #(
      .ENTRIES(ENTRIES)
  ) u_rank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (rank_push_r),
      .i_alloc_idx(rank_idx_r),
      .i_valid    (retrying),
      .o_older    (rank_older)
  );

  // -------------------------------------------------------------------------
  // Pick: the first owed retry, else the oldest ready entry
  // -------------------------------------------------------------------------

  logic [ENTRIES-1:0] region;
  logic [ENTRIES-1:0] fresh_want;
  logic [ENTRIES-1:0] retry_want;
  logic fresh_any;
  logic retry_any;
  logic [IDX_W-1:0] fresh_idx;
  logic [IDX_W-1:0] retry_idx;
  logic [RETRY_W-1:0] retry_wait_r;
  logic retry_go;
  logic req_valid_r;
  ctr_req_t req_r;

  // Drop entries whose state moved on since their ready bit was taken, and
  // writes into a region under initialization, which are refused instead
  always_comb begin
    region = '0;
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      region[WR_BASE+w] = in_region_r[w] && !pass_r[w];
    end
    for (int e = 0; e < ENTRIES; e++) begin
      fresh_want[e] = fresh_ready_r[e] && valid[e] && (cs[e] == TRK_CS_QUEUED) && !region[e];
      retry_want[e] = retry_ready_r[e] && valid[e] && (cs[e] == TRK_CS_RETRY);
    end
  end

  ume_tracker_pick #(
      .ENTRIES(ENTRIES)
  ) u_fresh_pick (
      .i_want (fresh_want),
      .i_older(older),
      .o_valid(fresh_any),
      .o_idx  (fresh_idx)
  );

  ume_tracker_pick #(
      .ENTRIES(ENTRIES)
  ) u_retry_pick (
      .i_want (retry_want),
      .i_older(rank_older),
      .o_valid(retry_any),
      .o_idx  (retry_idx)
  );

  // Only one retry is out at a time, and it waits a while after busy
  assign retry_go = retry_any && !retry_out_r && (retry_wait_r == '0);

  always_comb begin
    o_sent = 1'b0;
    o_sent_retry = 1'b0;
    o_sent_tag = tag_of(retry_go ? retry_idx : fresh_idx);
    if (!req_valid_r || i_req_ready) begin
      o_sent = retry_go || fresh_any;
      o_sent_retry = retry_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (o_sent) begin
      req_valid_r <= 1'b1;
    end else if (i_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  // Build both candidate requests ahead of the choice, which comes late
  function automatic ctr_req_t request_of(
      input logic [IDX_W-1:0] index, input page_idx_t [READ_ENTRIES-1:0] rd_page,
      input logic [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] rd_line,
      input key_id_t [READ_ENTRIES-1:0] rd_key, input page_idx_t [WRITE_ENTRIES-1:0] wr_page,
      input logic [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] wr_line,
      input key_id_t [WRITE_ENTRIES-1:0] wr_key);
    ctr_req_t req;
    tag_t tag;
    tag = tag_of(index);
    req.tag = tag;
    if (tag[TRK_TAG_W-1]) begin
      req.op = CTR_OP_INC;
      req.page = wr_page[WR_IDX_W'(tag)];
      req.line = wr_line[WR_IDX_W'(tag)];
      req.key_id = wr_key[WR_IDX_W'(tag)];
    end else begin
      req.op = CTR_OP_READ;
      req.page = rd_page[RD_IDX_W'(tag)];
      req.line = rd_line[RD_IDX_W'(tag)];
      req.key_id = rd_key[RD_IDX_W'(tag)];
    end
    return req;
  endfunction

  ctr_req_t retry_req;
  ctr_req_t fresh_req;

  assign retry_req = request_of(
      retry_idx, i_rd_page, i_rd_line, i_rd_key, i_wr_page, i_wr_line, i_wr_key
  );
  assign fresh_req = request_of(
      fresh_idx, i_rd_page, i_rd_line, i_rd_key, i_wr_page, i_wr_line, i_wr_key
  );

  always_ff @(posedge i_clk) begin
    if (o_sent) begin
      req_r <= retry_go ? retry_req : fresh_req;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Track the retry that is out, and space the next one after busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_out_r <= 1'b0;
    end else if (o_sent_retry) begin
      retry_out_r <= 1'b1;
    end else if (rsp_retry) begin
      retry_out_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_tag_r <= '0;
    end else if (o_sent_retry) begin
      retry_tag_r <= o_sent_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_wait_r <= '0;
    end else if (i_rsp_valid && (i_rsp.status == CTR_ST_BUSY)) begin
      retry_wait_r <= RETRY_W'(RETRY_DELAY);
    end else if (retry_wait_r != '0) begin
      retry_wait_r <= retry_wait_r - 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Refuse writes into a region under initialization
  // -------------------------------------------------------------------------

  // Refuse only writes that have not sent their increment, oldest first and
  // one a cycle, so that each refusal is counted once. A cycle with a counter
  // answer leaves the refusal port to that answer.
  logic [WRITE_ENTRIES-1:0] refuse_want;
  logic refuse_any;

  always_comb begin
    for (int w = 0; w < WRITE_ENTRIES; w++) begin
      refuse_want[w] = in_region_r[w] && !pass_r[w] && i_wr_valid[w] &&
          (i_wr_cs[w] == TRK_CS_QUEUED);
    end
  end

  ume_tracker_pick #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_refuse_pick (
      .i_want (refuse_want),
      .i_older(i_wr_older),
      .o_valid(refuse_any),
      .o_idx  (o_refuse_idx)
  );

  assign o_refuse = refuse_any && !i_rsp_valid;

  logic unused_rsp;
  assign unused_rsp = ^{i_rsp.major, i_rsp.major_old, i_rsp.minor_old, i_rsp.minor_new,
                        i_rsp.overflow};

`ifndef SYNTHESIS
  a_region_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_active |-> (region_first_r == i_init_page) &&
      (region_end_r == (WIN_PAGES_W + 1)'(i_init_page) + (WIN_PAGES_W + 1)'(i_init_pages)));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_sent_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sent && !o_sent_retry |-> cs[index_of(
      o_sent_tag
  )] == TRK_CS_QUEUED);
  a_sent_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sent_retry |-> cs[index_of(
      o_sent_tag
  )] == TRK_CS_RETRY);
  a_sent_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sent && !o_sent_retry |-> chain_clear[index_of(
      o_sent_tag
  )]);
  a_sent_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sent |-> has_data[index_of(
      o_sent_tag
  )]);
  a_no_send_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sent && !o_sent_retry |-> !region[index_of(
      o_sent_tag
  )]);
  a_retry_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid |-> rsp_retry == (cs[index_of(
      i_rsp.tag
  )] == TRK_CS_RESENT));
  a_one_retry_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sent_retry |-> !retry_out_r);
  a_refuse_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refuse |-> i_wr_valid[o_refuse_idx] && (i_wr_cs[o_refuse_idx] == TRK_CS_QUEUED));
  a_refuse_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refuse && o_sent |-> o_sent_tag != {1'b1, (TRK_TAG_W - 1)'(o_refuse_idx)});
`endif

endmodule
