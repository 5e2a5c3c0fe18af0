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
    input logic [AES_LANES-1:0] i_aes_rsp_valid,
    input logic [AES_LANES-1:0] o_aes_rsp_ready,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,
    input logic o_gh_req_valid,
    input logic i_gh_req_ready,
    input gh_req_t o_gh_req,
    input logic i_gh_rsp_valid,
    input gh_rsp_t i_gh_rsp,
    input logic o_mac_req_valid,
    input logic i_mac_req_ready,
    input mac_req_t o_mac_req,
    input logic o_dn_req_valid,
    input logic i_dn_req_ready,
    input dn_req_t o_dn_req,
    input logic i_dn_rsp_valid,
    input dn_rsp_t i_dn_rsp,
    input logic i_mac_rsp_valid,
    input mac_rsp_t i_mac_rsp,
    input logic o_err_valid,
    input err_evt_t o_err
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
  key_id_t key_id_r;
  major_t old_major_r;
  major_t new_major_r;
  page_minors_t minors_r;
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
        key_id_r <= i_req.key_id;
        old_major_r <= i_req.old_major;
        new_major_r <= i_req.new_major;
        minors_r <= i_req.old_minor;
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


  // Answers per line of the page: the old line, its tag, masks, pads and hash
  localparam int unsigned JOBS = 2 ** JOB_W;
  localparam logic [BLOCKS_PER_LINE:0] ALL_BLOCKS = '1;

  line_t text_r[LINES_PER_PAGE];
  logic [LINES_PER_PAGE-1:0] read_ok_r;
  logic [LINES_PER_PAGE-1:0] read_bad_r;
  logic [LINES_PER_PAGE-1:0][BEATS_PER_LINE-1:0] beats_r;
  mac_t tag_r[LINES_PER_PAGE];
  logic [LINES_PER_PAGE-1:0] tag_got_r;
  mac_t mask_r[2][LINES_PER_PAGE];
  logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] pads_r[2][LINES_PER_PAGE];
  logic [BLOCKS_PER_LINE:0] got_r[2][LINES_PER_PAGE];
  mac_t hash_r[LINES_PER_PAGE];
  logic [LINES_PER_PAGE-1:0] hash_got_r;
  logic err_seen_r;
  line_idx_t read_line_r[TAGS];
  line_idx_t mac_line_r[2 ** TRK_TAG_W];
  logic mac_write_r[2 ** TRK_TAG_W];
  line_idx_t aes_job_line_r[JOBS];
  logic aes_job_new_r[JOBS];
  line_idx_t gh_job_line_r[JOBS];
  logic gh_job_old_r[JOBS];

  logic dn_read_fire;
  logic mac_store_fire;
  logic gh_fire;
  line_idx_t gh_line;
  logic gh_old;

  assign dn_read_fire = o_dn_req_valid && i_dn_req_ready && o_dn_req.cls == DN_DATA_RD;
  assign mac_store_fire = o_mac_req_valid && i_mac_req_ready && o_mac_req.write;
  assign gh_fire = o_gh_req_valid && i_gh_req_ready;

  function automatic logic checked(input line_idx_t line);
    return read_ok_r[line] && tag_got_r[line] && hash_got_r[line] && got_r[0][line] == ALL_BLOCKS &&
        ((hash_r[line] ^ mask_r[0][line]) == tag_r[line]);
  endfunction

  // Find the line whose old text a hash request carries
  always_comb begin
    gh_line = '0;
    gh_old  = 1'b0;
    for (int l = 0; l < LINES_PER_PAGE; l++) begin
      if (read_ok_r[l] && o_gh_req.data == text_r[l]) begin
        gh_line = line_idx_t'(l);
        gh_old  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r <= 1'b0;
      read_ok_r <= '0;
    end else begin
      if (accept) begin
        err_seen_r <= 1'b0;
        read_ok_r <= '0;
        read_bad_r <= '0;
        beats_r <= '0;
        tag_got_r <= '0;
        hash_got_r <= '0;
        for (int l = 0; l < LINES_PER_PAGE; l++) begin
          got_r[0][l] <= '0;
          got_r[1][l] <= '0;
        end
      end else begin
        if (o_err_valid) begin
          err_seen_r <= 1'b1;
        end

        // Old line, beat by beat
        if (dn_read_fire) begin
          read_line_r[o_dn_req.tag] <= dn_line;
          beats_r[dn_line] <= '0;
          read_bad_r[dn_line] <= 1'b0;
        end
        if (i_dn_rsp_valid && !i_dn_rsp.write) begin
          text_r[read_line_r[i_dn_rsp.tag]][i_dn_rsp.beat*DATA_W+:DATA_W] <= i_dn_rsp.data;
          beats_r[read_line_r[i_dn_rsp.tag]][i_dn_rsp.beat] <= 1'b1;
          if (i_dn_rsp.resp != RESP_OKAY) begin
            read_bad_r[read_line_r[i_dn_rsp.tag]] <= 1'b1;
          end else if (beats_r[read_line_r[i_dn_rsp.tag]] != '0 &&
                       !read_bad_r[read_line_r[i_dn_rsp.tag]]) begin
            read_ok_r[read_line_r[i_dn_rsp.tag]] <= 1'b1;
          end
        end

        // Stored tag
        if (o_mac_req_valid && i_mac_req_ready) begin
          mac_line_r[o_mac_req.tag]  <= o_mac_req.line[LINE_IN_PAGE_W-1:0];
          mac_write_r[o_mac_req.tag] <= o_mac_req.write;
        end
        if (i_mac_rsp_valid && !i_mac_rsp.error && !mac_write_r[i_mac_rsp.tag]) begin
          tag_got_r[mac_line_r[i_mac_rsp.tag]] <= 1'b1;
          tag_r[mac_line_r[i_mac_rsp.tag]] <= i_mac_rsp.mac;
        end

        // Masks and pads under the old and the new counter
        if (aes_fire) begin
          aes_job_line_r[o_aes_req.job] <= aes_line;
          aes_job_new_r[o_aes_req.job] <= (o_aes_req.data[BLOCK_W-1-:IV_FIELD_W] !=
                                           {page_addr_r, aes_line, old_major_r, minors_r[aes_line]});
        end
        for (int l = 0; l < AES_LANES; l++) begin
          if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l]) begin
            for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
              if (i_aes_rsp[l].counter == 3'(n + 1)) begin
                got_r[aes_job_new_r[i_aes_rsp[l].job]][aes_job_line_r[i_aes_rsp[l].job]][n] <= 1'b1;
              end
            end
            if (i_aes_rsp[l].counter == 3'd1) begin
              mask_r[aes_job_new_r[i_aes_rsp[l].job]][aes_job_line_r[i_aes_rsp[l].job]] <=
                  i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
            end
            for (int b = 0; b < BLOCKS_PER_LINE; b++) begin
              if (i_aes_rsp[l].counter == 3'(b + 2)) begin
                pads_r[aes_job_new_r[i_aes_rsp[l].job]][aes_job_line_r[i_aes_rsp[l].job]][b] <=
                    i_aes_rsp[l].result;
              end
            end
          end
        end

        // Hash of the old line
        if (gh_fire) begin
          gh_job_line_r[o_gh_req.job] <= gh_line;
          gh_job_old_r[o_gh_req.job]  <= gh_old;
        end
        if (i_gh_rsp_valid && gh_job_old_r[i_gh_rsp.job]) begin
          hash_got_r[gh_job_line_r[i_gh_rsp.job]] <= 1'b1;
          hash_r[gh_job_line_r[i_gh_rsp.job]] <= i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
        end
      end
    end
  end

  // Read each other line again only after a failed read
  a_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_read_fire |-> active_r && !read_ok_r[dn_line])
  else $error("reenc props: line read again after a good read");

  // Write a line only once its old copy has passed the check
  a_write_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_write_fire |-> checked(dn_line))
  else $error("reenc props: line written before its old copy was checked");

  // The line written is the old plaintext under the new pads
  a_write_new_pads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dn_write_fire |-> got_r[1][dn_line] == ALL_BLOCKS && o_dn_req.strb == '1 &&
          o_dn_req.data == (text_r[dn_line] ^ blocks_to_line(pads_r[0][dn_line]) ^
                            blocks_to_line(pads_r[1][dn_line])))
  else $error("reenc props: line written with data other than the old text under the new pads");

  // Nothing is written once an error is reported
  a_quiet_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid || err_seen_r |-> !dn_write_fire && !mac_store_fire)
  else $error("reenc props: write after a reported error");

  // A failed check is reported with its line
  a_fail_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && o_err.cause == CAUSE_REENC_TAG |->
          !checked(o_err.addr[LINE_OFS_W+:LINE_IN_PAGE_W]) &&
          o_err.addr[ADDR_W-1:LINE_OFS_W+LINE_IN_PAGE_W] == page_addr_r)
  else $error("reenc props: tag error reported for a line that passed");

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

  // Pads and hashes use the page's own key slot
  a_page_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aes_fire |-> !o_aes_req.key.tree && o_aes_req.key.slot == key_id_r) and
      (gh_fire |-> !o_gh_req.key.tree && o_gh_req.key.slot == key_id_r))
  else $error("reenc props: cipher request under a key other than the page's");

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
    .i_aes_rsp_valid(i_aes_rsp_valid),
    .o_aes_rsp_ready(o_aes_rsp_ready),
    .i_aes_rsp      (i_aes_rsp),
    .o_gh_req_valid (o_gh_req_valid),
    .i_gh_req_ready (i_gh_req_ready),
    .o_gh_req       (o_gh_req),
    .i_gh_rsp_valid (i_gh_rsp_valid),
    .i_gh_rsp       (i_gh_rsp),
    .o_mac_req_valid(o_mac_req_valid),
    .i_mac_req_ready(i_mac_req_ready),
    .o_mac_req      (o_mac_req),
    .o_dn_req_valid (o_dn_req_valid),
    .i_dn_req_ready (i_dn_req_ready),
    .o_dn_req       (o_dn_req),
    .i_dn_rsp_valid (i_dn_rsp_valid),
    .i_dn_rsp       (i_dn_rsp),
    .i_mac_rsp_valid(i_mac_rsp_valid),
    .i_mac_rsp      (i_mac_rsp),
    .o_err_valid    (o_err_valid),
    .o_err          (o_err)
);
