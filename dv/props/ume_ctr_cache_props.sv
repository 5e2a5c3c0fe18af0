// Counter cache properties

module ume_ctr_cache_props
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_req_valid,
    input logic o_req_ready,
    input ctr_req_t i_req,
    input logic o_rsp_valid,
    input logic i_rsp_ready,
    input ctr_rsp_t o_rsp,

    input logic o_reenc_valid,
    input logic i_reenc_ready,
    input reenc_req_t o_reenc,
    input logic o_hwm_valid,
    input major_t o_hwm_major,

    input logic i_inv_valid,
    input logic o_inv_ready,
    input page_idx_t i_inv_first_page,
    input logic [WIN_PAGES_W-1:0] i_inv_pages,

    input logic i_edge_valid,
    input logic o_edge_ready,
    input ctr_edge_t i_edge,
    input logic o_edge_done,
    input logic o_edge_fail
);

  localparam int unsigned TAGS = 2 ** TRK_TAG_W;
  localparam int unsigned COUNTER_W = MAJOR_W + MINOR_W;

  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [PAGE_IDX_W+LINE_IN_PAGE_W-1:0] line_key_t;

  logic rsp_fire;
  logic rsp_ok;
  ctr_req_t open_req_r[TAGS];
  logic hwm_seen_r;
  major_t hwm_r;
  major_t hwm_now;

  // Last counter assigned to each line, and to every line of a page by an overflow
  counter_t line_last[line_key_t];
  counter_t page_floor[page_idx_t];

  assign rsp_fire = o_rsp_valid && i_rsp_ready;
  assign rsp_ok = rsp_fire && (o_rsp.status == CTR_ST_OK);
  assign hwm_now = (o_hwm_valid && (!hwm_seen_r || o_hwm_major > hwm_r)) ? o_hwm_major : hwm_r;

  function automatic logic last_of(input ctr_req_t req, output counter_t value);
    line_key_t key;
    logic known;
    key = {req.page, req.line};
    known = 1'b0;
    value = '0;
    if (line_last.exists(key)) begin
      known = 1'b1;
      value = line_last[key];
    end
    if (page_floor.exists(req.page) && (!known || page_floor[req.page] > value)) begin
      known = 1'b1;
      value = page_floor[req.page];
    end
    return known;
  endfunction

  // Compare each answer with the last counter of its line
  logic rsp_known;
  counter_t rsp_last;
  counter_t rsp_counter;
  ctr_req_t rsp_req;

  assign rsp_req = open_req_r[o_rsp.tag];
  assign rsp_counter = {o_rsp.major, o_rsp.minor_new};

  always_comb begin
    rsp_known = last_of(rsp_req, rsp_last);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_last.delete();
      page_floor.delete();
      hwm_seen_r <= 1'b0;
    end else begin
      if (i_req_valid && o_req_ready) begin
        open_req_r[i_req.tag] <= i_req;
      end
      if (rsp_ok) begin
        line_last[{rsp_req.page, rsp_req.line}] = rsp_counter;
        if (rsp_req.op == CTR_OP_INC && o_rsp.overflow) begin
          page_floor[rsp_req.page] = rsp_counter;
        end
      end
      if (o_hwm_valid) begin
        hwm_seen_r <= 1'b1;
        hwm_r <= hwm_now;
      end

      // Forget an edge page that initialization rewrites
      if (i_edge_valid && o_edge_ready) begin
        foreach (line_last[key]) begin
          if (key[PAGE_IDX_W+LINE_IN_PAGE_W-1:LINE_IN_PAGE_W] == i_edge.page) begin
            line_last.delete(key);
          end
        end
        if (page_floor.exists(i_edge.page)) begin
          page_floor.delete(i_edge.page);
        end
      end

      // Forget a region that is invalidated for initialization
      if (i_inv_valid && o_inv_ready) begin
        foreach (line_last[key]) begin
          if (key[PAGE_IDX_W+LINE_IN_PAGE_W-1:LINE_IN_PAGE_W] >= i_inv_first_page &&
              WIN_PAGES_W'(key[PAGE_IDX_W+LINE_IN_PAGE_W-1:LINE_IN_PAGE_W] - i_inv_first_page) < i_inv_pages) begin
            line_last.delete(key);
          end
        end
        foreach (page_floor[page]) begin
          if (page >= i_inv_first_page && WIN_PAGES_W'(page - i_inv_first_page) < i_inv_pages) begin
            page_floor.delete(page);
          end
        end
      end
    end
  end

  // Answer only open tags, each once, and every edge request once
  logic [TAGS-1:0] open_r;
  logic edge_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_open_r <= 1'b0;
    end else if (i_edge_valid && o_edge_ready) begin
      edge_open_r <= 1'b1;
    end else if (o_edge_done) begin
      edge_open_r <= 1'b0;
    end
  end

  a_edge_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edge_done |-> edge_open_r)
  else $error("counter cache props: edge answer with no open edge request");

  a_edge_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_open_r |-> !o_edge_ready)
  else $error("counter cache props: second edge request taken while one is open");

  a_edge_fail_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edge_fail |-> o_edge_done)
  else $error("counter cache props: edge failure without its answer");

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      if (rsp_fire) begin
        open_r[o_rsp.tag] <= 1'b0;
      end
      if (i_req_valid && o_req_ready) begin
        open_r[i_req.tag] <= 1'b1;
      end
    end
  end

  a_rsp_tag_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> open_r[o_rsp.tag])
  else $error("counter cache props: answer for a tag with no open request");

  // Counters handed out by increments only rise
  a_inc_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok && rsp_req.op == CTR_OP_INC && rsp_known |-> rsp_counter > rsp_last)
  else $error("counter cache props: increment did not raise the counter of its line");

  // A minor steps by one, and an overflow, at the minor limit or with every
  // extension entry taken, bumps the major and clears the minor
  a_inc_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok && rsp_req.op == CTR_OP_INC
      |-> (o_rsp.overflow ? (o_rsp.minor_new == '0)
                          : (o_rsp.minor_old != '1 && o_rsp.minor_new == o_rsp.minor_old + 1'b1)))
  else $error("counter cache props: increment stepped the minor wrongly");

  // Only an overflow moves the major, and by one
  a_major_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok |-> o_rsp.major == (o_rsp.overflow ? o_rsp.major_old + 1'b1 : o_rsp.major_old))
  else $error("counter cache props: answer moved the major wrongly");

  a_inc_from_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok && rsp_req.op == CTR_OP_INC && rsp_known
      |-> {o_rsp.major_old, o_rsp.minor_old} == rsp_last)
  else $error("counter cache props: increment did not start from the last counter");

  // A read sees the last counter of its line
  a_read_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok && rsp_req.op == CTR_OP_READ && rsp_known |-> rsp_counter == rsp_last)
  else $error("counter cache props: read returned a counter other than the last");

  // Re-encryption gets the next major, with every field known
  a_reenc_major :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reenc_valid |-> o_reenc.new_major == o_reenc.old_major + 1'b1)
  else $error("counter cache props: re-encryption major is not the next one");

  a_reenc_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reenc_valid |-> !$isunknown(o_reenc))
  else $error("counter cache props: re-encryption request with unknown bits");

  // The high-water mark covers every major an overflow hands out
  a_hwm_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_ok && rsp_req.op == CTR_OP_INC && o_rsp.overflow
      |-> (hwm_seen_r || o_hwm_valid) && o_rsp.major <= hwm_now)
  else $error("counter cache props: overflow major above the high-water mark");

endmodule

bind ume_ctr_cache ume_ctr_cache_props u_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_req_valid     (i_req_valid),
    .o_req_ready     (o_req_ready),
    .i_req           (i_req),
    .o_rsp_valid     (o_rsp_valid),
    .i_rsp_ready     (i_rsp_ready),
    .o_rsp           (o_rsp),
    .o_reenc_valid   (o_reenc_valid),
    .i_reenc_ready   (i_reenc_ready),
    .o_reenc         (o_reenc),
    .o_hwm_valid     (o_hwm_valid),
    .o_hwm_major     (o_hwm_major),
    .i_inv_valid     (i_inv_valid),
    .o_inv_ready     (o_inv_ready),
    .i_inv_first_page(i_inv_first_page),
    .i_inv_pages     (i_inv_pages),
    .i_edge_valid    (i_edge_valid),
    .o_edge_ready    (o_edge_ready),
    .i_edge          (i_edge),
    .o_edge_done     (o_edge_done),
    .o_edge_fail     (o_edge_fail)
);
