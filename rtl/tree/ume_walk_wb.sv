// Walker write-back buffer and downstream port

module ume_walk_wb
  import ume_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned READ_TAG_W = 4,
    localparam int unsigned WB_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PAGE_ADDR_W-1:0] i_meta_base,
    input logic                   i_locked,

    // Dirty nodes leaving the node cache
    input  logic                    i_claim,
    input  logic                    i_release,
    input  logic                    i_push_valid,
    input  level_t                  i_push_level,
    input  logic   [NODE_IDX_W-1:0] i_push_index,
    input  line_t                   i_push_line,
    output logic                    o_credit,

    // Fetches wait while their node is still on its way out
    input  level_t                  i_query_level,
    input  logic   [NODE_IDX_W-1:0] i_query_index,
    output logic                    o_query_hit,

    // Nodes of an initialization region still on their way out
    input  init_span_t i_span,
    output logic       o_span_hit,

    // Node fetches
    input  logic                        i_rd_valid,
    input  logic       [READ_TAG_W-1:0] i_rd_tag,
    input  line_addr_t                  i_rd_line_addr,
    output logic                        o_rd_accept,

    // Downstream
    output logic               o_dn_req_valid,
    input  logic               i_dn_req_ready,
    output dn_req_t            o_dn_req,
    input  logic               i_wr_rsp_valid,
    input  logic    [WB_W-1:0] i_wr_rsp_tag,
    input  logic               i_wr_rsp_ok,

    // A write-back that failed past its retries
    output logic     o_err_valid,
    output err_evt_t o_err,
    input  logic     i_err_ready,
    output logic     o_fatal,

    output logic o_empty
);

  localparam int unsigned RETRY_W = $clog2(DN_RETRIES + 1);

  typedef struct packed {
    logic valid;
    logic pend;
    level_t level;
    logic [NODE_IDX_W-1:0] index;
    logic [RETRY_W-1:0] retries;
    logic failed;
    line_addr_t line_addr;
  } wb_t;

  wb_t [DEPTH-1:0] wb_r, wb_nxt;
  logic locked_r;
  line_t line_r[DEPTH];
  logic [1:0] claims_r;
  logic dn_valid_r, dn_valid_nxt;
  dn_req_t dn_r, dn_nxt;
  logic prefer_write_r, prefer_write_nxt;
  logic [WB_W:0] free_count;
  logic push_any;
  logic [WB_W-1:0] push_idx;
  logic write_pick;
  logic [WB_W-1:0] write_idx;
  logic err_pick;
  logic [WB_W-1:0] err_idx;

  // Address of a new write-back
  line_addr_t push_line_addr;

  assign push_line_addr = line_addr_t'(node_addr(
      i_meta_base, i_push_level, i_push_index
  ) >> LINE_OFS_W);

  // Free entries, hazards and picks
  always_comb begin
    free_count = '0;
    push_any = 1'b0;
    push_idx = '0;
    o_query_hit = 1'b0;
    o_span_hit = 1'b0;
    write_pick = 1'b0;
    write_idx = '0;
    err_pick = 1'b0;
    err_idx = '0;
    for (int w = DEPTH - 1; w >= 0; w--) begin
      free_count += (WB_W + 1)'(!wb_r[w].valid);
      if (!wb_r[w].valid) begin
        push_any = 1'b1;
        push_idx = WB_W'(w);
      end
      if (wb_r[w].valid && (wb_r[w].level == i_query_level) && (wb_r[w].index == i_query_index)) begin
        o_query_hit = 1'b1;
      end
      if (wb_r[w].valid && span_inside(i_span, wb_r[w].level, page_idx_t'(wb_r[w].index))) begin
        o_span_hit = 1'b1;
      end
      if (wb_r[w].valid && wb_r[w].pend && !locked_r) begin
        write_pick = 1'b1;
        write_idx  = WB_W'(w);
      end
      if (wb_r[w].valid && wb_r[w].failed) begin
        err_pick = 1'b1;
        err_idx  = WB_W'(w);
      end
    end
  end

  assign o_credit = free_count > (WB_W + 1)'(claims_r);
  assign o_empty  = free_count == (WB_W + 1)'(DEPTH);

  always_comb begin
    wb_nxt = wb_r;
    dn_valid_nxt = dn_valid_r;
    dn_nxt = dn_r;
    prefer_write_nxt = prefer_write_r;
    o_rd_accept = 1'b0;
    o_fatal = 1'b0;

    // Write responses
    if (i_wr_rsp_valid) begin
      if (i_wr_rsp_ok) begin
        wb_nxt[i_wr_rsp_tag].valid = 1'b0;
      end else if (wb_r[i_wr_rsp_tag].retries < RETRY_W'(DN_RETRIES)) begin
        wb_nxt[i_wr_rsp_tag].retries = wb_r[i_wr_rsp_tag].retries + 1'b1;
        wb_nxt[i_wr_rsp_tag].pend = 1'b1;
      end else begin
        wb_nxt[i_wr_rsp_tag].failed = 1'b1;
        o_fatal = 1'b1;
      end
    end

    // Drop pending write-backs once locked
    if (locked_r) begin
      for (int w = 0; w < DEPTH; w++) begin
        if (wb_r[w].valid && wb_r[w].pend) begin
          wb_nxt[w].valid = 1'b0;
        end
      end
    end

    // Report a failed write-back, then free it
    if (err_pick && i_err_ready) begin
      wb_nxt[err_idx].valid = 1'b0;
    end

    // New write-back
    if (i_push_valid) begin
      wb_nxt[push_idx] = '{
          valid: 1'b1,
          pend: 1'b1,
          level: i_push_level,
          index: i_push_index,
          retries: '0,
          failed: 1'b0,
          line_addr: push_line_addr
      };
    end

    // Alternate reads and write-backs on the downstream port
    if (!dn_valid_r || i_dn_req_ready) begin
      dn_valid_nxt = 1'b0;
      if (i_rd_valid && (!write_pick || !prefer_write_r)) begin
        o_rd_accept = 1'b1;
        dn_valid_nxt = 1'b1;
        dn_nxt.cls = DN_META_RD;
        dn_nxt.tag = {1'b0, (JOB_W - 1)'(i_rd_tag)};
        dn_nxt.line_addr = i_rd_line_addr;
        dn_nxt.data = '0;
        dn_nxt.strb = '0;
        prefer_write_nxt = 1'b1;
      end else if (write_pick) begin
        dn_valid_nxt = 1'b1;
        dn_nxt.cls = DN_META_WR;
        dn_nxt.tag = {1'b1, (JOB_W - 1)'(write_idx)};
        dn_nxt.line_addr = wb_r[write_idx].line_addr;
        dn_nxt.data = line_r[write_idx];
        dn_nxt.strb = '1;
        wb_nxt[write_idx].pend = 1'b0;
        prefer_write_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < DEPTH; w++) begin
        wb_r[w].valid <= 1'b0;
      end
      claims_r <= '0;
      locked_r <= 1'b0;
      dn_valid_r <= 1'b0;
      prefer_write_r <= 1'b0;
    end else begin
      wb_r <= wb_nxt;
      claims_r <= claims_r + 2'(i_claim) - 2'(i_release);
      locked_r <= i_locked;
      dn_valid_r <= dn_valid_nxt;
      prefer_write_r <= prefer_write_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      line_r[push_idx] <= i_push_line;
    end
    dn_r <= dn_nxt;
  end

  assign o_dn_req_valid = dn_valid_r;
  assign o_dn_req = dn_r;
  assign o_err_valid = err_pick;
  assign o_err = '{
          cause: CAUSE_DN_FATAL,
          level: 3'd0,
          addr: {wb_r[err_idx].line_addr, {LINE_OFS_W{1'b0}}}
      };

  // Handshakes and invariants
  property p_dn_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_dn_req_valid && !i_dn_req_ready) |=> (o_dn_req_valid && $stable(
        o_dn_req
    ));
  endproperty
  a_dn_stable :
  assert property (p_dn_stable);

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> push_any;
  endproperty
  a_push_room :
  assert property (p_push_room);

  property p_write_rsp_owned;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_wr_rsp_valid |-> (wb_r[i_wr_rsp_tag].valid && !wb_r[i_wr_rsp_tag].pend);
  endproperty
  a_write_rsp_owned :
  assert property (p_write_rsp_owned);

endmodule
