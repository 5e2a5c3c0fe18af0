// Tracker counter requests

module ume_tracker_ctr
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned RETRY_DELAY = 16,
    parameter int unsigned HOLD_LANES = 2,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // New protected entries, writes older in a shared cycle
    input  logic                     i_push_wr,
    input  logic      [WR_IDX_W-1:0] i_push_wr_idx,
    input  page_idx_t                i_push_wr_page,
    input  logic                     i_push_rd,
    input  logic      [RD_IDX_W-1:0] i_push_rd_idx,
    input  page_idx_t                i_push_rd_page,
    output logic                     o_space,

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

  function automatic logic page_waits(input page_idx_t page, input page_idx_t [READ_ENTRIES-1:0] rd,
                                      input page_idx_t [WRITE_ENTRIES-1:0] wr,
                                      input logic [READ_ENTRIES-1:0] rd_wait,
                                      input logic [WRITE_ENTRIES-1:0] wr_wait);
    logic waits;
    waits = 1'b0;
    for (int e = 0; e < READ_ENTRIES; e++) begin
      waits |= rd_wait[e] && (rd[e] == page);
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      waits |= wr_wait[e] && (wr[e] == page);
    end
    return waits;
  endfunction

  tag_t queue_r[QUEUE_DEPTH];
  logic [CQ_W-1:0] rd_ptr_r;
  logic [CQ_W-1:0] wr_ptr_r;
  logic [CQ_W:0] count_r;
  logic pop;
  tag_t head;
  tag_t head_r;
  page_idx_t head_page;
  page_idx_t head_page_r;
  logic blocked;
  logic head_ready;
  logic park;

  logic [READ_ENTRIES-1:0] rd_retrying;
  logic [WRITE_ENTRIES-1:0] wr_retrying;

  logic [HOLD_LANES-1:0] lane_empty;
  tag_t [HOLD_LANES-1:0] lane_head;
  page_idx_t [HOLD_LANES-1:0] lane_page_r;
  logic [HOLD_LANES-1:0] lane_go;
  logic [HOLD_LANES-1:0] lane_match;
  logic [HOLD_LANES-1:0] lane_push;
  logic [HOLD_LANES-1:0] lane_pop;
  logic [HOLD_LANES-1:0] lane_full;
  logic lane_held;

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
  assign head = head_r;
  assign head_page = head_page_r;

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

  // Keep the head tag and its page in registers, so that the page checks
  // start at a flop. A tag pushed this cycle brings its page along, because
  // its entry fields are written at the same edge.
  localparam int unsigned HEAD_W = TRK_TAG_W + PAGE_IDX_W;

  logic [HEAD_W-1:0] push_wr_head;
  logic [HEAD_W-1:0] push_rd_head;
  logic [CQ_W-1:0] push_rd_slot;
  tag_t second;
  logic [HEAD_W-1:0] head_stay;
  logic [HEAD_W-1:0] head_next;

  assign push_wr_head = {1'b1, (TRK_TAG_W - 1)'(i_push_wr_idx), i_push_wr_page};
  assign push_rd_head = {1'b0, (TRK_TAG_W - 1)'(i_push_rd_idx), i_push_rd_page};
  assign push_rd_slot = wr_ptr_r + CQ_W'(i_push_wr);
  assign second = queue_r[rd_ptr_r+1'b1];

  // Head after this cycle without a pop, then with one
  always_comb begin
    head_stay = {head_r, head_page_r};
    if ((count_r == '0) && i_push_wr) begin
      head_stay = push_wr_head;
    end else if ((count_r == '0) && i_push_rd) begin
      head_stay = push_rd_head;
    end

    head_next = {second, page_of(second, i_rd_page, i_wr_page)};
    if (i_push_wr && (wr_ptr_r == rd_ptr_r + 1'b1)) begin
      head_next = push_wr_head;
    end else if (i_push_rd && (push_rd_slot == rd_ptr_r + 1'b1)) begin
      head_next = push_rd_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      head_page_r <= '0;
    end else begin
      {head_r, head_page_r} <= pop ? head_next : head_stay;
    end
  end

  // Hold younger requests to a page while older ones wait to retry on it,
  // so that a retry never receives a counter a younger write has moved on.
  always_comb begin
    blocked = (i_reenc_active && (head_page == i_reenc_page)) || lane_held;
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

  // Entries that wait to retry, which hold back younger requests to their page
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      rd_retrying[e] = i_rd_valid[e] && ((i_rd_cs[e] == TRK_CS_RETRY) || (i_rd_cs[e] == TRK_CS_RESENT));
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      wr_retrying[e] = i_wr_valid[e] && ((i_wr_cs[e] == TRK_CS_RETRY) || (i_wr_cs[e] == TRK_CS_RESENT));
    end
  end

  // Set aside a blocked head in a lane of its page, so that requests to other
  // pages behind it go on. A page under re-encryption can wait for write data
  // that the master holds, and must not hold back the rest of the queue.
  always_comb begin
    lane_held = 1'b0;
    for (int l = 0; l < HOLD_LANES; l++) begin
      lane_match[l] = !lane_empty[l] && (lane_page_r[l] == head_page);
      lane_held |= lane_match[l];
      lane_go[l] = !lane_empty[l] && !(i_reenc_active && (lane_page_r[l] == i_reenc_page)) &&
          !page_waits(lane_page_r[l], i_rd_page, i_wr_page, rd_retrying, wr_retrying);
    end
  end

  // Pick the lane of the page, else the lowest empty one
  always_comb begin
    lane_push = '0;
    if (lane_held) begin
      lane_push = lane_match;
    end else begin
      for (int l = HOLD_LANES - 1; l >= 0; l--) begin
        if (lane_empty[l]) begin
          lane_push = HOLD_LANES'(1) << l;
        end
      end
    end
    if (!park) begin
      lane_push = '0;
    end
  end

  for (genvar l = 0; l < HOLD_LANES; l++) begin : g_lane
    ume_front_fifo #(
        .DEPTH(RETRY_DEPTH),
        .WIDTH(TRK_TAG_W)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (lane_push[l]),
        .i_data (head),
        .i_pop  (lane_pop[l]),
        .o_data (lane_head[l]),
        .o_empty(lane_empty[l]),
        .o_full (lane_full[l])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_page_r[l] <= '0;
      end else if (lane_push[l] && lane_empty[l]) begin
        lane_page_r[l] <= head_page;
      end
    end
  end

  // Every entry fits in one lane, so a lane never fills
  logic unused_lane_full;
  assign unused_lane_full = ^lane_full;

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

  // Check the retry head against re-encryption a cycle ahead, so that the
  // choice of request starts at flops. A head that changed waits one cycle
  // for its check, and a retry sent in the first cycle of a re-encryption is
  // answered busy by the counter cache and asked again.
  logic retry_reenc_r;
  logic retry_settled_r;

  assign retry_page = page_of(retry_head, i_rd_page, i_wr_page);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_reenc_r   <= 1'b0;
      retry_settled_r <= 1'b0;
    end else begin
      retry_reenc_r   <= i_reenc_active && (retry_page == i_reenc_page);
      retry_settled_r <= !retry_empty && !retry_pop;
    end
  end

  // Only the oldest retry is out at a time, and it waits a while after busy
  assign retry_go = !retry_empty && retry_settled_r && (retry_wait_r == '0) && (state_of(
      retry_head, i_rd_cs, i_wr_cs
  ) == TRK_CS_RETRY) && !retry_reenc_r;

  // Pick the retry first, then the lanes, then the queue head
  assign head_ready = (count_r != '0) && !blocked;
  assign park = (count_r != '0) && blocked && (lane_held || (lane_empty != '0));

  tag_t lane_tag;
  page_idx_t lane_page;
  logic [HOLD_LANES-1:0] lane_pick;

  always_comb begin
    lane_tag  = lane_head[0];
    lane_page = lane_page_r[0];
    lane_pick = '0;
    for (int l = HOLD_LANES - 1; l >= 0; l--) begin
      if (lane_go[l]) begin
        lane_tag  = lane_head[l];
        lane_page = lane_page_r[l];
        lane_pick = HOLD_LANES'(1) << l;
      end
    end
  end

  always_comb begin
    o_sent = 1'b0;
    o_sent_retry = 1'b0;
    o_sent_tag = head;
    lane_pop = '0;
    pop = park;
    if (!req_valid_r || i_req_ready) begin
      if (retry_go) begin
        o_sent = 1'b1;
        o_sent_retry = 1'b1;
        o_sent_tag = retry_head;
      end else if (lane_go != '0) begin
        o_sent = 1'b1;
        o_sent_tag = lane_tag;
        lane_pop = lane_pick;
      end else if (head_ready) begin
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

  // Build each candidate request ahead of the choice, which comes late
  function automatic ctr_req_t request_of(
      input tag_t tag, input page_idx_t page,
      input logic [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] rd_line,
      input key_id_t [READ_ENTRIES-1:0] rd_key,
      input logic [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] wr_line,
      input key_id_t [WRITE_ENTRIES-1:0] wr_key);
    ctr_req_t req;
    req.tag  = tag;
    req.page = page;
    if (tag[TRK_TAG_W-1]) begin
      req.op = CTR_OP_INC;
      req.line = wr_line[WR_IDX_W'(tag)];
      req.key_id = wr_key[WR_IDX_W'(tag)];
    end else begin
      req.op = CTR_OP_READ;
      req.line = rd_line[RD_IDX_W'(tag)];
      req.key_id = rd_key[RD_IDX_W'(tag)];
    end
    return req;
  endfunction

  ctr_req_t retry_req;
  ctr_req_t lane_req;
  ctr_req_t head_req;

  assign retry_req = request_of(retry_head, retry_page, i_rd_line, i_rd_key, i_wr_line, i_wr_key);
  assign lane_req  = request_of(lane_tag, lane_page, i_rd_line, i_rd_key, i_wr_line, i_wr_key);
  assign head_req  = request_of(head, head_page, i_rd_line, i_rd_key, i_wr_line, i_wr_key);

  always_ff @(posedge i_clk) begin
    if (o_sent) begin
      req_r <= retry_go ? retry_req : (lane_go != '0) ? lane_req : head_req;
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
  a_lane_one_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> $onehot(lane_push));
  a_lane_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_push & lane_full) == '0);
  a_sent_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sent && !o_sent_retry |-> state_of(
      o_sent_tag, i_rd_cs, i_wr_cs
  ) == TRK_CS_QUEUED);
  a_head_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r != '0) |-> head_page_r == page_of(
      head_r, i_rd_page, i_wr_page
  ));
  a_lane_page_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lane_push != '0) && ((lane_push & lane_empty) == '0) |-> lane_held);
`endif

endmodule
