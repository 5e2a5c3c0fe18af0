// Re-encryption proof harness

module reenc_formal
  import ume_pkg::*;
(
    input logic clk,
    input logic any_req_valid,
    input page_idx_t any_page,
    input key_id_t any_key_id,
    input major_t any_old_major,
    input page_minors_t any_old_minor,
    input major_t any_new_major,
    input logic [LINE_IN_PAGE_W-1:0] any_skip,
    input logic [LINE_IN_PAGE_W-1:0] any_watch,
    input logic [PAGE_ADDR_W-1:0] any_win_base,
    input logic any_lock,
    input logic any_hold,
    input logic any_dn_ready,
    input logic any_dn_answer,
    input logic [AES_LANES-1:0][BLOCK_W/8-1:0] any_aes_result,
    input logic [DATA_W/8-1:0] any_dn_data,
    input mac_t any_mac,
    input logic any_mac_error
);

  localparam int unsigned IV_FIELD_W = LINE_ADDR_W + MAJOR_W + MINOR_W;
  localparam logic [BLOCKS_PER_LINE:0] ALL_BLOCKS = '1;

  typedef logic [LINE_IN_PAGE_W-1:0] line_idx_t;

  // Spread one free bit into each byte, the rest of the byte zero
  function automatic logic [DATA_W-1:0] spread(input logic [DATA_W/8-1:0] bits);
    logic [DATA_W-1:0] bytes;
    bytes = '0;
    for (int b = 0; b < DATA_W / 8; b++) begin
      bytes[8*b] = bits[b];
    end
    return bytes;
  endfunction

  // Fold a line into one tag, as a stand-in for GHASH. Rotate each word by its
  // index, so that repeated words do not cancel.
  function automatic mac_t fold(input line_t line);
    mac_t sum;
    mac_t word;
    sum = '0;
    for (int w = 0; w < LINE_BITS / MAC_W; w++) begin
      word = line[w*MAC_W+:MAC_W];
      sum  = sum ^ (word << w) ^ (word >> (MAC_W - w));
    end
    return sum;
  endfunction

  logic rst_n = 1'b0;
  logic locked_r;
  line_idx_t watch_r;
  logic [PAGE_ADDR_W-1:0] win_base_r;
  cfg_t cfg;

  // Hold the watched line and the window for the whole run
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_r <= any_watch;
      win_base_r <= any_win_base;
      locked_r <= 1'b0;
    end else if (any_lock) begin
      locked_r <= 1'b1;
    end
  end

  assign cfg = '{
          win_base: win_base_r,
          win_pages: '1,
          meta_base: '0,
          arb_data_weight: '0,
          arb_meta_weight: '0,
          arb_meta_credits: '0
      };

  // Engine under proof
  logic req_valid;
  logic req_ready;
  reenc_req_t req;
  logic done;
  page_idx_t done_page;
  logic mac_req_valid;
  mac_req_t mac_req;
  logic mac_rsp_valid;
  mac_rsp_t mac_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic [AES_LANES-1:0] aes_rsp_valid;
  logic [AES_LANES-1:0] aes_rsp_ready;
  aes_rsp_t [AES_LANES-1:0] aes_rsp;
  logic gh_req_valid;
  gh_req_t gh_req;
  logic gh_rsp_valid;
  gh_rsp_t gh_rsp;
  logic dn_req_valid;
  dn_req_t dn_req;
  logic dn_rsp_valid;
  dn_rsp_t dn_rsp;
  logic err_valid;
  err_evt_t err;

  logic aes_busy_r;
  aes_req_t aes_held_r;
  logic [2:0] aes_count_r;
  logic [2:0] aes_next;
  logic gh_busy_r;
  gh_req_t gh_held_r;
  logic mac_busy_r;
  mac_req_t mac_held_r;
  logic dn_busy_r;
  dn_req_t dn_held_r;
  logic dn_beat_r;

  // Offer a page only with a new major above its old one, as the counter
  // cache does
  assign req_valid = any_req_valid && (any_new_major > any_old_major);
  assign req = '{
          page: any_page,
          key_id: any_key_id,
          old_major: any_old_major,
          old_minor: any_old_minor,
          new_major: any_new_major
      };

  ume_reenc_small u_reenc (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_locked       (locked_r),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req          (req),
      .i_req_line     (any_skip),
      .o_done         (done),
      .o_done_page    (done_page),
      .i_trk_hold     (any_hold),
      .o_mac_req_valid(mac_req_valid),
      .i_mac_req_ready(!mac_busy_r),
      .o_mac_req      (mac_req),
      .i_mac_rsp_valid(mac_rsp_valid),
      .i_mac_rsp      (mac_rsp),
      .o_aes_req_valid(aes_req_valid),
      .i_aes_req_ready(!aes_busy_r),
      .o_aes_req      (aes_req),
      .i_aes_rsp_valid(aes_rsp_valid),
      .o_aes_rsp_ready(aes_rsp_ready),
      .i_aes_rsp      (aes_rsp),
      .o_gh_req_valid (gh_req_valid),
      .i_gh_req_ready (!gh_busy_r),
      .o_gh_req       (gh_req),
      .i_gh_rsp_valid (gh_rsp_valid),
      .i_gh_rsp       (gh_rsp),
      .o_dn_req_valid (dn_req_valid),
      .i_dn_req_ready (!dn_busy_r && any_dn_ready),
      .o_dn_req       (dn_req),
      .i_dn_rsp_valid (dn_rsp_valid),
      .i_dn_rsp       (dn_rsp),
      .o_err_valid    (err_valid),
      .o_err          (err)
  );

  logic accept;
  logic mac_fire;
  logic aes_fire;
  logic gh_fire;
  logic dn_fire;

  assign accept = req_valid && req_ready;
  assign mac_fire = mac_req_valid && !mac_busy_r;
  assign aes_fire = aes_req_valid && !aes_busy_r;
  assign gh_fire = gh_req_valid && !gh_busy_r;
  assign dn_fire = dn_req_valid && !dn_busy_r && any_dn_ready;

  // Stand-ins take one request at a time. Downstream stalls freely, and the
  // others answer in the next cycle. AES results, read data and fetched tags
  // are free, and the hash is a fold.
  // Each byte of a result or of read data carries one free bit, which keeps
  // every byte apart at a fraction of the solver's work.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_busy_r <= 1'b0;
      gh_busy_r  <= 1'b0;
      mac_busy_r <= 1'b0;
      dn_busy_r  <= 1'b0;
      dn_beat_r  <= 1'b0;
    end else begin
      if (aes_fire) begin
        aes_busy_r  <= 1'b1;
        aes_held_r  <= aes_req;
        aes_count_r <= '0;
      end else if (aes_busy_r) begin
        aes_count_r <= aes_next;
        aes_busy_r  <= (aes_next != 3'd5);
      end

      if (gh_fire) begin
        gh_busy_r <= 1'b1;
        gh_held_r <= gh_req;
      end else if (gh_rsp_valid) begin
        gh_busy_r <= 1'b0;
      end

      if (mac_fire) begin
        mac_busy_r <= 1'b1;
        mac_held_r <= mac_req;
      end else if (mac_rsp_valid) begin
        mac_busy_r <= 1'b0;
      end

      if (dn_fire) begin
        dn_busy_r <= 1'b1;
        dn_held_r <= dn_req;
        dn_beat_r <= 1'b0;
      end else if (dn_rsp_valid) begin
        dn_beat_r <= !dn_beat_r;
        if (dn_held_r.cls == DN_DATA_WR || dn_beat_r) begin
          dn_busy_r <= 1'b0;
        end
      end
    end
  end

  // Answer counters in order over the lanes that are free
  always_comb begin
    aes_next = aes_count_r;
    for (int l = 0; l < AES_LANES; l++) begin
      aes_rsp_valid[l] = aes_busy_r && (32'(aes_count_r) + l < 5);
      aes_rsp[l] = '{job: aes_held_r.job, counter: aes_count_r + 3'(l) + 1'b1,
                     result: BLOCK_W'(spread((DATA_W / 8)'(any_aes_result[l])))};
      if (aes_rsp_valid[l] && aes_rsp_ready[l] && (aes_next == aes_count_r + 3'(l))) begin
        aes_next = aes_count_r + 3'(l) + 1'b1;
      end
    end
  end

  assign gh_rsp_valid = gh_busy_r;
  assign gh_rsp = '{job: gh_held_r.job, hash: {fold(gh_held_r.data), {MAC_W{1'b0}}}};
  assign mac_rsp_valid = mac_busy_r;
  assign mac_rsp = '{
          src: MAC_SRC_REENC,
          tag: mac_held_r.tag,
          error: !mac_held_r.write && any_mac_error,
          mac: any_mac
      };
  assign dn_rsp_valid = dn_busy_r && any_dn_answer;
  assign dn_rsp = '{
          tag: dn_held_r.tag,
          write: dn_held_r.cls == DN_DATA_WR,
          beat: dn_beat_r,
          data: spread(any_dn_data),
          resp: RESP_OKAY
      };

  // -------------------------------------------------------------------------
  // Reference: the page under way and the watched line's answers
  // -------------------------------------------------------------------------

  logic active_r;
  logic [PAGE_ADDR_W-1:0] page_addr_r;
  page_idx_t page_r;
  line_idx_t skip_r;
  key_id_t key_id_r;
  major_t old_major_r;
  major_t new_major_r;
  minor_t watch_minor_r;
  logic stopped_r;
  logic err_seen_r;

  logic [1:0] read_count_r;
  logic [BEATS_PER_LINE-1:0] beats_r;
  line_t text_r;
  logic mac_got_r;
  mac_t mac_r;
  logic [1:0][BLOCKS_PER_LINE:0] got_r;
  mac_t [1:0] mask_r;
  logic [1:0][BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] pad_r;
  logic [1:0] write_count_r;
  logic [1:0] store_count_r;

  line_addr_t watch_addr;
  logic [IV_FIELD_W-1:0] iv_old;
  logic [IV_FIELD_W-1:0] iv_new;
  logic [IV_FIELD_W-1:0] aes_iv;
  logic [IV_FIELD_W-1:0] held_iv;
  logic aes_new;
  logic held_watch_new;
  logic held_watch_old;
  logic ready_to_check;
  logic check_pass;
  logic check_fail;
  line_t new_line;
  logic dn_write_fire;
  logic dn_read_fire;
  logic mac_store_fire;
  logic dn_watch;
  logic mac_watch;

  assign watch_addr = {page_addr_r, watch_r};
  assign iv_old = {watch_addr, old_major_r, watch_minor_r};
  assign iv_new = {watch_addr, new_major_r, minor_t'(0)};
  assign aes_iv = aes_req.data[BLOCK_W-1-:IV_FIELD_W];
  assign held_iv = aes_held_r.data[BLOCK_W-1-:IV_FIELD_W];
  assign held_watch_old = (held_iv == iv_old);
  assign held_watch_new = (held_iv == iv_new);
  assign dn_write_fire = dn_fire && dn_req.cls == DN_DATA_WR;
  assign dn_read_fire = dn_fire && dn_req.cls == DN_DATA_RD;
  assign mac_store_fire = mac_fire && mac_req.write;
  assign dn_watch = (dn_req.line_addr == watch_addr);
  assign mac_watch = (mac_req.line == {page_r, watch_r});

  // The old line can be checked once it and its tag, mask and pads are in
  assign ready_to_check = (beats_r == '1) && mac_got_r && (got_r[0] == ALL_BLOCKS) &&
      (got_r[1] == ALL_BLOCKS);
  assign check_pass = ready_to_check && ((fold(text_r) ^ mask_r[0] ^ mac_r) == '0);
  assign check_fail = ready_to_check && !check_pass;
  assign new_line = text_r ^ blocks_to_line(pad_r[0]) ^ blocks_to_line(pad_r[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      err_seen_r <= 1'b0;
      stopped_r <= 1'b0;
      read_count_r <= '0;
      beats_r <= '0;
      mac_got_r <= 1'b0;
      got_r <= '0;
      write_count_r <= '0;
      store_count_r <= '0;
    end else begin
      if (accept) begin
        active_r <= 1'b1;
        page_r <= any_page;
        page_addr_r <= cfg.win_base + PAGE_ADDR_W'(any_page);
        skip_r <= any_skip;
        key_id_r <= any_key_id;
        old_major_r <= any_old_major;
        new_major_r <= any_new_major;
        watch_minor_r <= any_old_minor[watch_r];
        stopped_r <= locked_r;
        read_count_r <= '0;
        beats_r <= '0;
        mac_got_r <= 1'b0;
        got_r <= '0;
        write_count_r <= '0;
        store_count_r <= '0;
        err_seen_r <= 1'b0;
      end else begin
        if (done) begin
          active_r <= 1'b0;
        end
        if (locked_r || (mac_rsp_valid && mac_rsp.error)) begin
          stopped_r <= 1'b1;
        end
        if (err_valid) begin
          err_seen_r <= 1'b1;
        end

        // Collect the watched line's answers
        if (dn_read_fire && dn_watch) begin
          read_count_r <= read_count_r + 1'b1;
        end
        if (dn_rsp_valid && !dn_rsp.write && dn_held_r.line_addr == watch_addr) begin
          beats_r[dn_rsp.beat] <= 1'b1;
          if (dn_rsp.beat) begin
            text_r[LINE_BITS-1:DATA_W] <= dn_rsp.data;
          end else begin
            text_r[DATA_W-1:0] <= dn_rsp.data;
          end
        end
        if (mac_rsp_valid && !mac_held_r.write && !mac_rsp.error &&
            mac_held_r.line == {page_r, watch_r}) begin
          mac_got_r <= 1'b1;
          mac_r <= mac_rsp.mac;
        end
        for (int l = 0; l < AES_LANES; l++) begin
          if (aes_rsp_valid[l] && aes_rsp_ready[l] && (held_watch_old || held_watch_new)) begin
            for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
              if (aes_rsp[l].counter == 3'(n + 1)) begin
                got_r[held_watch_new][n] <= 1'b1;
              end
            end
            if (aes_rsp[l].counter == 3'd1) begin
              mask_r[held_watch_new] <= aes_rsp[l].result[BLOCK_W-1-:MAC_W];
            end
            for (int b = 0; b < BLOCKS_PER_LINE; b++) begin
              if (aes_rsp[l].counter == 3'(b + 2)) begin
                pad_r[held_watch_new][b] <= aes_rsp[l].result;
              end
            end
          end
        end
        if (dn_write_fire && dn_watch) begin
          write_count_r <= write_count_r + 1'b1;
        end
        if (mac_store_fire && mac_watch) begin
          store_count_r <= store_count_r + 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Touch only the other lines of the page under way
      if (dn_fire) begin
        assert (active_r && dn_req.line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W] == page_addr_r);
        assert (dn_req.line_addr[LINE_IN_PAGE_W-1:0] != skip_r);
      end
      if (mac_fire) begin
        assert (active_r && mac_req.line == {page_r, mac_req.line[LINE_IN_PAGE_W-1:0]});
        assert (mac_req.line[LINE_IN_PAGE_W-1:0] != skip_r);
      end

      // Pads use the old counters of the line or the new major with minor 0
      if (aes_fire) begin
        assert (active_r && aes_iv[IV_FIELD_W-1-:PAGE_ADDR_W] == page_addr_r);
        assert (aes_iv[IV_FIELD_W-PAGE_ADDR_W-1-:LINE_IN_PAGE_W] != skip_r);
        if (aes_iv[IV_FIELD_W-PAGE_ADDR_W-1-:LINE_IN_PAGE_W] == watch_r) begin
          assert (aes_iv == iv_old || aes_iv == iv_new);
        end
      end

      // Pads and hashes use the page's own key slot
      if (aes_fire) begin
        assert (!aes_req.key.tree && aes_req.key.slot == key_id_r);
      end
      if (gh_fire) begin
        assert (!gh_req.key.tree && gh_req.key.slot == key_id_r);
      end

      // Read each line once
      if (dn_read_fire && dn_watch) begin
        assert (read_count_r == '0);
      end

      // Write once, after the check passed, under the new pads
      if (dn_write_fire && dn_watch) begin
        assert (write_count_r == '0);
        assert (check_pass);
        assert (dn_req.data == new_line);
        assert (dn_req.strb == '1);
      end

      // Store the new tag once, over the new line, which can go ahead of
      // the line's own write
      if (mac_store_fire && mac_watch) begin
        assert (store_count_r == '0 && check_pass);
        assert (mac_req.mac == (fold(new_line) ^ mask_r[1]));
      end

      // Nothing is written once an error is reported
      if (err_valid || err_seen_r) begin
        assert (!dn_write_fire && !mac_store_fire);
      end

      // Only a failed tag check is reported, because reads and writes succeed
      if (err_valid) begin
        assert (err.cause == CAUSE_REENC_TAG);
      end

      // A page finished without a stop read and wrote every other line
      if (done && active_r && !stopped_r && !err_seen_r && !err_valid) begin
        assert (done_page == page_r);
        assert ((write_count_r != '0) == (watch_r != skip_r));
        assert ((read_count_r != '0) == (watch_r != skip_r));
      end

      cover (dn_write_fire && dn_watch);
      cover (mac_store_fire && mac_watch);
      cover (check_fail && err_valid);
    end
  end

endmodule
