// Tracker properties

module ume_tracker_props
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_rd_alloc_valid,
    input logic                  o_rd_alloc_ready,
    input trk_alloc_t            i_rd_alloc,
    input logic [      ID_W-1:0] i_rd_alloc_id,
    input logic                  i_rd_alloc_last,
    input logic [  RD_IDX_W-1:0] o_rd_alloc_idx,
    input logic                  i_wr_alloc_valid,
    input logic                  o_wr_alloc_ready,
    input trk_alloc_t            i_wr_alloc,
    input logic [      ID_W-1:0] i_wr_alloc_id,
    input logic [  WR_IDX_W-1:0] o_wr_alloc_idx,
    input logic                  i_wr_data_valid,
    input logic [  WR_IDX_W-1:0] i_wr_data_idx,
    input line_t                 i_wr_data,
    input logic [LINE_BYTES-1:0] i_wr_strb,

    input logic                o_rd_rsp_valid,
    input logic                i_rd_rsp_ready,
    input logic [RD_IDX_W-1:0] o_rd_rsp_idx,
    input line_t               o_rd_rsp_data,
    input axi_resp_e           o_rd_rsp_resp,
    input logic                o_wr_rsp_valid,
    input logic                i_wr_rsp_ready,
    input logic [WR_IDX_W-1:0] o_wr_rsp_idx,
    input axi_resp_e           o_wr_rsp_resp,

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

  localparam int unsigned IV_FIELD_W = LINE_ADDR_W + MAJOR_W + MINOR_W;
  localparam int unsigned WRITE_BIT = TRK_TAG_W - 1;
  localparam int unsigned OLD_BIT = TRK_TAG_W - 2;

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

  // Entries in flight, by index
  logic [READ_ENTRIES-1:0] rd_open_r;
  logic [WRITE_ENTRIES-1:0] wr_open_r;
  logic [READ_ENTRIES-1:0][READ_ENTRIES-1:0] rd_older_r;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] wr_older_r;
  logic [READ_ENTRIES-1:0][ID_W-1:0] rd_id_r;
  logic [WRITE_ENTRIES-1:0][ID_W-1:0] wr_id_r;
  logic [READ_ENTRIES-1:0] rd_last_r;
  logic rd_mid_burst_r;
  logic [ID_W-1:0] rd_burst_id_r;

  // Write data and the youngest write of each line
  line_addr_t wr_line_r[WRITE_ENTRIES];
  logic wr_refused_r[WRITE_ENTRIES];
  logic [WRITE_ENTRIES-1:0] wr_data_in_r;
  logic [WRITE_ENTRIES-1:0] wr_superseded_r;
  line_t wr_data_r[WRITE_ENTRIES];
  logic wr_full_r[WRITE_ENTRIES];
  logic wr_error_seen_r;

  // Expected data of each read
  logic exp_wait_r[READ_ENTRIES];
  logic [WR_IDX_W-1:0] exp_widx_r[READ_ENTRIES];
  logic exp_known_r[READ_ENTRIES];
  line_t exp_data_r[READ_ENTRIES];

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
  logic rd_iv_ok_r[READ_ENTRIES];
  logic wr_iv_ok_r[WRITE_ENTRIES];
  iv_field_t rd_iv_r[READ_ENTRIES];
  iv_field_t wr_iv_r[WRITE_ENTRIES];
  iv_field_t wr_old_iv_r[WRITE_ENTRIES];

  // Find the youngest write to the line of a new read
  logic exp_found;
  logic [WR_IDX_W-1:0] exp_widx;

  always_comb begin
    exp_found = 1'b0;
    exp_widx = '0;
    for (int unsigned w = 0; w < WRITE_ENTRIES; w++) begin
      if (wr_open_r[w] && !wr_superseded_r[w] && (wr_line_r[w] == i_rd_alloc.line_addr)) begin
        exp_found = 1'b1;
        exp_widx = WR_IDX_W'(w);
      end
    end
    if (wr_alloc_fire && (i_wr_alloc.line_addr == i_rd_alloc.line_addr)) begin
      exp_found = 1'b1;
      exp_widx = o_wr_alloc_idx;
    end
  end

  // Check that no older entry of the same ID is still open
  logic rd_order_ok;
  logic wr_order_ok;

  always_comb begin
    rd_order_ok = 1'b1;
    wr_order_ok = 1'b1;
    for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
      if (rd_open_r[e] && rd_older_r[e][o_rd_rsp_idx] && (rd_id_r[e] == rd_id_r[o_rd_rsp_idx])) begin
        rd_order_ok = 1'b0;
      end
    end
    for (int unsigned e = 0; e < WRITE_ENTRIES; e++) begin
      if (wr_open_r[e] && wr_older_r[e][o_wr_rsp_idx] && (wr_id_r[e] == wr_id_r[o_wr_rsp_idx])) begin
        wr_order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
      wr_data_in_r <= '0;
      wr_superseded_r <= '0;
      rd_mid_burst_r <= 1'b0;
      wr_error_seen_r <= 1'b0;
    end else begin
      // Close completed entries
      if (rd_rsp_fire) begin
        rd_open_r[o_rd_rsp_idx] <= 1'b0;
        rd_mid_burst_r <= !rd_last_r[o_rd_rsp_idx];
        rd_burst_id_r <= rd_id_r[o_rd_rsp_idx];
      end
      if (wr_rsp_fire) begin
        wr_open_r[o_wr_rsp_idx] <= 1'b0;
        if (o_wr_rsp_resp != RESP_OKAY) begin
          wr_error_seen_r <= 1'b1;
        end
      end

      // Take write data by entry index
      if (i_wr_data_valid) begin
        wr_data_in_r[i_wr_data_idx] <= 1'b1;
        wr_data_r[i_wr_data_idx] <= i_wr_data;
        wr_full_r[i_wr_data_idx] <= (i_wr_strb == '1) && !wr_refused_r[i_wr_data_idx];
        for (int unsigned r = 0; r < READ_ENTRIES; r++) begin
          if (exp_wait_r[r] && (exp_widx_r[r] == i_wr_data_idx)) begin
            exp_wait_r[r] <= 1'b0;
            exp_known_r[r] <= (i_wr_strb == '1) && !wr_refused_r[i_wr_data_idx];
            exp_data_r[r] <= i_wr_data;
          end
        end
      end

      // Record the counter, MAC, hash and tag mask of each entry
      if (i_ctr_rsp_valid) begin
        if (i_ctr_rsp.tag[WRITE_BIT]) begin
          wr_iv_ok_r[WR_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          wr_iv_r[WR_IDX_W'(i_ctr_rsp.tag)] <= {
            wr_line_r[WR_IDX_W'(i_ctr_rsp.tag)], i_ctr_rsp.major, i_ctr_rsp.minor_new
          };
          wr_old_iv_r[WR_IDX_W'(i_ctr_rsp.tag)] <= {
            wr_line_r[WR_IDX_W'(i_ctr_rsp.tag)],
            i_ctr_rsp.major_old,
            i_ctr_rsp.minor_old
          };
        end else begin
          ctr_ok_r[RD_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          rd_iv_ok_r[RD_IDX_W'(i_ctr_rsp.tag)] <= (i_ctr_rsp.status == CTR_ST_OK);
          rd_iv_r[RD_IDX_W'(i_ctr_rsp.tag)] <= {
            rd_line_r[RD_IDX_W'(i_ctr_rsp.tag)], i_ctr_rsp.major, i_ctr_rsp.minor_new
          };
        end
      end
      if (i_mac_rsp_valid && i_mac_rsp.src == MAC_SRC_TRACKER && !i_mac_rsp.tag[WRITE_BIT]) begin
        mac_got_r[RD_IDX_W'(i_mac_rsp.tag)] <= !i_mac_rsp.error;
        mac_r[RD_IDX_W'(i_mac_rsp.tag)] <= i_mac_rsp.mac;
      end
      if (i_gh_rsp_valid && o_gh_rsp_ready && !i_gh_rsp.job[WRITE_BIT]) begin
        gh_got_r[RD_IDX_W'(i_gh_rsp.job)] <= 1'b1;
        hash_r[RD_IDX_W'(i_gh_rsp.job)] <= i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
      end
      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l] && !i_aes_rsp[l].job[WRITE_BIT] &&
            i_aes_rsp[l].counter == 3'd1) begin
          mask_got_r[RD_IDX_W'(i_aes_rsp[l].job)] <= 1'b1;
          mask_r[RD_IDX_W'(i_aes_rsp[l].job)] <= i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
        end
      end

      // Open a new read, clean, with what it must return
      if (rd_alloc_fire) begin
        rd_open_r[o_rd_alloc_idx] <= 1'b1;
        rd_id_r[o_rd_alloc_idx] <= i_rd_alloc_id;
        rd_last_r[o_rd_alloc_idx] <= i_rd_alloc_last;
        for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
          rd_older_r[e][o_rd_alloc_idx] <= rd_open_r[e];
          rd_older_r[o_rd_alloc_idx][e] <= 1'b0;
        end
        exp_known_r[o_rd_alloc_idx] <= 1'b0;
        exp_wait_r[o_rd_alloc_idx] <= 1'b0;
        exp_widx_r[o_rd_alloc_idx] <= exp_widx;
        if (exp_found && (i_rd_alloc.cls != TRK_REFUSED)) begin
          if (wr_alloc_fire && (exp_widx == o_wr_alloc_idx) &&
              (i_wr_alloc.line_addr == i_rd_alloc.line_addr)) begin
            exp_wait_r[o_rd_alloc_idx] <= (i_wr_alloc.cls != TRK_REFUSED);
          end else if (i_wr_data_valid && (i_wr_data_idx == exp_widx)) begin
            exp_known_r[o_rd_alloc_idx] <= (i_wr_strb == '1) && !wr_refused_r[exp_widx];
            exp_data_r[o_rd_alloc_idx] <= i_wr_data;
          end else if (wr_data_in_r[exp_widx]) begin
            exp_known_r[o_rd_alloc_idx] <= wr_full_r[exp_widx];
            exp_data_r[o_rd_alloc_idx] <= wr_data_r[exp_widx];
          end else begin
            exp_wait_r[o_rd_alloc_idx] <= 1'b1;
          end
        end
        rd_prot_r[o_rd_alloc_idx] <= (i_rd_alloc.cls == TRK_PROT);
        rd_line_r[o_rd_alloc_idx] <= i_rd_alloc.line_addr;
        ctr_ok_r[o_rd_alloc_idx] <= 1'b0;
        mac_got_r[o_rd_alloc_idx] <= 1'b0;
        gh_got_r[o_rd_alloc_idx] <= 1'b0;
        mask_got_r[o_rd_alloc_idx] <= 1'b0;
        rd_iv_ok_r[o_rd_alloc_idx] <= 1'b0;
      end

      // Open a new write, which hides the older ones of its line
      if (wr_alloc_fire) begin
        wr_open_r[o_wr_alloc_idx] <= 1'b1;
        wr_id_r[o_wr_alloc_idx] <= i_wr_alloc_id;
        for (int unsigned e = 0; e < WRITE_ENTRIES; e++) begin
          wr_older_r[e][o_wr_alloc_idx] <= wr_open_r[e];
          wr_older_r[o_wr_alloc_idx][e] <= 1'b0;
          if (wr_line_r[e] == i_wr_alloc.line_addr) begin
            wr_superseded_r[e] <= 1'b1;
          end
        end
        wr_superseded_r[o_wr_alloc_idx] <= 1'b0;
        wr_data_in_r[o_wr_alloc_idx] <= 1'b0;
        wr_line_r[o_wr_alloc_idx] <= i_wr_alloc.line_addr;
        wr_refused_r[o_wr_alloc_idx] <= (i_wr_alloc.cls == TRK_REFUSED);
        wr_iv_ok_r[o_wr_alloc_idx] <= 1'b0;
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

  // A write sends its increment only with its data in, and no counter request
  // is out for the same line that the chain should have waited for
  line_addr_t ctr_req_line;
  logic ctr_line_wr_open;
  logic ctr_line_rd_open;

  always_comb begin
    ctr_req_line = o_ctr_req.tag[WRITE_BIT] ? wr_line_r[WR_IDX_W'(o_ctr_req.tag)] :
        rd_line_r[RD_IDX_W'(o_ctr_req.tag)];
    ctr_line_wr_open = 1'b0;
    ctr_line_rd_open = 1'b0;
    for (int unsigned w = 0; w < WRITE_ENTRIES; w++) begin
      if (ctr_open_r[{1'b1, (TRK_TAG_W - 1)'(w)}] && (wr_line_r[w] == ctr_req_line) &&
          (o_ctr_req.tag != {1'b1, (TRK_TAG_W - 1)'(w)})) begin
        ctr_line_wr_open = 1'b1;
      end
    end
    for (int unsigned r = 0; r < READ_ENTRIES; r++) begin
      if (ctr_open_r[{1'b0, (TRK_TAG_W - 1)'(r)}] && (rd_line_r[r] == ctr_req_line) &&
          (o_ctr_req.tag != {1'b0, (TRK_TAG_W - 1)'(r)})) begin
        ctr_line_rd_open = 1'b1;
      end
    end
  end

  a_inc_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctr_req_fire && o_ctr_req.tag[WRITE_BIT] |-> wr_data_in_r[WR_IDX_W'(o_ctr_req.tag)])
  else $error("tracker props: increment sent before its write data");

  a_ctr_line_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctr_req_fire |-> !ctr_line_wr_open && (!o_ctr_req.tag[WRITE_BIT] || !ctr_line_rd_open))
  else $error("tracker props: counter request sent while one of its line is out");

  // Nothing is duplicated
  a_rd_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_alloc_fire |-> !rd_open_r[o_rd_alloc_idx])
  else $error("tracker props: read allocated to an open entry");

  a_wr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_alloc_fire |-> !wr_open_r[o_wr_alloc_idx])
  else $error("tracker props: write allocated to an open entry");

  a_rd_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> rd_open_r[o_rd_rsp_idx])
  else $error("tracker props: read completion without an open read");

  a_wr_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_rsp_valid |-> wr_open_r[o_wr_rsp_idx])
  else $error("tracker props: write completion without an open write");

  a_wr_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_data_valid |-> wr_open_r[i_wr_data_idx] && !wr_data_in_r[i_wr_data_idx])
  else $error("tracker props: write data for an entry that is not waiting for it");

  a_wr_rsp_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_rsp_valid |-> wr_data_in_r[o_wr_rsp_idx])
  else $error("tracker props: write completion before its data");

  // Completions in allocation order per ID, a burst without breaks
  a_rd_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> rd_order_ok)
  else $error("tracker props: read completion ahead of an older read of its ID");

  a_wr_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_rsp_valid |-> wr_order_ok)
  else $error("tracker props: write completion ahead of an older write of its ID");

  a_rd_burst_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_rsp_valid && rd_mid_burst_r |-> rd_id_r[o_rd_rsp_idx] == rd_burst_id_r)
  else $error("tracker props: another ID broke into a read burst");

  // Same-line read after write returns the new data, until a write fails
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_rsp_fire && exp_known_r[o_rd_rsp_idx] && o_rd_rsp_resp == RESP_OKAY && !wr_error_seen_r
      |-> o_rd_rsp_data == exp_data_r[o_rd_rsp_idx])
  else $error("tracker props: read after a same-line write returned other data");

  // Protected data leaves with OKAY only behind a verified counter and an equal tag
  a_verified_before_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_rsp_fire && rd_prot_r[o_rd_rsp_idx] && o_rd_rsp_resp == RESP_OKAY
      |-> ctr_ok_r[o_rd_rsp_idx] && mac_got_r[o_rd_rsp_idx] && gh_got_r[o_rd_rsp_idx]
          && mask_got_r[o_rd_rsp_idx]
          && (hash_r[o_rd_rsp_idx] == (mac_r[o_rd_rsp_idx] ^ mask_r[o_rd_rsp_idx])))
  else $error("tracker props: protected data returned without a verified chain");

  // Every pad request carries the counter and address of its entry; the old
  // line of a partial write uses the counter it was written under
  a_iv_from_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aes_fire && !o_aes_req.key.tree && !o_aes_req.raw
      |-> (o_aes_req.job[WRITE_BIT] ?
           (wr_iv_ok_r[WR_IDX_W'(o_aes_req.job)] &&
            o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] ==
            (o_aes_req.job[OLD_BIT] ? wr_old_iv_r[WR_IDX_W'(o_aes_req.job)] :
                                      wr_iv_r[WR_IDX_W'(o_aes_req.job)])) :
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
    .i_rd_alloc_id   (i_rd_alloc_id),
    .i_rd_alloc_last (i_rd_alloc_last),
    .o_rd_alloc_idx  (o_rd_alloc_idx),
    .i_wr_alloc_valid(i_wr_alloc_valid),
    .o_wr_alloc_ready(o_wr_alloc_ready),
    .i_wr_alloc      (i_wr_alloc),
    .i_wr_alloc_id   (i_wr_alloc_id),
    .o_wr_alloc_idx  (o_wr_alloc_idx),
    .i_wr_data_valid (i_wr_data_valid),
    .i_wr_data_idx   (i_wr_data_idx),
    .i_wr_data       (i_wr_data),
    .i_wr_strb       (i_wr_strb),
    .o_rd_rsp_valid  (o_rd_rsp_valid),
    .i_rd_rsp_ready  (i_rd_rsp_ready),
    .o_rd_rsp_idx    (o_rd_rsp_idx),
    .o_rd_rsp_data   (o_rd_rsp_data),
    .o_rd_rsp_resp   (o_rd_rsp_resp),
    .o_wr_rsp_valid  (o_wr_rsp_valid),
    .i_wr_rsp_ready  (i_wr_rsp_ready),
    .o_wr_rsp_idx    (o_wr_rsp_idx),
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
