// Initialization properties

module ume_init_props
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input logic i_cmd_valid,
    input logic o_cmd_ready,
    input page_idx_t i_cmd_page,
    input logic [WIN_PAGES_W-1:0] i_cmd_pages,
    input key_id_t i_cmd_key_id,
    input logic o_busy,
    input logic o_accepted,
    input logic o_done,
    input major_t i_hwm,
    input logic o_region_valid,
    input logic i_region_drained,
    input logic o_hwm_valid,
    input major_t o_hwm_value,

    input logic o_edge_valid,
    input logic i_edge_ready,
    input ctr_edge_t o_edge,
    input logic i_edge_done,
    input logic i_edge_fail,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req,
    input logic o_dn_req_valid,
    input logic i_dn_req_ready,
    input dn_req_t o_dn_req
);

  localparam int unsigned END_W = WIN_PAGES_W + 1;

  logic active_r;
  logic started_r;
  logic raised_r;
  logic drain_passed_r;
  major_t drain_mark_r;
  major_t next_major_r;
  major_t major_r;
  page_idx_t first_r;
  logic [END_W-1:0] end_r;
  key_id_t key_id_r;
  logic first_ctr_r;
  logic last_ctr_r;
  logic first_line_r;
  logic last_line_r;
  logic [1:0] edge_sent_r;
  logic [1:0] edge_ok_r;
  logic edge_wait_r;
  logic edge_wait_last_r;

  logic start;
  logic dn_fire;
  logic edge_fire;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] meta_offset;
  logic [ADDR_W-1:0] node_offset;
  logic [ADDR_W-1:0] data_page;
  logic [ADDR_W-1:0] ctr_index;
  logic [ADDR_W-1:0] mac_page;
  logic [ADDR_W-1:0] node_level;
  logic [ADDR_W-1:0] node_index;
  logic [ADDR_W-1:0] last_page;
  logic [END_W-1:0] ctr_lo;
  logic [END_W-1:0] ctr_hi;
  logic reach_end;
  logic edge_first;
  logic edge_last;
  logic is_mac;
  logic is_ctr;
  logic node_inside;
  ctr_line_t written_line;
  ctr_page_t new_entry;

  assign start = i_cmd_valid && o_cmd_ready && !o_busy;
  assign dn_fire = o_dn_req_valid && i_dn_req_ready;
  assign edge_fire = o_edge_valid && i_edge_ready;

  // Classify each write by its address
  assign write_addr = {o_dn_req.line_addr, {LINE_OFS_W{1'b0}}};
  assign meta_offset = write_addr - page_base(i_cfg.meta_base);
  assign node_offset = meta_offset - META_NODE_OFS;
  assign data_page = (write_addr - page_base(i_cfg.win_base)) >> PAGE_OFS_W;
  assign ctr_index = (meta_offset - META_CTR_OFS) >> LINE_OFS_W;
  assign mac_page = meta_offset >> (LINE_OFS_W + 3);
  assign node_level = (node_offset >> META_LEVEL_SHIFT) + 1'b1;
  assign node_index = (node_offset & ((ADDR_W'(1) << META_LEVEL_SHIFT) - 1'b1)) >> LINE_OFS_W;
  assign last_page = ADDR_W'(end_r) - 1'b1;
  assign is_mac = meta_offset < META_CTR_OFS;
  assign is_ctr = !is_mac && meta_offset < META_NODE_OFS;
  assign written_line = ctr_line_t'(o_dn_req.data);
  assign new_entry = '{written: '0, base: '0, key_id: key_id_r, major: major_r};

  // Counter lines and edge pages of the region
  assign reach_end = (end_r == END_W'(i_cfg.win_pages));
  assign ctr_lo = (END_W'(first_r) + 1'b1) >> 1;
  assign ctr_hi = reach_end ? ((end_r + 1'b1) >> 1) : (end_r >> 1);
  assign edge_first = first_r[0];
  assign edge_last = end_r[0] && !reach_end;

  // Nodes wholly inside the region, where a level-k node covers 2 * 8^k
  // pages, with the window's last nodes owned by a region that reaches its end
  always_comb begin
    logic [END_W-1:0] lo;
    logic [END_W-1:0] hi;
    node_inside = 1'b0;
    for (int level = 1; level <= TREE_DRAM_LEVELS; level++) begin
      lo = (END_W'(first_r) + ((END_W'(1) << (3 * level + 1)) - 1'b1)) >> (3 * level + 1);
      if (reach_end) begin
        hi = (end_r + ((END_W'(1) << (3 * level + 1)) - 1'b1)) >> (3 * level + 1);
      end else begin
        hi = end_r >> (3 * level + 1);
      end
      if (node_level == ADDR_W'(level) && node_index >= ADDR_W'(lo) && node_index < ADDR_W'(hi)) begin
        node_inside = 1'b1;
      end
    end
  end

  // Take the mark when the region has drained, every line of the region
  // gets the next major
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      started_r <= 1'b0;
      raised_r <= 1'b0;
      drain_passed_r <= 1'b0;
      edge_wait_r <= 1'b0;
    end else begin
      if (started_r && o_region_valid && i_region_drained && !drain_passed_r) begin
        active_r <= 1'b1;
        drain_passed_r <= 1'b1;
        drain_mark_r <= i_hwm;
        next_major_r <= i_hwm + 1'b1;
      end
      if (start) begin
        started_r <= 1'b1;
        raised_r <= 1'b0;
        drain_passed_r <= 1'b0;
        first_r <= i_cmd_page;
        end_r <= END_W'(i_cmd_page) + END_W'(i_cmd_pages);
        key_id_r <= i_cmd_key_id;
        first_ctr_r <= 1'b0;
        last_ctr_r <= 1'b0;
        first_line_r <= 1'b0;
        last_line_r <= 1'b0;
        edge_sent_r <= '0;
        edge_ok_r <= '0;
      end
      if (o_hwm_valid) begin
        raised_r <= 1'b1;
        major_r  <= o_hwm_value;
      end
      if (dn_fire && o_dn_req.cls == DN_META_WR && is_ctr) begin
        first_ctr_r <= first_ctr_r || (ctr_index == ADDR_W'(ctr_lo));
        last_ctr_r  <= last_ctr_r || (ctr_index + 1'b1 == ADDR_W'(ctr_hi));
      end
      if (dn_fire && o_dn_req.cls == DN_DATA_WR) begin
        first_line_r <= first_line_r || (write_addr == page_base(i_cfg.win_base + PAGE_ADDR_W'(first_r)));
        last_line_r  <= last_line_r || (write_addr + ADDR_W'(LINE_BYTES) ==
                                        page_base(i_cfg.win_base + PAGE_ADDR_W'(end_r)));
      end

      // Follow each edge page from its request to its answer
      if (edge_fire) begin
        edge_wait_r <= 1'b1;
        edge_wait_last_r <= (ADDR_W'(o_edge.page) != ADDR_W'(first_r)) || !edge_first;
        if ((ADDR_W'(o_edge.page) == ADDR_W'(first_r)) && edge_first) begin
          edge_sent_r[0] <= 1'b1;
        end else begin
          edge_sent_r[1] <= 1'b1;
        end
      end else if (i_edge_done) begin
        edge_wait_r <= 1'b0;
        if (!i_edge_fail) begin
          edge_ok_r[edge_wait_last_r] <= 1'b1;
        end
      end
    end
  end

  // A start passes its checks in the cycle after it is taken, before the mark rises
  a_accepted_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accepted |-> $past(start) && !raised_r)
  else $error("init props: start accepted without being taken");

  // Data pads use the next major and minor zero
  a_pad_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aes_req_valid && i_aes_req_ready && !o_aes_req.key.tree && !o_aes_req.raw
      |-> active_r && o_aes_req.data[BLOCK_W-LINE_ADDR_W-1-:MAJOR_W+MINOR_W] == {next_major_r, minor_t'(0)})
  else $error("init props: pad request with a counter other than the next major");

  // The mark is raised to that major, once per command and after the drain
  a_hwm_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hwm_valid |-> active_r && drain_passed_r && o_hwm_value == next_major_r && !raised_r &&
          o_hwm_value > drain_mark_r)
  else $error("init props: high-water mark raised to another major");

  // Write after the mark has risen, and only inside the region
  a_write_after_raise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_fire |-> started_r && raised_r)
  else $error("init props: write before the high-water mark was raised");

  a_data_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_DATA_WR |->
          data_page >= ADDR_W'(first_r) && data_page < ADDR_W'(end_r))
  else $error("init props: data line written outside the region");

  // Counter lines inside the region only, each page of the window with the
  // new entry, a page outside the window and the extension zero
  a_ctr_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && is_ctr |->
          ctr_index >= ADDR_W'(ctr_lo) && ctr_index < ADDR_W'(ctr_hi) &&
          written_line.entry[0] == new_entry &&
          written_line.entry[1] == (((ctr_index << 1) + 1'b1 < ADDR_W'(i_cfg.win_pages)) ?
                                    new_entry : ctr_page_t'('0)) &&
          written_line.ext == '0 && written_line.zero == '0)
  else $error("init props: counter line written outside the region or with other counters");

  a_mac_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && is_mac |->
          mac_page >= ADDR_W'(first_r) && mac_page < ADDR_W'(end_r))
  else $error("init props: MAC line written outside the region");

  a_node_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && !is_mac && !is_ctr |-> node_inside)
  else $error("init props: tree node written that is not wholly inside the region");

  // Edge pages carry the new entry, after the mark has risen, one at a time
  a_edge_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edge_fire |-> started_r && raised_r && !edge_wait_r &&
          o_edge.major == major_r && o_edge.key_id == key_id_r &&
          ((edge_first && ADDR_W'(o_edge.page) == ADDR_W'(first_r)) ||
           (edge_last && ADDR_W'(o_edge.page) == last_page)))
  else $error("init props: edge request for another page or with other counters");

  // No data line of an edge page before its entry is rewritten
  a_edge_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_DATA_WR |->
          !(edge_first && data_page == ADDR_W'(first_r) && !edge_ok_r[0]) &&
          !(edge_last && data_page == last_page && !edge_ok_r[1]))
  else $error("init props: data line of an edge page written before its edge answer");

  // A finished command wrote its first and last pages
  a_done_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> ((first_ctr_r && last_ctr_r) || (ctr_lo == ctr_hi)) && first_line_r &&
          last_line_r && (edge_ok_r == {edge_last, edge_first}))
  else $error("init props: command finished without its first or last page");

endmodule

bind ume_init ume_init_props u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_cmd_valid    (i_cmd_valid),
    .o_cmd_ready    (o_cmd_ready),
    .i_cmd_page     (i_cmd_page),
    .i_cmd_pages    (i_cmd_pages),
    .i_cmd_key_id   (i_cmd_key_id),
    .o_busy         (o_busy),
    .o_accepted     (o_accepted),
    .o_done         (o_done),
    .i_hwm          (i_hwm),
    .o_region_valid (o_region_valid),
    .i_region_drained(i_region_drained),
    .o_hwm_valid    (o_hwm_valid),
    .o_hwm_value    (o_hwm_value),
    .o_edge_valid   (o_edge_valid),
    .i_edge_ready   (i_edge_ready),
    .o_edge         (o_edge),
    .i_edge_done    (i_edge_done),
    .i_edge_fail    (i_edge_fail),
    .o_aes_req_valid(o_aes_req_valid),
    .i_aes_req_ready(i_aes_req_ready),
    .o_aes_req      (o_aes_req),
    .o_dn_req_valid (o_dn_req_valid),
    .i_dn_req_ready (i_dn_req_ready),
    .o_dn_req       (o_dn_req)
);
