// Tracker properties

module ume_tracker_props
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_rd_alloc_valid,
    input logic o_rd_alloc_ready,
    input trk_alloc_t i_rd_alloc,
    input logic i_wr_alloc_valid,
    input logic o_wr_alloc_ready,
    input trk_alloc_t i_wr_alloc,
    input line_t i_wr_data,
    input logic [LINE_BYTES-1:0] i_wr_strb,

    input logic o_rd_rsp_valid,
    input logic i_rd_rsp_ready,
    input line_t o_rd_rsp_data,
    input axi_resp_e o_rd_rsp_resp,
    input logic o_wr_rsp_valid,
    input logic i_wr_rsp_ready,
    input axi_resp_e o_wr_rsp_resp,

    input logic o_ctr_req_valid,
    input logic i_ctr_req_ready,
    input ctr_req_t o_ctr_req,
    input logic i_ctr_rsp_valid,
    input ctr_rsp_t i_ctr_rsp,

    input logic i_mac_rsp_valid,
    input mac_rsp_t i_mac_rsp,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req,
    input logic [AES_LANES-1:0] i_aes_rsp_valid,
    input logic [AES_LANES-1:0] o_aes_rsp_ready,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    input logic i_gh_rsp_valid,
    input logic o_gh_rsp_ready,
    input gh_rsp_t i_gh_rsp
);

  localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES);
  localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES);
  localparam int unsigned CNT_W = RD_IDX_W + WR_IDX_W + 2;
  localparam int unsigned IV_FIELD_W = LINE_ADDR_W + MAJOR_W + MINOR_W;

  typedef logic [IV_FIELD_W-1:0] iv_field_t;

  logic rd_alloc_fire;
  logic wr_alloc_fire;
  logic rd_rsp_fire;
  logic wr_rsp_fire;
  logic aes_fire;

  assign rd_alloc_fire = i_rd_alloc_valid && o_rd_alloc_ready;
  assign wr_alloc_fire = i_wr_alloc_valid && o_wr_alloc_ready;
  assign rd_rsp_fire = o_rd_rsp_valid && i_rd_rsp_ready;
  assign wr_rsp_fire = o_wr_rsp_valid && i_wr_rsp_ready;
  assign aes_fire = o_aes_req_valid && i_aes_req_ready;

  // Entries in flight, in allocation order
  logic [CNT_W-1:0] rd_open_r;
  logic [CNT_W-1:0] wr_open_r;
  logic [RD_IDX_W-1:0] rd_tail_r;
  logic [RD_IDX_W-1:0] rd_head_r;
  logic [WR_IDX_W-1:0] wr_tail_r;
  logic [WR_IDX_W-1:0] wr_head_r;

  // Youngest write data per open write, for the same-line rule
  line_addr_t wr_line_r[WRITE_ENTRIES];
  line_t wr_data_r[WRITE_ENTRIES];
  logic wr_full_r[WRITE_ENTRIES];
  logic exp_known_r[READ_ENTRIES];
  line_t exp_data_r[READ_ENTRIES];
  logic wr_error_seen_r;

  // Chain of each read entry and the IV of every entry
  logic rd_prot_r[READ_ENTRIES];
  logic ctr_ok_r[READ_ENTRIES];
  logic mac_got_r[READ_ENTRIES];
  logic gh_got_r[READ_ENTRIES];
  logic mask_got_r[READ_ENTRIES];
  mac_t mac_r[READ_ENTRIES];
  mac_t hash_r[READ_ENTRIES];
  mac_t mask_r[READ_ENTRIES];
  line_addr_t rd_line_r[READ_ENTRIES];
  line_addr_t wr_addr_r[WRITE_ENTRIES];
  logic rd_iv_ok_r[READ_ENTRIES];
  logic wr_iv_ok_r[WRITE_ENTRIES];
  iv_field_t rd_iv_r[READ_ENTRIES];
  iv_field_t wr_iv_r[WRITE_ENTRIES];

  // Find the expected data of a new read
  logic exp_known;
  line_t exp_data;

  always_comb begin
    int unsigned slot;
    exp_known = 1'b0;
    exp_data = '0;
    for (int unsigned k = 0; k < WRITE_ENTRIES; k++) begin
      slot = (wr_head_r + k) % WRITE_ENTRIES;
      if (k < wr_open_r && wr_line_r[slot] == i_rd_alloc.line_addr) begin
        exp_known = wr_full_r[slot];
        exp_data = wr_data_r[slot];
      end
    end
    if (wr_alloc_fire && i_wr_alloc.line_addr == i_rd_alloc.line_addr) begin
      exp_known = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
      rd_tail_r <= '0;
      rd_head_r <= '0;
      wr_tail_r <= '0;
      wr_head_r <= '0;
      wr_error_seen_r <= 1'b0;
    end else begin
      rd_open_r <= rd_open_r + CNT_W'(rd_alloc_fire) - CNT_W'(rd_rsp_fire);
      wr_open_r <= wr_open_r + CNT_W'(wr_alloc_fire) - CNT_W'(wr_rsp_fire);

      // Record a new read and what it must return
      if (rd_alloc_fire) begin
        rd_tail_r <= RD_IDX_W'((rd_tail_r + 1) % READ_ENTRIES);
        exp_known_r[rd_tail_r] <= exp_known && (i_rd_alloc.cls != TRK_REFUSED);
        exp_data_r[rd_tail_r] <= exp_data;
        rd_prot_r[rd_tail_r] <= (i_rd_alloc.cls == TRK_PROT);
        rd_line_r[rd_tail_r] <= i_rd_alloc.line_addr;
        ctr_ok_r[rd_tail_r] <= 1'b0;
        mac_got_r[rd_tail_r] <= 1'b0;
        gh_got_r[rd_tail_r] <= 1'b0;
        mask_got_r[rd_tail_r] <= 1'b0;
        rd_iv_ok_r[rd_tail_r] <= 1'b0;
      end
      if (rd_rsp_fire) begin
        rd_head_r <= RD_IDX_W'((rd_head_r + 1) % READ_ENTRIES);
      end

      // Record a new write
      if (wr_alloc_fire) begin
        wr_tail_r <= WR_IDX_W'((wr_tail_r + 1) % WRITE_ENTRIES);
        wr_line_r[wr_tail_r] <= i_wr_alloc.line_addr;
        wr_data_r[wr_tail_r] <= i_wr_data;
        wr_full_r[wr_tail_r] <= (i_wr_strb == '1) && (i_wr_alloc.cls != TRK_REFUSED);
        wr_addr_r[wr_tail_r] <= i_wr_alloc.line_addr;
        wr_iv_ok_r[wr_tail_r] <= 1'b0;
      end
      if (wr_rsp_fire) begin
        wr_head_r <= WR_IDX_W'((wr_head_r + 1) % WRITE_ENTRIES);
        if (o_wr_rsp_resp != RESP_OKAY) begin
          wr_error_seen_r <= 1'b1;
        end
      end

      // Record the counter, MAC, hash and tag mask of each entry
      if (i_ctr_rsp_valid) begin
        if (i_ctr_rsp.tag[TRK_TAG_W-1]) begin
          wr_iv_ok_r[WR_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          wr_iv_r[WR_IDX_W'(i_ctr_rsp.tag)] <= {
            wr_addr_r[WR_IDX_W'(i_ctr_rsp.tag)], i_ctr_rsp.major, i_ctr_rsp.minor_new
          };
        end else begin
          ctr_ok_r[RD_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          rd_iv_ok_r[RD_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          rd_iv_r[RD_IDX_W'(i_ctr_rsp.tag)] <= {
            rd_line_r[RD_IDX_W'(i_ctr_rsp.tag)], i_ctr_rsp.major, i_ctr_rsp.minor_new
          };
        end
      end
      if (i_mac_rsp_valid && i_mac_rsp.src == MAC_SRC_TRACKER && !i_mac_rsp.tag[TRK_TAG_W-1]) begin
        mac_got_r[RD_IDX_W'(i_mac_rsp.tag)] <= !i_mac_rsp.error;
        mac_r[RD_IDX_W'(i_mac_rsp.tag)] <= i_mac_rsp.mac;
      end
      if (i_gh_rsp_valid && o_gh_rsp_ready && !i_gh_rsp.job[TRK_TAG_W-1]) begin
        gh_got_r[RD_IDX_W'(i_gh_rsp.job)] <= 1'b1;
        hash_r[RD_IDX_W'(i_gh_rsp.job)] <= i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
      end
      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l] && !i_aes_rsp[l].job[TRK_TAG_W-1] &&
            i_aes_rsp[l].counter == 3'd1) begin
          mask_got_r[RD_IDX_W'(i_aes_rsp[l].job)] <= 1'b1;
          mask_r[RD_IDX_W'(i_aes_rsp[l].job)] <= i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
        end
      end
    end
  end

  // Counter tags in use, for the counter cache's rule that a tag is reused
  // only after its answer
  logic [2**TRK_TAG_W-1:0] ctr_open_r;
  logic ctr_req_fire;

  assign ctr_req_fire = o_ctr_req_valid && i_ctr_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_open_r <= '0;
    end else begin
      if (i_ctr_rsp_valid) begin
        ctr_open_r[i_ctr_rsp.tag] <= 1'b0;
      end
      if (ctr_req_fire) begin
        ctr_open_r[o_ctr_req.tag] <= 1'b1;
      end
    end
  end

  a_ctr_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctr_req_fire |-> !ctr_open_r[o_ctr_req.tag] || (i_ctr_rsp_valid && i_ctr_rsp.tag == o_ctr_req.tag))
  else $error("tracker props: counter tag sent again before its answer");

  // Nothing is duplicated
  a_rd_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> rd_open_r != '0)
  else $error("tracker props: read completion without an open read");

  a_wr_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_rsp_valid |-> wr_open_r != '0)
  else $error("tracker props: write completion without an open write");

  a_open_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_open_r <= CNT_W'(READ_ENTRIES) && wr_open_r <= CNT_W'(WRITE_ENTRIES))
  else $error("tracker props: more entries open than the tracker holds");

  // Same-line read after write returns the new data, until a write fails
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_rsp_fire && exp_known_r[rd_head_r] && o_rd_rsp_resp == RESP_OKAY && !wr_error_seen_r
      |-> o_rd_rsp_data == exp_data_r[rd_head_r])
  else $error("tracker props: read after a same-line write returned other data");

  // Protected data leaves with OKAY only behind a verified counter and an equal tag
  a_verified_before_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_rsp_fire && rd_prot_r[rd_head_r] && o_rd_rsp_resp == RESP_OKAY
      |-> ctr_ok_r[rd_head_r] && mac_got_r[rd_head_r] && gh_got_r[rd_head_r] && mask_got_r[rd_head_r]
          && (hash_r[rd_head_r] == (mac_r[rd_head_r] ^ mask_r[rd_head_r])))
  else $error("tracker props: protected data returned without a verified chain");

  // Every pad request carries the counter handed to its entry
  a_iv_from_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aes_fire && !o_aes_req.key.tree && !o_aes_req.raw
      |-> (o_aes_req.job[TRK_TAG_W-1] ?
           (wr_iv_ok_r[WR_IDX_W'(o_aes_req.job)] &&
            o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] == wr_iv_r[WR_IDX_W'(o_aes_req.job)]) :
           (rd_iv_ok_r[RD_IDX_W'(o_aes_req.job)] &&
            o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] == rd_iv_r[RD_IDX_W'(o_aes_req.job)])))
  else $error("tracker props: pad request without the counter of its entry");

endmodule

bind ume_tracker ume_tracker_props #(
    .READ_ENTRIES (READ_ENTRIES),
    .WRITE_ENTRIES(WRITE_ENTRIES)
) u_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rd_alloc_valid(i_rd_alloc_valid),
    .o_rd_alloc_ready(o_rd_alloc_ready),
    .i_rd_alloc      (i_rd_alloc),
    .i_wr_alloc_valid(i_wr_alloc_valid),
    .o_wr_alloc_ready(o_wr_alloc_ready),
    .i_wr_alloc      (i_wr_alloc),
    .i_wr_data       (i_wr_data),
    .i_wr_strb       (i_wr_strb),
    .o_rd_rsp_valid  (o_rd_rsp_valid),
    .i_rd_rsp_ready  (i_rd_rsp_ready),
    .o_rd_rsp_data   (o_rd_rsp_data),
    .o_rd_rsp_resp   (o_rd_rsp_resp),
    .o_wr_rsp_valid  (o_wr_rsp_valid),
    .i_wr_rsp_ready  (i_wr_rsp_ready),
    .o_wr_rsp_resp   (o_wr_rsp_resp),
    .o_ctr_req_valid (o_ctr_req_valid),
    .i_ctr_req_ready (i_ctr_req_ready),
    .o_ctr_req       (o_ctr_req),
    .i_ctr_rsp_valid (i_ctr_rsp_valid),
    .i_ctr_rsp       (i_ctr_rsp),
    .i_mac_rsp_valid (i_mac_rsp_valid),
    .i_mac_rsp       (i_mac_rsp),
    .o_aes_req_valid (o_aes_req_valid),
    .i_aes_req_ready (i_aes_req_ready),
    .o_aes_req       (o_aes_req),
    .i_aes_rsp_valid (i_aes_rsp_valid),
    .o_aes_rsp_ready (o_aes_rsp_ready),
    .i_aes_rsp       (i_aes_rsp),
    .i_gh_rsp_valid  (i_gh_rsp_valid),
    .o_gh_rsp_ready  (o_gh_rsp_ready),
    .i_gh_rsp        (i_gh_rsp)
);
