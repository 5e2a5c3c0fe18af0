// Tracker proof harness

module tracker_formal
  import ume_pkg::*;
#(
    parameter bit FAIR = 1'b0,
    parameter bit DATA_CHECK = 1'b1,
    parameter bit CHAIN_CHECK = 1'b0,
    parameter bit MERGE_CHECK = 1'b0,
    parameter bit TWO_IDS = 1'b1,
    parameter bit TWO_CHANNELS = 1'b0,
    parameter int unsigned AGE_LIMIT = 28,
    parameter int unsigned MAX_READS = 4,
    parameter int unsigned MAX_WRITES = 3
) (
    input logic clk,
    input logic any_rd_valid,
    input logic any_rd_line,
    input logic any_rd_id,
    input logic any_wr_valid,
    input logic any_wr_line,
    input logic any_wr_id,
    input logic [7:0] any_wr_byte,
    input logic [LINE_BYTES-1:0] any_wr_bits,
    input logic [LINE_BYTES-1:0] any_wr_strb,
    input logic [LINE_BYTES-1:0] any_old_bits,
    input logic any_dn_ready,
    input logic any_dn_port,
    input logic any_dn_answer,
    input logic any_rsp_ready,
    input logic any_ctr_fail,
    input logic any_mac_flip,
    input major_t any_major,
    input minor_t any_minor
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned PTR_W = 1;
  localparam logic [ID_W-1:0] ID_A = ID_W'(3);
  localparam logic [ID_W-1:0] ID_B = ID_W'(12);
  localparam line_addr_t LINE_PROT = {28'h100, 6'd5};
  localparam line_addr_t LINE_PASS = {28'h020, 6'd5};

  // At 512 B the protected line maps to channel 0 and the passthrough line to channel 1
  localparam chan_setting_t CHAN = '{two: TWO_CHANNELS, granule: 2'd2};

  line_t any_wr_data;
  line_t merge_data;
  line_t old_data;
  logic rst_n = 1'b0;
  logic [7:0] now = '0;

  // Written data differs in its low byte only, which the stand-in hash covers.
  // For the merge every byte carries one free bit, so every byte can differ.
  always_comb begin
    merge_data = '0;
    old_data   = '0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      merge_data[8*b] = any_wr_bits[b];
      old_data[8*b]   = any_old_bits[b];
    end
  end

  assign any_wr_data = MERGE_CHECK ? merge_data : line_t'(any_wr_byte);

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    now   <= now + 1'b1;
  end

  // The counter, MAC, AES and GHASH stand-ins answer at once. Downstream
  // answers and the taking of completions stall freely unless FAIR is set.
  logic ctr_ready_env;
  logic ctr_answer_env;
  logic mac_ready_env;
  logic mac_answer_env;
  logic aes_ready_env;
  logic aes_answer_env;
  logic gh_ready_env;
  logic gh_answer_env;
  logic dn_ready_env;
  logic dn_answer_env;
  logic rsp_ready_env;

  assign ctr_ready_env  = 1'b1;
  assign ctr_answer_env = 1'b1;
  assign mac_ready_env  = 1'b1;
  assign mac_answer_env = 1'b1;
  assign aes_ready_env  = 1'b1;
  assign aes_answer_env = 1'b1;
  assign gh_ready_env   = 1'b1;
  assign gh_answer_env  = 1'b1;
  assign dn_ready_env   = FAIR || any_dn_ready;
  assign dn_answer_env  = FAIR || any_dn_answer;
  assign rsp_ready_env  = FAIR || any_rsp_ready;

  // -------------------------------------------------------------------------
  // Tracker under proof
  // -------------------------------------------------------------------------

  logic rd_alloc_ready;
  trk_alloc_t rd_alloc;
  logic [ID_W-1:0] rd_id;
  logic [PTR_W-1:0] rd_alloc_idx;
  logic wr_alloc_ready;
  trk_alloc_t wr_alloc;
  logic [ID_W-1:0] wr_id;
  logic [PTR_W-1:0] wr_alloc_idx;
  logic wr_data_valid_r;
  logic [PTR_W-1:0] wr_data_idx_r;
  line_t wr_data_r;
  logic [LINE_BYTES-1:0] wr_strb_r;
  logic [PTR_W-1:0] rd_rsp_idx;
  logic [PTR_W-1:0] wr_rsp_idx;
  logic rd_rsp_valid;
  line_t rd_rsp_data;
  axi_resp_e rd_rsp_resp;
  logic wr_rsp_valid;
  axi_resp_e wr_rsp_resp;
  logic ctr_req_valid;
  ctr_req_t ctr_req;
  logic ctr_rsp_valid;
  ctr_rsp_t ctr_rsp;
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
  logic [CHANNELS-1:0] dn_port_valid;
  logic [CHANNELS-1:0] dn_port_ready;
  dn_req_t [CHANNELS-1:0] dn_port_req;
  logic dn_port;
  logic dn_rsp_valid;
  dn_rsp_t dn_rsp;

  logic rd_valid;
  logic wr_valid;
  logic [3:0] rd_total_r;
  logic [3:0] wr_total_r;

  // Bound the number of operations so that the proof reaches useful depths
  assign rd_valid = any_rd_valid && (rd_total_r < MAX_READS);
  assign wr_valid = any_wr_valid && (wr_total_r < MAX_WRITES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total_r <= '0;
      wr_total_r <= '0;
    end else begin
      rd_total_r <= rd_total_r + 4'(rd_valid && rd_alloc_ready);
      wr_total_r <= wr_total_r + 4'(wr_valid && wr_alloc_ready);
    end
  end

  logic ctr_busy_r;
  ctr_req_t ctr_held_r;
  logic mac_busy_r;
  mac_req_t mac_held_r;
  mac_t mac_store_r;
  logic aes_busy_r;
  logic [JOB_W-1:0] aes_job_r;
  logic [2:0] aes_count_r;
  logic [2:0] aes_next;
  logic gh_busy_r;
  gh_rsp_t gh_held_r;
  logic dn_busy_r;
  dn_req_t dn_held_r;
  logic dn_beat_r;
  line_t dram_r[2];

  assign rd_alloc = '{
          cls: any_rd_line ? TRK_PASS : TRK_PROT,
          line_addr: any_rd_line ? LINE_PASS : LINE_PROT,
          page: '0,
          line: 6'd5,
          key_id: '0
      };
  assign rd_id = (TWO_IDS && any_rd_id) ? ID_B : ID_A;
  assign wr_id = (TWO_IDS && any_wr_id) ? ID_B : ID_A;
  assign wr_alloc = '{
          cls: any_wr_line ? TRK_PASS : TRK_PROT,
          line_addr: any_wr_line ? LINE_PASS : LINE_PROT,
          page: '0,
          line: 6'd5,
          key_id: '0
      };

  ume_tracker #(
      .READ_ENTRIES (ENTRIES),
      .WRITE_ENTRIES(ENTRIES),
      .RETRY_DELAY  (2)
  ) u_tracker (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_locked        (1'b0),
      .i_rd_alloc_valid(rd_valid),
      .o_rd_alloc_ready(rd_alloc_ready),
      .o_rd_all_held   (),
      .i_rd_alloc      (rd_alloc),
      .i_rd_alloc_id   (rd_id),
      .i_rd_alloc_last (1'b1),
      .o_rd_alloc_idx  (rd_alloc_idx),
      .i_wr_alloc_valid(wr_valid),
      .o_wr_alloc_ready(wr_alloc_ready),
      .i_wr_alloc      (wr_alloc),
      .i_wr_alloc_id   (wr_id),
      .o_wr_alloc_idx  (wr_alloc_idx),
      .i_wr_data_valid (wr_data_valid_r),
      .i_wr_data_idx   (wr_data_idx_r),
      .i_wr_data       (wr_data_r),
      .i_wr_strb       (wr_strb_r),
      .o_rd_rsp_valid  (rd_rsp_valid),
      .i_rd_rsp_ready  (rsp_ready_env),
      .o_rd_rsp_idx    (rd_rsp_idx),
      .o_rd_rsp_data   (rd_rsp_data),
      .o_rd_rsp_resp   (rd_rsp_resp),
      .o_wr_rsp_valid  (wr_rsp_valid),
      .i_wr_rsp_ready  (rsp_ready_env),
      .o_wr_rsp_idx    (wr_rsp_idx),
      .o_wr_rsp_resp   (wr_rsp_resp),
      .o_ctr_req_valid (ctr_req_valid),
      .i_ctr_req_ready (!ctr_busy_r && ctr_ready_env),
      .o_ctr_req       (ctr_req),
      .i_ctr_rsp_valid (ctr_rsp_valid),
      .o_ctr_rsp_ready (),
      .i_ctr_rsp       (ctr_rsp),
      .o_mac_req_valid (mac_req_valid),
      .i_mac_req_ready (!mac_busy_r && mac_ready_env),
      .o_mac_req       (mac_req),
      .i_mac_rsp_valid (mac_rsp_valid),
      .o_mac_rsp_ready (),
      .i_mac_rsp       (mac_rsp),
      .o_aes_req_valid (aes_req_valid),
      .i_aes_req_ready (!aes_busy_r && aes_ready_env),
      .o_aes_req       (aes_req),
      .i_aes_rsp_valid (aes_rsp_valid),
      .o_aes_rsp_ready (aes_rsp_ready),
      .i_aes_rsp       (aes_rsp),
      .o_gh_req_valid  (gh_req_valid),
      .i_gh_req_ready  (!gh_busy_r && gh_ready_env),
      .o_gh_req        (gh_req),
      .i_gh_rsp_valid  (gh_rsp_valid),
      .o_gh_rsp_ready  (),
      .i_gh_rsp        (gh_rsp),
      .i_chan          (CHAN),
      .o_dn_req_valid  (dn_port_valid),
      .i_dn_req_ready  (dn_port_ready),
      .o_dn_req        (dn_port_req),
      .i_dn_rsp_valid  (dn_rsp_valid),
      .i_dn_rsp        (dn_rsp),
      .i_dn_rd_valid   (1'b0),
      .i_dn_rd         ('0),
      .o_err_valid     (),
      .o_err           (),
      .o_refuse_valid  (),
      .o_refuse_reason (),
      .o_slot_busy     (),
      .i_reenc_active  (1'b0),
      .i_reenc_page    ('0),
      .o_reenc_hold    (),
      .i_init_active   (1'b0),
      .i_init_page     ('0),
      .i_init_pages    ('0),
      .o_rd_init_wait  (),
      .o_wr_init_wait  (),
      .o_busy          ()
  );

  // The DRAM stand-in takes one port at a time, chosen freely with two
  // channels, so either port can wait while the other moves
  assign dn_port = TWO_CHANNELS && (FAIR ? now[0] : any_dn_port);
  assign dn_req_valid = dn_port_valid[dn_port];
  assign dn_req = dn_port_req[dn_port];

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      dn_port_ready[c] = (dn_port == 1'(c)) && !dn_busy_r && dn_ready_env;
    end
  end

  // Send the write data one cycle after its allocation, by entry index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_data_valid_r <= 1'b0;
    end else begin
      wr_data_valid_r <= wr_valid && wr_alloc_ready;
      wr_data_idx_r <= wr_alloc_idx;
      wr_data_r <= any_wr_data;
      wr_strb_r <= MERGE_CHECK ? any_wr_strb : '1;
    end
  end

  // -------------------------------------------------------------------------
  // Stand-ins, one request at a time each. Pads and masks are zero and the
  // hash carries the low data bits, so a stale line fails its tag. For the
  // merge the protected line starts with free data and its matching tag.
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_busy_r  <= 1'b0;
      mac_busy_r  <= 1'b0;
      aes_busy_r  <= 1'b0;
      gh_busy_r   <= 1'b0;
      dn_busy_r   <= 1'b0;
      dn_beat_r   <= 1'b0;
      mac_store_r <= MERGE_CHECK ? old_data[MAC_W-1:0] : '0;
      dram_r[0]   <= MERGE_CHECK ? old_data : '0;
      dram_r[1]   <= '0;
    end else begin
      if (ctr_req_valid && !ctr_busy_r && ctr_ready_env) begin
        ctr_busy_r <= 1'b1;
        ctr_held_r <= ctr_req;
      end else if (ctr_busy_r && ctr_answer_env) begin
        ctr_busy_r <= 1'b0;
      end

      if (mac_req_valid && !mac_busy_r && mac_ready_env) begin
        if (mac_req.write) begin
          mac_store_r <= mac_req.mac;
        end else begin
          mac_busy_r <= 1'b1;
          mac_held_r <= mac_req;
        end
      end else if (mac_busy_r && mac_answer_env) begin
        mac_busy_r <= 1'b0;
      end

      if (aes_req_valid && !aes_busy_r && aes_ready_env) begin
        aes_busy_r  <= 1'b1;
        aes_job_r   <= aes_req.job;
        aes_count_r <= '0;
      end else if (aes_busy_r) begin
        aes_count_r <= aes_next;
        aes_busy_r  <= (aes_next != 3'd5);
      end

      if (gh_req_valid && !gh_busy_r && gh_ready_env) begin
        gh_busy_r <= 1'b1;
        gh_held_r <= '{job: gh_req.job, hash: {gh_req.data[MAC_W-1:0], {MAC_W{1'b0}}}};
      end else if (gh_busy_r && gh_answer_env) begin
        gh_busy_r <= 1'b0;
      end

      if (dn_req_valid && !dn_busy_r && dn_ready_env) begin
        dn_busy_r <= 1'b1;
        dn_held_r <= dn_req;
        dn_beat_r <= 1'b0;
        if (dn_req.cls == DN_DATA_WR) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (dn_req.strb[b]) begin
              dram_r[dn_req.line_addr==LINE_PASS][8*b+:8] <= dn_req.data[8*b+:8];
            end
          end
        end
      end else if (dn_busy_r && dn_answer_env) begin
        dn_beat_r <= !dn_beat_r;
        if (dn_held_r.cls == DN_DATA_WR || dn_beat_r) begin
          dn_busy_r <= 1'b0;
        end
      end
    end
  end

  // With CHAIN_CHECK set, counters fail and stored MACs differ freely
  assign ctr_rsp_valid = ctr_busy_r && ctr_answer_env;
  assign ctr_rsp = '{
          tag: ctr_held_r.tag,
          status: (CHAIN_CHECK && any_ctr_fail) ? CTR_ST_ERROR : CTR_ST_OK,
          major: CHAIN_CHECK ? any_major : '0,
          major_old: CHAIN_CHECK ? any_major : '0,
          minor_old: CHAIN_CHECK ? any_minor : '0,
          minor_new: CHAIN_CHECK ? any_minor : '0,
          overflow: 1'b0
      };
  assign mac_rsp_valid = mac_busy_r && mac_answer_env;
  assign mac_rsp = '{
          src: MAC_SRC_TRACKER,
          tag: mac_held_r.tag,
          error: 1'b0,
          mac: mac_store_r ^ mac_t'((CHAIN_CHECK || MERGE_CHECK) && any_mac_flip)
      };
  // Results leave in counter order, one lane each, while the lanes are taken
  always_comb begin
    aes_next = aes_count_r;
    for (int l = 0; l < AES_LANES; l++) begin
      aes_rsp_valid[l] = aes_busy_r && aes_answer_env && (32'(aes_count_r) + l < 5);
      aes_rsp[l] = '{job: aes_job_r, counter: aes_count_r + 3'(l) + 1'b1, result: '0};
      if (aes_rsp_valid[l] && aes_rsp_ready[l] && (aes_next == aes_count_r + 3'(l))) begin
        aes_next = aes_count_r + 3'(l) + 1'b1;
      end
    end
  end
  assign gh_rsp_valid = gh_busy_r && gh_answer_env;
  assign gh_rsp = gh_held_r;
  assign dn_rsp_valid = dn_busy_r && dn_answer_env;
  assign dn_rsp = '{
          tag: dn_held_r.tag,
          write: dn_held_r.cls == DN_DATA_WR,
          beat: dn_beat_r,
          data: dram_r[dn_held_r.line_addr==LINE_PASS][DATA_W*dn_beat_r+:DATA_W],
          resp: RESP_OKAY
      };

  // -------------------------------------------------------------------------
  // Reference: the data of the youngest write allocated before each read
  // -------------------------------------------------------------------------

  logic rd_fire;
  logic wr_fire;
  logic rd_rsp_fire;
  logic wr_rsp_fire;
  line_t shadow_r[2];
  line_t expect_r[ENTRIES];
  logic [7:0] stamp_r[ENTRIES];
  logic [7:0] wr_stamp_r[ENTRIES];
  logic [ENTRIES-1:0] rd_open_r;
  logic [ENTRIES-1:0] wr_open_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] rd_older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] wr_older_r;
  logic [ENTRIES-1:0][ID_W-1:0] rd_id_r;
  logic [ENTRIES-1:0][ID_W-1:0] wr_id_r;
  logic rd_order_ok;
  logic wr_order_ok;
  line_t expected_now;

  assign rd_fire = rd_valid && rd_alloc_ready;
  assign wr_fire = wr_valid && wr_alloc_ready;
  assign rd_rsp_fire = rd_rsp_valid && rsp_ready_env;
  assign wr_rsp_fire = wr_rsp_valid && rsp_ready_env;
  assign expected_now = (wr_fire && (any_wr_line == any_rd_line)) ? any_wr_data :
      shadow_r[any_rd_line];

  // Find an open entry of the same ID older than the one completing
  always_comb begin
    rd_order_ok = 1'b1;
    wr_order_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (rd_open_r[e] && rd_older_r[e][rd_rsp_idx] && (rd_id_r[e] == rd_id_r[rd_rsp_idx])) begin
        rd_order_ok = 1'b0;
      end
      if (wr_open_r[e] && wr_older_r[e][wr_rsp_idx] && (wr_id_r[e] == wr_id_r[wr_rsp_idx])) begin
        wr_order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_r[0] <= '0;
      shadow_r[1] <= '0;
      rd_open_r   <= '0;
      wr_open_r   <= '0;
    end else begin
      // Close completed entries
      if (rd_rsp_fire) begin
        rd_open_r[rd_rsp_idx] <= 1'b0;
      end
      if (wr_rsp_fire) begin
        wr_open_r[wr_rsp_idx] <= 1'b0;
      end

      // Open new entries behind every open one
      if (wr_fire) begin
        shadow_r[any_wr_line] <= any_wr_data;
        wr_open_r[wr_alloc_idx] <= 1'b1;
        wr_id_r[wr_alloc_idx] <= wr_id;
        wr_stamp_r[wr_alloc_idx] <= now;
        for (int e = 0; e < ENTRIES; e++) begin
          wr_older_r[e][wr_alloc_idx] <= wr_open_r[e];
          wr_older_r[wr_alloc_idx][e] <= 1'b0;
        end
      end
      if (rd_fire) begin
        expect_r[rd_alloc_idx]  <= expected_now;
        stamp_r[rd_alloc_idx]   <= now;
        rd_open_r[rd_alloc_idx] <= 1'b1;
        rd_id_r[rd_alloc_idx]   <= rd_id;
        for (int e = 0; e < ENTRIES; e++) begin
          rd_older_r[e][rd_alloc_idx] <= rd_open_r[e];
          rd_older_r[rd_alloc_idx][e] <= 1'b0;
        end
      end
    end
  end

  // Downstream order: a read fetches only after every older write to its
  // line has been acknowledged and its tag written
  logic [3:0] wr_alloc_count_r[2];
  logic [3:0] wr_ack_count_r[2];
  logic [3:0] mac_write_count_r;
  logic [3:0] rd_snap_r[ENTRIES];
  logic dn_wr_ack;
  logic dn_wr_line;

  assign dn_wr_ack  = dn_rsp_valid && dn_rsp.write;
  assign dn_wr_line = (dn_held_r.line_addr == LINE_PASS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_alloc_count_r[0] <= '0;
      wr_alloc_count_r[1] <= '0;
      wr_ack_count_r[0]   <= '0;
      wr_ack_count_r[1]   <= '0;
      mac_write_count_r   <= '0;
    end else begin
      if (wr_fire) begin
        wr_alloc_count_r[any_wr_line] <= wr_alloc_count_r[any_wr_line] + 1'b1;
      end
      if (dn_wr_ack) begin
        wr_ack_count_r[dn_wr_line] <= wr_ack_count_r[dn_wr_line] + 1'b1;
      end
      if (mac_req_valid && mac_req.write) begin
        mac_write_count_r <= mac_write_count_r + 1'b1;
      end
      if (rd_fire) begin
        rd_snap_r[rd_alloc_idx] <= wr_alloc_count_r[any_rd_line] +
            4'(wr_fire && (any_wr_line == any_rd_line));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Chain of each entry: its counter answer, stored MAC, hash and IV
  // -------------------------------------------------------------------------

  localparam int unsigned IV_FIELD_W = LINE_ADDR_W + MAJOR_W + MINOR_W;

  logic [ENTRIES-1:0] rd_prot_r;
  logic [ENTRIES-1:0] ctr_ok_r;
  logic [ENTRIES-1:0] mac_got_r;
  logic [ENTRIES-1:0] gh_got_r;
  mac_t mac_seen_r[ENTRIES];
  mac_t hash_seen_r[ENTRIES];
  line_addr_t [1:0][ENTRIES-1:0] iv_line_r;
  logic [1:0][ENTRIES-1:0] iv_ok_r;
  logic [IV_FIELD_W-1:0] iv_r[2][ENTRIES];
  logic ctr_rsp_write;
  logic [PTR_W-1:0] ctr_rsp_slot;
  logic [PTR_W-1:0] mac_rsp_slot;
  logic [PTR_W-1:0] gh_rsp_slot;
  logic aes_fire;
  logic aes_write;
  logic [PTR_W-1:0] aes_slot;

  assign ctr_rsp_write = ctr_rsp.tag[TRK_TAG_W-1];
  assign ctr_rsp_slot = PTR_W'(ctr_rsp.tag);
  assign mac_rsp_slot = PTR_W'(mac_rsp.tag);
  assign gh_rsp_slot = PTR_W'(gh_rsp.job);
  assign aes_fire = aes_req_valid && !aes_busy_r && aes_ready_env;
  assign aes_write = aes_req.job[TRK_TAG_W-1];
  assign aes_slot = PTR_W'(aes_req.job);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iv_ok_r <= '0;
    end else begin
      // Record each answer against the slot its tag names
      if (ctr_rsp_valid) begin
        iv_ok_r[ctr_rsp_write][ctr_rsp_slot] <= (ctr_rsp.status == CTR_ST_OK);
        iv_r[ctr_rsp_write][ctr_rsp_slot] <= {
          iv_line_r[ctr_rsp_write][ctr_rsp_slot], ctr_rsp.major, ctr_rsp.minor_new
        };
        if (!ctr_rsp_write) begin
          ctr_ok_r[ctr_rsp_slot] <= (ctr_rsp.status == CTR_ST_OK);
        end
      end
      if (mac_rsp_valid && !mac_rsp.tag[TRK_TAG_W-1]) begin
        mac_got_r[mac_rsp_slot]  <= 1'b1;
        mac_seen_r[mac_rsp_slot] <= mac_rsp.mac;
      end
      if (gh_rsp_valid && !gh_rsp.job[TRK_TAG_W-1]) begin
        gh_got_r[gh_rsp_slot] <= 1'b1;
        hash_seen_r[gh_rsp_slot] <= gh_rsp.hash[BLOCK_W-1-:MAC_W];
      end

      // Clear an entry when it is allocated again
      if (rd_fire) begin
        rd_prot_r[rd_alloc_idx] <= !any_rd_line;
        ctr_ok_r[rd_alloc_idx] <= 1'b0;
        mac_got_r[rd_alloc_idx] <= 1'b0;
        gh_got_r[rd_alloc_idx] <= 1'b0;
        iv_ok_r[0][rd_alloc_idx] <= 1'b0;
        iv_line_r[0][rd_alloc_idx] <= rd_alloc.line_addr;
      end
      if (wr_fire) begin
        iv_ok_r[1][wr_alloc_idx]   <= 1'b0;
        iv_line_r[1][wr_alloc_idx] <= wr_alloc.line_addr;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Partial writes: the new bytes, the old line and its check per entry
  // -------------------------------------------------------------------------

  localparam int unsigned WR_BIT = TRK_TAG_W - 1;
  localparam int unsigned OLD_TAG_BIT = TRK_TAG_W - 2;

  line_t new_data_r[ENTRIES];
  logic [LINE_BYTES-1:0] new_strb_r[ENTRIES];
  logic [ENTRIES-1:0] wr_prot_r;
  line_t old_line_r[ENTRIES];
  logic [ENTRIES-1:0][BEATS_PER_LINE-1:0] old_beats_r;
  logic [ENTRIES-1:0] old_mac_got_r;
  mac_t old_mac_r[ENTRIES];
  logic [ENTRIES-1:0] old_hash_got_r;
  mac_t old_hash_r[ENTRIES];
  logic [ENTRIES-1:0] old_pass;
  logic [ENTRIES-1:0] partial;
  logic [PTR_W-1:0] dn_held_slot;
  logic [PTR_W-1:0] mac_held_slot;
  logic [PTR_W-1:0] gh_held_slot;
  logic [PTR_W-1:0] dn_write_slot;
  logic dn_old_answer;
  logic mac_old_answer;
  logic gh_old_answer;
  logic dn_new_write;
  line_t merged;

  assign dn_held_slot = PTR_W'(dn_held_r.tag);
  assign mac_held_slot = PTR_W'(mac_held_r.tag);
  assign gh_held_slot = PTR_W'(gh_held_r.job);
  assign dn_write_slot = PTR_W'(dn_req.tag);
  assign dn_old_answer = dn_rsp_valid && !dn_rsp.write && dn_held_r.tag[WR_BIT] &&
      dn_held_r.tag[OLD_TAG_BIT];
  assign mac_old_answer = mac_rsp_valid && mac_held_r.tag[WR_BIT] && mac_held_r.tag[OLD_TAG_BIT];
  assign gh_old_answer = gh_rsp_valid && gh_held_r.job[WR_BIT] && gh_held_r.job[OLD_TAG_BIT];
  assign dn_new_write = dn_req_valid && !dn_busy_r && dn_ready_env && dn_req.cls == DN_DATA_WR &&
      dn_req.tag[WR_BIT] && !dn_req.tag[OLD_TAG_BIT];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      partial[e]  = wr_prot_r[e] && (new_strb_r[e] != '1);
      old_pass[e] = old_mac_got_r[e] && old_hash_got_r[e] && (old_hash_r[e] == old_mac_r[e]);
    end
    merged = old_line_r[dn_write_slot];
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (new_strb_r[dn_write_slot][b]) begin
        merged[8*b+:8] = new_data_r[dn_write_slot][8*b+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      wr_prot_r[wr_alloc_idx] <= !any_wr_line;
      old_beats_r[wr_alloc_idx] <= '0;
      old_mac_got_r[wr_alloc_idx] <= 1'b0;
      old_hash_got_r[wr_alloc_idx] <= 1'b0;
    end
    if (wr_data_valid_r) begin
      new_data_r[wr_data_idx_r] <= wr_data_r;
      new_strb_r[wr_data_idx_r] <= wr_strb_r;
    end
    if (dn_old_answer) begin
      old_beats_r[dn_held_slot][dn_rsp.beat] <= 1'b1;
      if (dn_rsp.beat) begin
        old_line_r[dn_held_slot][LINE_BITS-1:DATA_W] <= dn_rsp.data;
      end else begin
        old_line_r[dn_held_slot][DATA_W-1:0] <= dn_rsp.data;
      end
    end
    if (mac_old_answer) begin
      old_mac_got_r[mac_held_slot] <= 1'b1;
      old_mac_r[mac_held_slot] <= mac_rsp.mac;
    end
    if (gh_old_answer) begin
      old_hash_got_r[gh_held_slot] <= 1'b1;
      old_hash_r[gh_held_slot] <= gh_rsp.hash[BLOCK_W-1-:MAC_W];
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Each port carries the line of its own channel only
      assert (!dn_port_valid[0] || !TWO_CHANNELS || dn_port_req[0].line_addr == LINE_PROT);
      assert (!dn_port_valid[1] || (TWO_CHANNELS && dn_port_req[1].line_addr == LINE_PASS));

      // Nothing is duplicated: entries are taken free and leave once
      assert (!rd_fire || !rd_open_r[rd_alloc_idx]);
      assert (!wr_fire || !wr_open_r[wr_alloc_idx]);
      assert (!rd_rsp_valid || rd_open_r[rd_rsp_idx]);
      assert (!wr_rsp_valid || wr_open_r[wr_rsp_idx]);

      // Completions leave in allocation order per ID
      assert (!rd_rsp_valid || rd_order_ok);
      assert (!wr_rsp_valid || wr_order_ok);

      // A read fetches after the writes allocated before it have landed
      if (!CHAIN_CHECK && !MERGE_CHECK && dn_req_valid && !dn_busy_r && dn_ready_env &&
          dn_req.cls == DN_DATA_RD) begin
        assert (wr_ack_count_r[dn_req.line_addr==LINE_PASS] == rd_snap_r[PTR_W'(dn_req.tag)]);
        if (dn_req.line_addr == LINE_PROT) begin
          assert (mac_write_count_r == rd_snap_r[PTR_W'(dn_req.tag)]);
        end
      end

      // Reads return the data of the last write allocated before them
      if (DATA_CHECK && rd_rsp_fire) begin
        assert (rd_rsp_resp == RESP_OKAY);
        assert (rd_rsp_data == expect_r[rd_rsp_idx]);
      end
      if (!CHAIN_CHECK && !MERGE_CHECK && wr_rsp_fire) begin
        assert (wr_rsp_resp == RESP_OKAY);
      end

      // Nothing is lost: with a responsive environment every entry leaves in time
      for (int e = 0; e < ENTRIES; e++) begin
        if (FAIR && rd_open_r[e]) begin
          assert (8'(now - stamp_r[e]) < AGE_LIMIT);
        end
        if (FAIR && wr_open_r[e]) begin
          assert (8'(now - wr_stamp_r[e]) < AGE_LIMIT);
        end
      end

      // Return protected data only behind a verified counter and an equal tag.
      // The AES stand-in gives zero masks, so the tag is the hash itself.
      if (CHAIN_CHECK && rd_rsp_fire && rd_prot_r[rd_rsp_idx] && rd_rsp_resp == RESP_OKAY) begin
        assert (ctr_ok_r[rd_rsp_idx] && mac_got_r[rd_rsp_idx] && gh_got_r[rd_rsp_idx]);
        assert (hash_seen_r[rd_rsp_idx] == mac_seen_r[rd_rsp_idx]);
      end

      // Encrypt only under the counter handed to the entry
      if (CHAIN_CHECK && aes_fire) begin
        assert (!aes_req.raw && !aes_req.key.tree);
        assert (iv_ok_r[aes_write][aes_slot]);
        assert (aes_req.data[BLOCK_W-1-:IV_FIELD_W] == iv_r[aes_write][aes_slot]);
      end


      // A partial protected write stores its strobed bytes over the old line,
      // and only once that line has passed its check. Pads are zero here.
      if (MERGE_CHECK && dn_new_write && wr_prot_r[dn_write_slot]) begin
        if (partial[dn_write_slot]) begin
          assert (old_pass[dn_write_slot] && old_beats_r[dn_write_slot] == '1);
          assert (dn_req.data == merged);
        end else begin
          assert (dn_req.data == new_data_r[dn_write_slot]);
        end
      end
      if (MERGE_CHECK && wr_rsp_fire && partial[wr_rsp_idx] && !old_pass[wr_rsp_idx]) begin
        assert (wr_rsp_resp == RESP_SLVERR);
      end

      if (MERGE_CHECK) begin
        cover (dn_new_write && partial[dn_write_slot]);
        cover (wr_rsp_fire && partial[wr_rsp_idx] && wr_rsp_resp == RESP_SLVERR);
      end else if (CHAIN_CHECK) begin
        cover (rd_rsp_fire && rd_prot_r[rd_rsp_idx] && rd_rsp_resp == RESP_OKAY);
        cover (rd_rsp_fire && rd_prot_r[rd_rsp_idx] && rd_rsp_resp == RESP_SLVERR && ctr_ok_r[rd_rsp_idx]);
      end else begin
        cover (rd_rsp_fire && rd_open_r[!rd_rsp_idx] && rd_older_r[!rd_rsp_idx][rd_rsp_idx] &&
               rd_id_r[!rd_rsp_idx] != rd_id_r[rd_rsp_idx]);
        cover (rd_rsp_fire && rd_rsp_data != '0 && !any_rd_line);
        cover (rd_rsp_fire && rd_rsp_data != '0 && any_rd_line);
      end
    end
  end

endmodule
