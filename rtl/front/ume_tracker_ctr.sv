// Tracker counter requests

module ume_tracker_ctr
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned RETRY_DELAY = 16,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // New protected entries, writes older in a shared cycle
    input  logic                i_push_wr,
    input  logic [WR_IDX_W-1:0] i_push_wr_idx,
    input  logic                i_push_rd,
    input  logic [RD_IDX_W-1:0] i_push_rd_idx,
    output logic                o_space,

    // Entry fields
    input logic           [ READ_ENTRIES-1:0]                     i_rd_valid,
    input page_idx_t      [ READ_ENTRIES-1:0]                     i_rd_page,
    input logic           [ READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_rd_line,
    input key_id_t        [ READ_ENTRIES-1:0]                     i_rd_key,
    input trk_ctr_state_e [ READ_ENTRIES-1:0]                     i_rd_cs,
    input logic           [WRITE_ENTRIES-1:0]                     i_wr_valid,
    input page_idx_t      [WRITE_ENTRIES-1:0]                     i_wr_page,
    input logic           [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_wr_line,
    input key_id_t        [WRITE_ENTRIES-1:0]                     i_wr_key,
    input trk_ctr_state_e [WRITE_ENTRIES-1:0]                     i_wr_cs,

    // Page under re-encryption
    input logic      i_reenc_active,
    input page_idx_t i_reenc_page,

    // Request sent this cycle
    output logic                 o_sent,
    output logic                 o_sent_retry,
    output logic [TRK_TAG_W-1:0] o_sent_tag,

    // Counter cache
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output ctr_req_t o_req,
    input  logic     i_rsp_valid,
    input  ctr_rsp_t i_rsp
);

  localparam int unsigned CQ_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RETRY_W = $clog2(RETRY_DELAY + 1);
  localparam int unsigned RETRY_DEPTH = 2 ** $clog2(READ_ENTRIES + WRITE_ENTRIES);

  typedef logic [TRK_TAG_W-1:0] tag_t;

  function automatic page_idx_t page_of(input tag_t tag, input page_idx_t [READ_ENTRIES-1:0] rd,
                                        input page_idx_t [WRITE_ENTRIES-1:0] wr);
    return tag[TRK_TAG_W-1] ? wr[WR_IDX_W'(tag)] : rd[RD_IDX_W'(tag)];
  endfunction

  function automatic trk_ctr_state_e state_of(input tag_t tag,
                                              input trk_ctr_state_e [READ_ENTRIES-1:0] rd,
                                              input trk_ctr_state_e [WRITE_ENTRIES-1:0] wr);
    return tag[TRK_TAG_W-1] ? wr[WR_IDX_W'(tag)] : rd[RD_IDX_W'(tag)];
  endfunction

  tag_t queue_r[QUEUE_DEPTH];
  logic [CQ_W-1:0] rd_ptr_r;
  logic [CQ_W-1:0] wr_ptr_r;
  logic [CQ_W:0] count_r;
  logic pop;
  tag_t head;
  page_idx_t head_page;
  logic blocked;

  tag_t retry_head;
  logic retry_empty;
  logic retry_push;
  logic retry_pop;
  logic [RETRY_W-1:0] retry_wait_r;
  page_idx_t retry_page;
  logic retry_go;
  trk_ctr_state_e rsp_state;

  logic req_valid_r;
  ctr_req_t req_r;

  // Queue in allocation order
  assign o_space = count_r <= (CQ_W + 1)'(QUEUE_DEPTH - 2);
  assign head = queue_r[rd_ptr_r];
  assign head_page = page_of(head, i_rd_page, i_wr_page);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + CQ_W'(i_push_wr) + CQ_W'(i_push_rd);
      rd_ptr_r <= rd_ptr_r + CQ_W'(pop);
      count_r  <= count_r + (CQ_W + 1)'(i_push_wr) + (CQ_W + 1)'(i_push_rd) - (CQ_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_wr) begin
      queue_r[wr_ptr_r] <= {1'b1, (TRK_TAG_W - 1)'(i_push_wr_idx)};
    end
    if (i_push_rd) begin
      queue_r[wr_ptr_r+CQ_W'(i_push_wr)] <= {1'b0, (TRK_TAG_W - 1)'(i_push_rd_idx)};
    end
  end

  // Hold younger requests to a page while older ones wait to retry on it,
  // so that a retry never receives a counter a younger write has moved on.
  always_comb begin
    blocked = i_reenc_active && (head_page == i_reenc_page);
    for (int e = 0; e < READ_ENTRIES; e++) begin
      if (i_rd_valid[e] && ((i_rd_cs[e] == TRK_CS_RETRY) || (i_rd_cs[e] == TRK_CS_RESENT)) &&
          (i_rd_page[e] == head_page)) begin
        blocked = 1'b1;
      end
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      if (i_wr_valid[e] && ((i_wr_cs[e] == TRK_CS_RETRY) || (i_wr_cs[e] == TRK_CS_RESENT)) &&
          (i_wr_page[e] == head_page)) begin
        blocked = 1'b1;
      end
    end
  end

  logic retry_full;
  logic unused_retry_full;

  // Entries answered busy, in answer order, which is allocation order per page
  ume_front_fifo #(
      .DEPTH(RETRY_DEPTH),
      .WIDTH(TRK_TAG_W)
  ) u_retry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (retry_push),
      .i_data (i_rsp.tag),
      .i_pop  (retry_pop),
      .o_data (retry_head),
      .o_empty(retry_empty),
      .o_full (retry_full)
  );

  // Sized for every entry, so the queue never fills
  assign unused_retry_full = retry_full;

  // Only the oldest retry is out at a time, and it waits a while after busy
  assign retry_page = page_of(retry_head, i_rd_page, i_wr_page);
  assign retry_go = !retry_empty && (retry_wait_r == '0) && (state_of(
      retry_head, i_rd_cs, i_wr_cs
  ) == TRK_CS_RETRY) && !(i_reenc_active && (retry_page == i_reenc_page));

  // Pick the retry first, then the queue head
  always_comb begin
    o_sent = 1'b0;
    o_sent_retry = 1'b0;
    o_sent_tag = head;
    pop = 1'b0;
    if (!req_valid_r || i_req_ready) begin
      if (retry_go) begin
        o_sent = 1'b1;
        o_sent_retry = 1'b1;
        o_sent_tag = retry_head;
      end else if ((count_r != '0) && !blocked) begin
        o_sent = 1'b1;
        pop = 1'b1;
      end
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

  always_ff @(posedge i_clk) begin
    if (o_sent) begin
      req_r.tag <= o_sent_tag;
      if (o_sent_tag[TRK_TAG_W-1]) begin
        req_r.op <= CTR_OP_INC;
        req_r.page <= i_wr_page[WR_IDX_W'(o_sent_tag)];
        req_r.line <= i_wr_line[WR_IDX_W'(o_sent_tag)];
        req_r.key_id <= i_wr_key[WR_IDX_W'(o_sent_tag)];
      end else begin
        req_r.op <= CTR_OP_READ;
        req_r.page <= i_rd_page[RD_IDX_W'(o_sent_tag)];
        req_r.line <= i_rd_line[RD_IDX_W'(o_sent_tag)];
        req_r.key_id <= i_rd_key[RD_IDX_W'(o_sent_tag)];
      end
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Busy answers
  assign rsp_state = state_of(i_rsp.tag, i_rd_cs, i_wr_cs);
  assign retry_push = i_rsp_valid && (i_rsp.status == CTR_ST_BUSY) && (rsp_state == TRK_CS_SENT);
  assign retry_pop = i_rsp_valid && (i_rsp.status != CTR_ST_BUSY) && (rsp_state == TRK_CS_RESENT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_wait_r <= '0;
    end else if (i_rsp_valid && (i_rsp.status == CTR_ST_BUSY)) begin
      retry_wait_r <= RETRY_W'(RETRY_DELAY);
    end else if (retry_wait_r != '0) begin
      retry_wait_r <= retry_wait_r - 1'b1;
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{i_rsp.major, i_rsp.minor_old, i_rsp.minor_new, i_rsp.overflow};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (CQ_W + 1)'(QUEUE_DEPTH));
  a_retry_head_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_pop |-> i_rsp.tag == retry_head);
`endif

endmodule
