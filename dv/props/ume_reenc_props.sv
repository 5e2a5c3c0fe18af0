// Re-encryption properties

module ume_reenc_props
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_locked,

    input logic i_req_valid,
    input logic o_req_ready,
    input reenc_req_t i_req,
    input logic [LINE_IN_PAGE_W-1:0] i_req_line,
    input logic o_done,
    input page_idx_t o_done_page,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req,
    input logic o_dn_req_valid,
    input logic i_dn_req_ready,
    input dn_req_t o_dn_req,
    input logic i_dn_rsp_valid,
    input dn_rsp_t i_dn_rsp,
    input logic i_mac_rsp_valid,
    input mac_rsp_t i_mac_rsp,
    input logic o_err_valid
);

  localparam int unsigned IV_FIELD_W = LINE_ADDR_W + MAJOR_W + MINOR_W;
  localparam int unsigned TAGS = 2 ** JOB_W;

  typedef logic [LINE_IN_PAGE_W-1:0] line_idx_t;

  // Job under way
  logic active_r;
  logic stopped_r;
  page_idx_t page_r;
  logic [PAGE_ADDR_W-1:0] page_addr_r;
  line_idx_t skip_r;
  major_t old_major_r;
  major_t new_major_r;
  logic [LINES_PER_PAGE-1:0][MINOR_W-1:0] minors_r;
  logic [LINES_PER_PAGE-1:0] stored_r;
  line_idx_t tag_line_r[TAGS];

  logic accept;
  logic dn_write_fire;
  logic dn_write_ack;
  logic aes_fire;
  line_idx_t dn_line;
  line_idx_t ack_line;
  line_idx_t aes_line;
  logic [LINES_PER_PAGE-1:0] others;

  assign accept = i_req_valid && o_req_ready;
  assign dn_write_fire = o_dn_req_valid && i_dn_req_ready && o_dn_req.cls == DN_DATA_WR;
  assign dn_write_ack = i_dn_rsp_valid && i_dn_rsp.write &&
      (i_dn_rsp.resp == RESP_OKAY || i_dn_rsp.resp == RESP_EXOKAY);
  assign aes_fire = o_aes_req_valid && i_aes_req_ready;
  assign dn_line = o_dn_req.line_addr[LINE_IN_PAGE_W-1:0];
  assign ack_line = tag_line_r[i_dn_rsp.tag];
  assign aes_line = o_aes_req.data[BLOCK_W-LINE_ADDR_W+:LINE_IN_PAGE_W];
  assign others = ~(LINES_PER_PAGE'(1) << skip_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      stopped_r <= 1'b0;
      stored_r <= '0;
    end else begin
      if (accept) begin
        active_r <= 1'b1;
        stopped_r <= i_locked;
        stored_r <= '0;
        page_r <= i_req.page;
        page_addr_r <= i_cfg.win_base + PAGE_ADDR_W'(i_req.page);
        skip_r <= i_req_line;
        old_major_r <= i_req.old_block.major;
        new_major_r <= i_req.new_major;
        minors_r <= i_req.old_block.minor;
      end else begin
        if (i_locked || o_err_valid || (i_mac_rsp_valid && i_mac_rsp.error)) begin
          stopped_r <= 1'b1;
        end
        if (o_done) begin
          active_r <= 1'b0;
        end
      end
      if (dn_write_fire) begin
        tag_line_r[o_dn_req.tag] <= dn_line;
      end
      if (dn_write_ack && active_r) begin
        stored_r[ack_line] <= 1'b1;
      end
    end
  end

  // Touch only the other lines of the page
  a_write_other_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_write_fire |-> active_r && o_dn_req.line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W] == page_addr_r &&
                        dn_line != skip_r)
  else $error("reenc props: write outside the other lines of the page");

  // Store each other line once
  a_store_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_write_ack && active_r |-> !stored_r[ack_line])
  else $error("reenc props: line stored twice");

  // Finish with every other line stored, unless stopped by an error, a failed
  // MAC fill or the lock
  a_done_all_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && active_r && !stopped_r && !o_err_valid && !i_locked &&
      !(i_mac_rsp_valid && i_mac_rsp.error)
      |-> o_done_page == page_r && stored_r == others)
  else $error("reenc props: done before every other line was stored");

  // Pads use the old counter of the line or the new major with minor zero
  a_pad_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aes_fire |-> active_r && aes_line != skip_r &&
          ((o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] ==
            {page_addr_r, aes_line, old_major_r, minors_r[aes_line]}) ||
           (o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] == {page_addr_r, aes_line, new_major_r, minor_t'(0)})))
  else $error("reenc props: pad request with a counter other than the old or the new one");

endmodule

bind ume_reenc ume_reenc_props u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_locked       (i_locked),
    .i_req_valid    (i_req_valid),
    .o_req_ready    (o_req_ready),
    .i_req          (i_req),
    .i_req_line     (i_req_line),
    .o_done         (o_done),
    .o_done_page    (o_done_page),
    .o_aes_req_valid(o_aes_req_valid),
    .i_aes_req_ready(i_aes_req_ready),
    .o_aes_req      (o_aes_req),
    .o_dn_req_valid (o_dn_req_valid),
    .i_dn_req_ready (i_dn_req_ready),
    .o_dn_req       (o_dn_req),
    .i_dn_rsp_valid (i_dn_rsp_valid),
    .i_dn_rsp       (i_dn_rsp),
    .i_mac_rsp_valid(i_mac_rsp_valid),
    .i_mac_rsp      (i_mac_rsp),
    .o_err_valid    (o_err_valid)
);
