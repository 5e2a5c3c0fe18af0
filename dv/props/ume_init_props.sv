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
    input logic o_hwm_valid,
    input major_t o_hwm_value,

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
  major_t next_major_r;
  major_t major_r;
  page_idx_t first_r;
  logic [END_W-1:0] end_r;
  key_id_t key_id_r;
  logic first_ctr_r;
  logic last_ctr_r;
  logic first_line_r;
  logic last_line_r;

  logic start;
  logic dn_fire;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] meta_offset;
  logic [ADDR_W-1:0] node_offset;
  logic [ADDR_W-1:0] data_page;
  logic [ADDR_W-1:0] ctr_page;
  logic [ADDR_W-1:0] mac_page;
  logic [ADDR_W-1:0] node_level;
  logic [ADDR_W-1:0] node_index;
  logic [ADDR_W-1:0] last_page;
  logic is_mac;
  logic is_ctr;
  logic node_inside;
  ctr_block_t written_block;

  assign start = i_cmd_valid && o_cmd_ready && !o_busy;
  assign dn_fire = o_dn_req_valid && i_dn_req_ready;

  // Classify each write by its address
  assign write_addr = {o_dn_req.line_addr, {LINE_OFS_W{1'b0}}};
  assign meta_offset = write_addr - page_base(i_cfg.meta_base);
  assign node_offset = meta_offset - META_NODE_OFS;
  assign data_page = (write_addr - page_base(i_cfg.win_base)) >> PAGE_OFS_W;
  assign ctr_page = (meta_offset - META_CTR_OFS) >> LINE_OFS_W;
  assign mac_page = meta_offset >> (LINE_OFS_W + 3);
  assign node_level = (node_offset >> META_LEVEL_SHIFT) + 1'b1;
  assign node_index = (node_offset & ((ADDR_W'(1) << META_LEVEL_SHIFT) - 1'b1)) >> LINE_OFS_W;
  assign last_page = ADDR_W'(end_r) - 1'b1;
  assign is_mac = meta_offset < META_CTR_OFS;
  assign is_ctr = !is_mac && meta_offset < META_NODE_OFS;
  assign written_block = ctr_block_t'(o_dn_req.data);

  // Nodes wholly inside the region, with the window's last nodes owned by a
  // region that reaches its end
  always_comb begin
    logic [END_W-1:0] lo;
    logic [END_W-1:0] hi;
    node_inside = 1'b0;
    for (int level = 1; level <= TREE_DRAM_LEVELS; level++) begin
      lo = (END_W'(first_r) + ((END_W'(1) << (3 * level)) - 1'b1)) >> (3 * level);
      if (end_r == END_W'(i_cfg.win_pages)) begin
        hi = (end_r + ((END_W'(1) << (3 * level)) - 1'b1)) >> (3 * level);
      end else begin
        hi = end_r >> (3 * level);
      end
      if (node_level == ADDR_W'(level) && node_index >= ADDR_W'(lo) && node_index < ADDR_W'(hi)) begin
        node_inside = 1'b1;
      end
    end
  end

  // Take the mark at the command, every line of the region gets the next major
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      started_r <= 1'b0;
      raised_r <= 1'b0;
    end else begin
      if (i_cmd_valid && o_cmd_ready) begin
        active_r <= 1'b1;
        next_major_r <= i_hwm + 1'b1;
      end
      if (start) begin
        started_r <= 1'b1;
        raised_r <= 1'b0;
        first_r <= i_cmd_page;
        end_r <= END_W'(i_cmd_page) + END_W'(i_cmd_pages);
        key_id_r <= i_cmd_key_id;
        first_ctr_r <= 1'b0;
        last_ctr_r <= 1'b0;
        first_line_r <= 1'b0;
        last_line_r <= 1'b0;
      end
      if (o_hwm_valid) begin
        raised_r <= 1'b1;
        major_r  <= o_hwm_value;
      end
      if (dn_fire && o_dn_req.cls == DN_META_WR && is_ctr) begin
        first_ctr_r <= first_ctr_r || (ctr_page == ADDR_W'(first_r));
        last_ctr_r  <= last_ctr_r || (ctr_page == last_page);
      end
      if (dn_fire && o_dn_req.cls == DN_DATA_WR) begin
        first_line_r <= first_line_r || (write_addr == page_base(i_cfg.win_base + PAGE_ADDR_W'(first_r)));
        last_line_r  <= last_line_r || (write_addr + ADDR_W'(LINE_BYTES) ==
                                        page_base(i_cfg.win_base + PAGE_ADDR_W'(end_r)));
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

  // The mark is raised to that major, once per command
  a_hwm_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hwm_valid |-> active_r && o_hwm_value == next_major_r && !raised_r && o_hwm_value > i_hwm)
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

  a_ctr_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && is_ctr |->
          ctr_page >= ADDR_W'(first_r) && ctr_page < ADDR_W'(end_r) &&
          written_block.major == major_r && written_block.key_id == key_id_r &&
          written_block.minor == '0)
  else $error("init props: counter block written outside the region or with other counters");

  a_mac_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && is_mac |->
          mac_page >= ADDR_W'(first_r) && mac_page < ADDR_W'(end_r))
  else $error("init props: MAC line written outside the region");

  a_node_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_fire && o_dn_req.cls == DN_META_WR && !is_mac && !is_ctr |-> node_inside)
  else $error("init props: tree node written that is not wholly inside the region");

  // A finished command wrote its first and last pages
  a_done_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> first_ctr_r && last_ctr_r && first_line_r && last_line_r)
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
    .o_hwm_valid    (o_hwm_valid),
    .o_hwm_value    (o_hwm_value),
    .o_aes_req_valid(o_aes_req_valid),
    .i_aes_req_ready(i_aes_req_ready),
    .o_aes_req      (o_aes_req),
    .o_dn_req_valid (o_dn_req_valid),
    .i_dn_req_ready (i_dn_req_ready),
    .o_dn_req       (o_dn_req)
);
