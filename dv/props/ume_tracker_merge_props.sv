// Tracker partial-write merge properties

module ume_tracker_merge_props
  import ume_pkg::*;
#(
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_wr_alloc_valid,
    input logic                  o_wr_alloc_ready,
    input trk_alloc_t            i_wr_alloc,
    input logic [  WR_IDX_W-1:0] o_wr_alloc_idx,
    input logic                  i_wr_data_valid,
    input logic [  WR_IDX_W-1:0] i_wr_data_idx,
    input line_t                 i_wr_data,
    input logic [LINE_BYTES-1:0] i_wr_strb,
    input logic                  o_wr_rsp_valid,
    input logic                  i_wr_rsp_ready,
    input logic [  WR_IDX_W-1:0] o_wr_rsp_idx,
    input axi_resp_e             o_wr_rsp_resp,

    input logic i_mac_rsp_valid,
    input mac_rsp_t i_mac_rsp,
    input logic [AES_LANES-1:0] i_aes_rsp_valid,
    input logic [AES_LANES-1:0] o_aes_rsp_ready,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,
    input logic i_gh_rsp_valid,
    input logic o_gh_rsp_ready,
    input gh_rsp_t i_gh_rsp,
    input logic [CHANNELS-1:0] o_dn_req_valid,
    input logic [CHANNELS-1:0] i_dn_req_ready,
    input dn_req_t [CHANNELS-1:0] o_dn_req,
    input logic i_dn_rsp_valid,
    input dn_rsp_t i_dn_rsp
);

  localparam int unsigned WRITE_BIT = TRK_TAG_W - 1;
  localparam int unsigned OLD_BIT = TRK_TAG_W - 2;

  typedef logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] blocks_t;

  // New bytes, old line and its check per write entry, by tag
  logic [WRITE_ENTRIES-1:0] prot_r;
  line_t data_r[WRITE_ENTRIES];
  logic [LINE_BYTES-1:0] strb_r[WRITE_ENTRIES];
  line_t old_text_r[WRITE_ENTRIES];
  logic [WRITE_ENTRIES-1:0][BEATS_PER_LINE-1:0] old_beats_r;
  blocks_t old_pads_r[WRITE_ENTRIES];
  blocks_t new_pads_r[WRITE_ENTRIES];
  mac_t old_mask_r[WRITE_ENTRIES];
  mac_t old_mac_r[WRITE_ENTRIES];
  mac_t old_hash_r[WRITE_ENTRIES];
  logic [WRITE_ENTRIES-1:0] old_mac_got_r;
  logic [WRITE_ENTRIES-1:0] old_hash_got_r;
  logic [WRITE_ENTRIES-1:0] old_mask_got_r;

  logic [WRITE_ENTRIES-1:0] partial;
  logic [WRITE_ENTRIES-1:0] old_pass;
  logic [CHANNELS-1:0] dn_write_fire;
  logic [CHANNELS-1:0][WR_IDX_W-1:0] dn_entry;
  line_t [CHANNELS-1:0] merged;
  line_t [CHANNELS-1:0] sealed;

  always_comb begin
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      partial[e]  = prot_r[e] && (strb_r[e] != '1);
      old_pass[e] = old_mac_got_r[e] && old_hash_got_r[e] && old_mask_got_r[e] &&
          (old_beats_r[e] == '1) && (old_hash_r[e] == (old_mac_r[e] ^ old_mask_r[e]));
    end
  end

  // Decrypt the old line, then lay the strobed bytes over it, on each port
  for (genvar c = 0; c < CHANNELS; c++) begin : g_port
    assign dn_write_fire[c] = o_dn_req_valid[c] && i_dn_req_ready[c] &&
        o_dn_req[c].cls == DN_DATA_WR && o_dn_req[c].tag[WRITE_BIT] && !o_dn_req[c].tag[OLD_BIT];
    assign dn_entry[c] = WR_IDX_W'(o_dn_req[c].tag);

    always_comb begin
      merged[c] = old_text_r[dn_entry[c]] ^ blocks_to_line(old_pads_r[dn_entry[c]]);
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (strb_r[dn_entry[c]][b]) begin
          merged[c][8*b+:8] = data_r[dn_entry[c]][8*b+:8];
        end
      end
      sealed[c] = merged[c] ^ blocks_to_line(new_pads_r[dn_entry[c]]);
    end

    // A partial protected write stores its strobed bytes over the old line,
    // encrypted under its new counter, and only once the old line has passed
    a_merge_after_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dn_write_fire[c] && partial[dn_entry[c]] |-> old_pass[dn_entry[c]])
    else $error("tracker merge props: partial write stored before its old line passed");

    a_merge_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dn_write_fire[c] && partial[dn_entry[c]] |->
            o_dn_req[c].strb == '1 && o_dn_req[c].data == sealed[c])
    else $error("tracker merge props: merged line differs from the new bytes over the old line");
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_alloc_valid && o_wr_alloc_ready) begin
      prot_r[o_wr_alloc_idx] <= (i_wr_alloc.cls == TRK_PROT);
      old_beats_r[o_wr_alloc_idx] <= '0;
      old_mac_got_r[o_wr_alloc_idx] <= 1'b0;
      old_hash_got_r[o_wr_alloc_idx] <= 1'b0;
      old_mask_got_r[o_wr_alloc_idx] <= 1'b0;
    end
    if (i_wr_data_valid) begin
      data_r[i_wr_data_idx] <= i_wr_data;
      strb_r[i_wr_data_idx] <= i_wr_strb;
    end

    // Old line read back for a merge
    if (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.tag[WRITE_BIT] && i_dn_rsp.tag[OLD_BIT]) begin
      old_text_r[WR_IDX_W'(i_dn_rsp.tag)][i_dn_rsp.beat*DATA_W+:DATA_W] <= i_dn_rsp.data;
      old_beats_r[WR_IDX_W'(i_dn_rsp.tag)][i_dn_rsp.beat] <= (i_dn_rsp.resp == RESP_OKAY);
    end

    // Its stored tag and hash
    if (i_mac_rsp_valid && i_mac_rsp.src == MAC_SRC_TRACKER && i_mac_rsp.tag[WRITE_BIT] &&
        i_mac_rsp.tag[OLD_BIT]) begin
      old_mac_got_r[WR_IDX_W'(i_mac_rsp.tag)] <= !i_mac_rsp.error;
      old_mac_r[WR_IDX_W'(i_mac_rsp.tag)] <= i_mac_rsp.mac;
    end
    if (i_gh_rsp_valid && o_gh_rsp_ready && i_gh_rsp.job[WRITE_BIT] && i_gh_rsp.job[OLD_BIT]) begin
      old_hash_got_r[WR_IDX_W'(i_gh_rsp.job)] <= 1'b1;
      old_hash_r[WR_IDX_W'(i_gh_rsp.job)] <= i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
    end

    // Pads and mask under the old and the new counter
    for (int l = 0; l < AES_LANES; l++) begin
      if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l] && i_aes_rsp[l].job[WRITE_BIT]) begin
        if (i_aes_rsp[l].job[OLD_BIT] && i_aes_rsp[l].counter == 3'd1) begin
          old_mask_got_r[WR_IDX_W'(i_aes_rsp[l].job)] <= 1'b1;
          old_mask_r[WR_IDX_W'(i_aes_rsp[l].job)] <= i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
        end
        for (int b = 0; b < BLOCKS_PER_LINE; b++) begin
          if (i_aes_rsp[l].counter == 3'(b + 2)) begin
            if (i_aes_rsp[l].job[OLD_BIT]) begin
              old_pads_r[WR_IDX_W'(i_aes_rsp[l].job)][b] <= i_aes_rsp[l].result;
            end else begin
              new_pads_r[WR_IDX_W'(i_aes_rsp[l].job)][b] <= i_aes_rsp[l].result;
            end
          end
        end
      end
    end
  end

  // A partial write whose old line failed answers SLVERR
  a_merge_fail_slverr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_rsp_valid && partial[o_wr_rsp_idx] && old_hash_got_r[o_wr_rsp_idx] &&
          old_mac_got_r[o_wr_rsp_idx] && old_mask_got_r[o_wr_rsp_idx] && !old_pass[o_wr_rsp_idx]
      |-> o_wr_rsp_resp == RESP_SLVERR)
  else $error("tracker merge props: partial write over a failed line answered OKAY");

endmodule

bind ume_tracker ume_tracker_merge_props #(
    .WRITE_ENTRIES(WRITE_ENTRIES)
) u_merge_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_wr_alloc_valid(i_wr_alloc_valid),
    .o_wr_alloc_ready(o_wr_alloc_ready),
    .i_wr_alloc      (i_wr_alloc),
    .o_wr_alloc_idx  (o_wr_alloc_idx),
    .i_wr_data_valid (i_wr_data_valid),
    .i_wr_data_idx   (i_wr_data_idx),
    .i_wr_data       (i_wr_data),
    .i_wr_strb       (i_wr_strb),
    .o_wr_rsp_valid  (o_wr_rsp_valid),
    .i_wr_rsp_ready  (i_wr_rsp_ready),
    .o_wr_rsp_idx    (o_wr_rsp_idx),
    .o_wr_rsp_resp   (o_wr_rsp_resp),
    .i_mac_rsp_valid (i_mac_rsp_valid),
    .i_mac_rsp       (i_mac_rsp),
    .i_aes_rsp_valid (i_aes_rsp_valid),
    .o_aes_rsp_ready (o_aes_rsp_ready),
    .i_aes_rsp       (i_aes_rsp),
    .i_gh_rsp_valid  (i_gh_rsp_valid),
    .o_gh_rsp_ready  (o_gh_rsp_ready),
    .i_gh_rsp        (i_gh_rsp),
    .o_dn_req_valid  (o_dn_req_valid),
    .i_dn_req_ready  (i_dn_req_ready),
    .o_dn_req        (o_dn_req),
    .i_dn_rsp_valid  (i_dn_rsp_valid),
    .i_dn_rsp        (i_dn_rsp)
);
