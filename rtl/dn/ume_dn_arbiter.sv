// Downstream arbiter and AXI4 master

module ume_dn_arbiter
  import ume_pkg::*;
#(
    parameter  int unsigned SOURCES = DN_SOURCES,
    parameter  int unsigned RD_IDS  = 64,
    parameter  int unsigned WR_IDS  = 32,
    parameter  int unsigned W_LINES = 4,
    localparam int unsigned SRC_W   = $clog2(SOURCES),
    localparam int unsigned RD_ID_W = $clog2(RD_IDS),
    localparam int unsigned WR_ID_W = $clog2(WR_IDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_locked,

    // Masters inside the engine
    input  logic    [SOURCES-1:0] i_req_valid,
    output logic    [SOURCES-1:0] o_req_ready,
    input  dn_req_t [SOURCES-1:0] i_req,
    output logic    [SOURCES-1:0] o_rsp_valid,
    output dn_rsp_t [SOURCES-1:0] o_rsp,
    input  logic    [SOURCES-1:0] i_rsp_hold,

    // AXI4 master write address
    output logic              o_m_awvalid,
    input  logic              i_m_awready,
    output logic [M_ID_W-1:0] o_m_awid,
    output logic [ADDR_W-1:0] o_m_awaddr,
    output logic [       7:0] o_m_awlen,
    output logic [       2:0] o_m_awsize,
    output logic [       1:0] o_m_awburst,
    output logic [       3:0] o_m_awcache,
    output logic [       2:0] o_m_awprot,

    // AXI4 master write data
    output logic              o_m_wvalid,
    input  logic              i_m_wready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [STRB_W-1:0] o_m_wstrb,
    output logic              o_m_wlast,

    // AXI4 master write response
    input  logic              i_m_bvalid,
    output logic              o_m_bready,
    input  logic [M_ID_W-1:0] i_m_bid,
    input  logic [       1:0] i_m_bresp,

    // AXI4 master read address
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    output logic [M_ID_W-1:0] o_m_arid,
    output logic [ADDR_W-1:0] o_m_araddr,
    output logic [       7:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,
    output logic [       3:0] o_m_arcache,
    output logic [       2:0] o_m_arprot,

    // AXI4 master read data
    input  logic              i_m_rvalid,
    output logic              o_m_rready,
    input  logic [M_ID_W-1:0] i_m_rid,
    input  logic [DATA_W-1:0] i_m_rdata,
    input  logic [       1:0] i_m_rresp,
    input  logic              i_m_rlast,

    // Activity and statistics events
    output logic       o_busy,
    output logic       o_stat_rd_line,
    output logic       o_stat_wr_line,
    output logic       o_stat_meta_rd,
    output logic       o_stat_meta_wr,
    output logic [1:0] o_stat_dn_errors
);

  localparam int unsigned RD_COUNT_W = $clog2(RD_IDS + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_IDS + 1);
  localparam int unsigned WEIGHT_W = 4;
  localparam logic [7:0] LINE_LEN = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [2:0] PROT_DATA = 3'b000;

  typedef struct packed {
    logic [RD_ID_W-1:0] id;
    line_addr_t line_addr;
  } ar_entry_t;

  typedef struct packed {
    logic [WR_ID_W-1:0] id;
    line_addr_t line_addr;
  } aw_entry_t;

  typedef struct packed {
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } w_entry_t;

  typedef struct packed {
    logic [WR_ID_W-1:0] id;
    axi_resp_e resp;
  } b_entry_t;

  typedef struct packed {
    logic [SRC_W-1:0] src;
    logic [JOB_W-1:0] tag;
    b_entry_t entry;
  } b_queue_t;

  // Port state, set further down
  logic active_r;
  logic [SOURCES-1:0] drop_want;
  logic [SOURCES-1:0] drop_pending_r;

  // Round-robin pick after the last winner
  function automatic logic [SOURCES-1:0] rr_pick(input logic [SOURCES-1:0] request,
                                                 input logic [SRC_W-1:0] last);
    logic [SOURCES-1:0] grant;
    logic found;
    grant = '0;
    found = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      if (!found && request[i] && (SRC_W'(i) > last)) begin
        grant[i] = 1'b1;
        found = 1'b1;
      end
    end
    for (int i = 0; i < SOURCES; i++) begin
      if (!found && request[i]) begin
        grant[i] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [SRC_W-1:0] onehot_index(input logic [SOURCES-1:0] onehot);
    logic [SRC_W-1:0] index;
    index = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (onehot[i]) begin
        index = SRC_W'(i);
      end
    end
    return index;
  endfunction

  // Leave the request ports closed for a cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Request classes
  logic [SOURCES-1:0] want_data_rd;
  logic [SOURCES-1:0] want_meta_rd;
  logic [SOURCES-1:0] want_data_wr;
  logic [SOURCES-1:0] want_meta_wr;
  logic [SOURCES-1:0] hold_r;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      logic open;
      open = active_r && i_req_valid[s];
      want_data_rd[s] = open && !hold_r[s] && (i_req[s].cls == DN_DATA_RD);
      want_meta_rd[s] = open && !hold_r[s] && (i_req[s].cls == DN_META_RD);
      want_data_wr[s] = open && !drop_pending_r[s] && (i_req[s].cls == DN_DATA_WR);
      want_meta_wr[s] = open && !drop_pending_r[s] && (i_req[s].cls == DN_META_WR);
    end
  end

  // Read ID pool
  logic [RD_IDS-1:0] rd_free_r;
  logic [RD_COUNT_W-1:0] rd_free_count_r;
  logic [RD_ID_W-1:0] rd_alloc_id;
  logic rd_release;
  logic [RD_ID_W-1:0] rd_release_id;

  always_comb begin
    rd_alloc_id = '0;
    for (int i = RD_IDS - 1; i >= 0; i--) begin
      if (rd_free_r[i]) begin
        rd_alloc_id = RD_ID_W'(i);
      end
    end
  end

  // Write ID pool
  logic [WR_IDS-1:0] wr_free_r;
  logic [WR_COUNT_W-1:0] wr_free_count_r;
  logic [WR_ID_W-1:0] wr_alloc_id;
  logic wr_release;
  logic [WR_ID_W-1:0] wr_release_id;

  always_comb begin
    wr_alloc_id = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (wr_free_r[i]) begin
        wr_alloc_id = WR_ID_W'(i);
      end
    end
  end

  // Output queues
  logic ar_push;
  logic ar_pop;
  logic ar_valid;
  logic ar_full;
  ar_entry_t ar_in;
  ar_entry_t ar_head;
  logic aw_push;
  logic aw_pop;
  logic aw_valid;
  logic aw_full;
  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic w_load;
  logic w_pop;
  logic w_valid;
  logic w_full;
  w_entry_t w_in;
  w_entry_t w_head;

  // Read grant, with credits that keep data reads off the last free IDs
  logic data_rd_ok;
  logic meta_rd_ok;
  logic [SOURCES-1:0] rd_data_cand;
  logic [SOURCES-1:0] rd_meta_cand;
  logic rd_pick_meta;
  logic [SOURCES-1:0] rd_grant;
  logic [SRC_W-1:0] rd_grant_src;
  logic [SRC_W-1:0] rd_last_data_r;
  logic [SRC_W-1:0] rd_last_meta_r;
  logic rd_turn_meta_r;
  logic [WEIGHT_W-1:0] rd_run_r;

  // Keep at least one read for metadata, so an eviction can always finish
  // The settings are registered here, because they only need to take effect
  // eventually and this keeps them off the grant path.
  logic [4:0] meta_credits_r;
  logic [WEIGHT_W-1:0] data_weight_r;
  logic [WEIGHT_W-1:0] meta_weight_r;

  always_ff @(posedge i_clk) begin
    meta_credits_r <= (i_cfg.arb_meta_credits == '0) ? 5'd1 : i_cfg.arb_meta_credits;
    data_weight_r  <= (i_cfg.arb_data_weight == '0) ? WEIGHT_W'(1) : i_cfg.arb_data_weight;
    meta_weight_r  <= (i_cfg.arb_meta_weight == '0) ? WEIGHT_W'(1) : i_cfg.arb_meta_weight;
  end

  assign data_rd_ok   = !ar_full && (rd_free_count_r > RD_COUNT_W'(meta_credits_r));
  assign meta_rd_ok   = !ar_full && (rd_free_count_r != '0);
  assign rd_data_cand = data_rd_ok ? want_data_rd : '0;
  assign rd_meta_cand = meta_rd_ok ? want_meta_rd : '0;

  always_comb begin
    if ((|rd_data_cand) && (|rd_meta_cand)) begin
      rd_pick_meta = rd_turn_meta_r;
    end else begin
      rd_pick_meta = |rd_meta_cand;
    end
    if (rd_pick_meta) begin
      rd_grant = rr_pick(rd_meta_cand, rd_last_meta_r);
    end else begin
      rd_grant = rr_pick(rd_data_cand, rd_last_data_r);
    end
  end

  assign rd_grant_src = onehot_index(rd_grant);

  // Write grant needs an ID, an AW slot and room for the line
  // The pick ignores the lock's address check, which only cancels the grant
  // afterwards. This keeps the window compare off the wide data select.
  logic wr_ok;
  logic [SOURCES-1:0] wr_data_cand;
  logic [SOURCES-1:0] wr_meta_cand;
  logic wr_pick_meta;
  logic [SOURCES-1:0] wr_pick;
  logic [SOURCES-1:0] wr_grant;
  logic [SOURCES-1:0] drop_grant;
  logic [SRC_W-1:0] wr_pick_src;
  logic [SRC_W-1:0] wr_last_data_r;
  logic [SRC_W-1:0] wr_last_meta_r;
  logic wr_turn_meta_r;
  logic [WEIGHT_W-1:0] wr_run_r;

  assign wr_ok = !aw_full && !w_full && (wr_free_count_r != '0);
  assign wr_data_cand = wr_ok ? want_data_wr : '0;
  assign wr_meta_cand = wr_ok ? want_meta_wr : '0;

  always_comb begin
    if ((|wr_data_cand) && (|wr_meta_cand)) begin
      wr_pick_meta = wr_turn_meta_r;
    end else begin
      wr_pick_meta = |wr_meta_cand;
    end
    if (wr_pick_meta) begin
      wr_pick = rr_pick(wr_meta_cand, wr_last_meta_r);
    end else begin
      wr_pick = rr_pick(wr_data_cand, wr_last_data_r);
    end
  end

  assign wr_grant = wr_pick & ~drop_want;
  assign wr_pick_src = onehot_index(wr_pick);

  // Weighted share between data and metadata
  logic rd_contended;
  logic wr_contended;
  logic [WEIGHT_W-1:0] rd_limit;
  logic [WEIGHT_W-1:0] wr_limit;

  assign rd_contended = (|rd_data_cand) && (|rd_meta_cand);
  assign wr_contended = (|wr_data_cand) && (|wr_meta_cand);
  assign rd_limit = rd_turn_meta_r ? meta_weight_r : data_weight_r;
  assign wr_limit = wr_turn_meta_r ? meta_weight_r : data_weight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_turn_meta_r <= 1'b0;
      rd_run_r <= '0;
      rd_last_data_r <= SRC_W'(SOURCES - 1);
      rd_last_meta_r <= SRC_W'(SOURCES - 1);
      wr_turn_meta_r <= 1'b0;
      wr_run_r <= '0;
      wr_last_data_r <= SRC_W'(SOURCES - 1);
      wr_last_meta_r <= SRC_W'(SOURCES - 1);
    end else begin
      if (|rd_grant) begin
        if (rd_pick_meta) begin
          rd_last_meta_r <= rd_grant_src;
        end else begin
          rd_last_data_r <= rd_grant_src;
        end
      end
      if (rd_contended) begin
        if (rd_run_r + 1'b1 >= rd_limit) begin
          rd_turn_meta_r <= !rd_turn_meta_r;
          rd_run_r <= '0;
        end else begin
          rd_run_r <= rd_run_r + 1'b1;
        end
      end
      if (|wr_grant) begin
        if (wr_pick_meta) begin
          wr_last_meta_r <= wr_pick_src;
        end else begin
          wr_last_data_r <= wr_pick_src;
        end
      end
      if (wr_contended) begin
        if (wr_run_r + 1'b1 >= wr_limit) begin
          wr_turn_meta_r <= !wr_turn_meta_r;
          wr_run_r <= '0;
        end else begin
          wr_run_r <= wr_run_r + 1'b1;
        end
      end
    end
  end

  // Owner of every ID in flight
  // The owner and tag tables are written in the cycle after the grant, so the
  // grant's fanout to every table entry is off the request path. A response
  // can name an ID at the earliest two cycles after its grant, because its
  // address leaves the queue no earlier than the next cycle.
  logic [SRC_W-1:0] rd_src_r[RD_IDS];
  logic [JOB_W-1:0] rd_tag_r[RD_IDS];
  logic [RD_IDS-1:0] rd_err_r;
  logic [SRC_W-1:0] wr_src_r[WR_IDS];
  logic [JOB_W-1:0] wr_tag_r[WR_IDS];
  logic rd_owner_load_r;
  logic [RD_ID_W-1:0] rd_owner_id_r;
  logic [SRC_W-1:0] rd_owner_src_r;
  logic [JOB_W-1:0] rd_owner_tag_r;
  logic wr_owner_load_r;
  logic [WR_ID_W-1:0] wr_owner_id_r;
  logic [SRC_W-1:0] wr_owner_src_r;
  logic [JOB_W-1:0] wr_owner_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_owner_load_r <= 1'b0;
      wr_owner_load_r <= 1'b0;
    end else begin
      rd_owner_load_r <= |rd_grant;
      wr_owner_load_r <= |wr_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|rd_grant) begin
      rd_owner_id_r  <= rd_alloc_id;
      rd_owner_src_r <= rd_grant_src;
      rd_owner_tag_r <= i_req[rd_grant_src].tag;
    end
    if (|wr_grant) begin
      wr_owner_id_r  <= wr_alloc_id;
      wr_owner_src_r <= wr_pick_src;
      wr_owner_tag_r <= i_req[wr_pick_src].tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_owner_load_r) begin
      rd_src_r[rd_owner_id_r] <= rd_owner_src_r;
      rd_tag_r[rd_owner_id_r] <= rd_owner_tag_r;
    end
    if (wr_owner_load_r) begin
      wr_src_r[wr_owner_id_r] <= wr_owner_src_r;
      wr_tag_r[wr_owner_id_r] <= wr_owner_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_free_r <= '1;
      rd_free_count_r <= RD_COUNT_W'(RD_IDS);
      wr_free_r <= '1;
      wr_free_count_r <= WR_COUNT_W'(WR_IDS);
    end else begin
      if (rd_release) begin
        rd_free_r[rd_release_id] <= 1'b1;
      end
      if (|rd_grant) begin
        rd_free_r[rd_alloc_id] <= 1'b0;
      end
      if ((|rd_grant) && !rd_release) begin
        rd_free_count_r <= rd_free_count_r - 1'b1;
      end else if (rd_release && !(|rd_grant)) begin
        rd_free_count_r <= rd_free_count_r + 1'b1;
      end
      if (wr_release) begin
        wr_free_r[wr_release_id] <= 1'b1;
      end
      if (|wr_grant) begin
        wr_free_r[wr_alloc_id] <= 1'b0;
      end
      if ((|wr_grant) && !wr_release) begin
        wr_free_count_r <= wr_free_count_r - 1'b1;
      end else if (wr_release && !(|wr_grant)) begin
        wr_free_count_r <= wr_free_count_r + 1'b1;
      end
    end
  end

  // Address and data queues
  assign ar_push = |rd_grant;
  assign ar_in = '{id: rd_alloc_id, line_addr: i_req[rd_grant_src].line_addr};
  assign aw_push = |wr_grant;
  assign aw_in = '{id: wr_alloc_id, line_addr: i_req[wr_pick_src].line_addr};
  assign w_in = '{data: i_req[wr_pick_src].data, strb: i_req[wr_pick_src].strb};

  // Load the W tail slot whenever a write is offered
  always_comb begin
    w_load = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      w_load |= active_r && i_req_valid[s] &&
          ((i_req[s].cls == DN_DATA_WR) || (i_req[s].cls == DN_META_WR));
    end
  end

  ume_dn_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_push),
      .i_load (ar_push),
      .i_data (ar_in),
      .i_pop  (ar_pop),
      .o_valid(ar_valid),
      .o_full (ar_full),
      .o_data (ar_head)
  );

  ume_dn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_load (aw_push),
      .i_data (aw_in),
      .i_pop  (aw_pop),
      .o_valid(aw_valid),
      .o_full (aw_full),
      .o_data (aw_head)
  );

  ume_dn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_LINES)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_load (w_load),
      .i_data (w_in),
      .i_pop  (w_pop),
      .o_valid(w_valid),
      .o_full (w_full),
      .o_data (w_head)
  );

  // Read address channel
  assign o_m_arvalid = ar_valid;
  assign o_m_arid = M_ID_W'(ar_head.id);
  assign o_m_araddr = {ar_head.line_addr, {LINE_OFS_W{1'b0}}};
  assign o_m_arlen = LINE_LEN;
  assign o_m_arsize = BEAT_SIZE;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arcache = CACHE_NORMAL;
  assign o_m_arprot = PROT_DATA;
  assign ar_pop = ar_valid && i_m_arready;

  // Write address channel
  assign o_m_awvalid = aw_valid;
  assign o_m_awid = M_ID_W'(aw_head.id);
  assign o_m_awaddr = {aw_head.line_addr, {LINE_OFS_W{1'b0}}};
  assign o_m_awlen = LINE_LEN;
  assign o_m_awsize = BEAT_SIZE;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awcache = CACHE_NORMAL;
  assign o_m_awprot = PROT_DATA;
  assign aw_pop = aw_valid && i_m_awready;

  // Write data in AW order, two beats a line
  logic w_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= 1'b0;
    end else if (w_valid && i_m_wready) begin
      w_beat_r <= !w_beat_r;
    end
  end

  assign o_m_wvalid = w_valid;
  assign o_m_wdata = w_beat_r ? w_head.data[LINE_BITS-1:DATA_W] : w_head.data[DATA_W-1:0];
  assign o_m_wstrb = w_beat_r ? w_head.strb[LINE_BYTES-1:STRB_W] : w_head.strb[STRB_W-1:0];
  assign o_m_wlast = w_beat_r;
  assign w_pop = w_valid && i_m_wready && w_beat_r;

  // Capture R and B, ready outside reset
  // A beat held by the response merge stays in the capture register, so
  // RREADY drops for that cycle and the next beat waits on the port. RREADY
  // comes from registers only, never from the port's own inputs.
  logic r_hold;

  assign o_m_rready = i_rst_n && !r_hold;
  assign o_m_bready = i_rst_n;

  logic r_valid_r;
  logic [RD_ID_W-1:0] r_id_r;
  logic [DATA_W-1:0] r_data_r;
  axi_resp_e r_resp_r;
  logic r_last_r;
  logic [SOURCES-1:0] r_hit_r;
  logic [JOB_W-1:0] r_tag_r;
  logic b_valid_r;
  b_entry_t b_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_hit_r   <= '0;
      b_valid_r <= 1'b0;
    end else begin
      if (!r_hold) begin
        r_valid_r <= i_m_rvalid;
        r_hit_r   <= i_m_rvalid ? SOURCES'(1) << rd_src_r[RD_ID_W'(i_m_rid)] : '0;
      end
      b_valid_r <= i_m_bvalid;
    end
  end

  // Look up owner and tag on capture, because the ID stays allocated until its last beat
  always_ff @(posedge i_clk) begin
    if (i_m_rvalid && o_m_rready) begin
      r_id_r   <= RD_ID_W'(i_m_rid);
      r_tag_r  <= rd_tag_r[RD_ID_W'(i_m_rid)];
      r_data_r <= i_m_rdata;
      r_resp_r <= axi_resp_e'(i_m_rresp);
      r_last_r <= i_m_rlast;
    end
    if (i_m_bvalid) begin
      b_in_r <= '{id: WR_ID_W'(i_m_bid), resp: axi_resp_e'(i_m_bresp)};
    end
  end

  // Read beats go straight back to their source
  logic r_error;

  assign r_error = (r_resp_r != RESP_OKAY);
  assign r_hold = |(r_hit_r & i_rsp_hold);
  assign rd_release = r_valid_r && r_last_r && !r_hold;
  assign rd_release_id = r_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_r <= '0;
    end else if (r_valid_r && !r_hold) begin
      rd_err_r[r_id_r] <= r_error && !r_last_r;
    end
  end

  // Write responses wait while a read beat goes to the same source
  logic b_head_valid;
  logic b_full;
  b_queue_t b_push;
  b_queue_t b_head;
  logic b_out_valid_r;
  logic [SOURCES-1:0] b_out_hit_r;
  b_queue_t b_out_r;
  logic b_blocked;
  logic b_send;
  logic b_pop;

  // Look up owner and tag on entry, because the ID stays allocated until its pop
  assign b_push = '{src: wr_src_r[b_in_r.id], tag: wr_tag_r[b_in_r.id], entry: b_in_r};

  ume_dn_fifo #(
      .WIDTH($bits(b_queue_t)),
      .DEPTH(WR_IDS)
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_valid_r),
      .i_load (b_valid_r),
      .i_data (b_push),
      .i_pop  (b_pop),
      .o_valid(b_head_valid),
      .o_full (b_full),
      .o_data (b_head)
  );

  // Move the head into the output register, so responses leave from flops
  // The ID is freed on this move, because the register carries its source and tag.
  assign b_blocked = |((r_hit_r | i_rsp_hold) & b_out_hit_r);
  assign b_send = b_out_valid_r && !b_blocked;
  assign b_pop = b_head_valid && (!b_out_valid_r || b_send);
  assign wr_release = b_pop;
  assign wr_release_id = b_head.entry.id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_out_valid_r <= 1'b0;
      b_out_hit_r   <= '0;
    end else if (b_pop) begin
      b_out_valid_r <= 1'b1;
      b_out_hit_r   <= SOURCES'(1) << b_head.src;
    end else if (b_send) begin
      b_out_valid_r <= 1'b0;
      b_out_hit_r   <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_pop) begin
      b_out_r <= b_head;
    end
  end

  // Stop new reads of a source whose write or drop answer is stuck
  // A drop answer waits behind its source's read beats and write response,
  // so without this a source that keeps reading could hold it back forever.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= (b_blocked ? b_out_hit_r : '0) |
          (drop_pending_r & (r_hit_r | b_out_hit_r | i_rsp_hold));
    end
  end

  // Writes dropped under the lock
  // Once locked, a write into the window or the metadata region is taken and
  // answered SLVERR without going downstream. Its master handles it as any
  // failed write, so nothing waits for a grant that never comes.
  logic [PAGE_ADDR_W-1:0] win_end_r;
  logic [PAGE_ADDR_W-1:0] meta_end_r;
  logic regions_on_r;
  logic [SOURCES-1:0][JOB_W-1:0] drop_tag_r;
  logic [SOURCES-1:0] drop_sent;

  always_ff @(posedge i_clk) begin
    win_end_r <= i_cfg.win_base + PAGE_ADDR_W'(i_cfg.win_pages);
    meta_end_r <= i_cfg.meta_base + PAGE_ADDR_W'(META_SPAN >> PAGE_OFS_W);
    regions_on_r <= (i_cfg.win_pages != '0);
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      logic [PAGE_ADDR_W-1:0] page;
      logic in_window;
      logic in_meta;
      page = i_req[s].line_addr[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W];
      in_window = (page >= i_cfg.win_base) && (page < win_end_r);
      in_meta = (page >= i_cfg.meta_base) && (page < meta_end_r);
      drop_want[s] = i_locked && regions_on_r && (in_window || in_meta) &&
          ((i_req[s].cls == DN_DATA_WR) || (i_req[s].cls == DN_META_WR));
    end
  end

  // Take nothing in the first cycle of a reset, before active_r has cleared
  assign drop_grant  = active_r ? (i_req_valid & drop_want & ~drop_pending_r) : '0;
  assign o_req_ready = i_rst_n ? (rd_grant | wr_grant | drop_grant) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= '0;
    end else begin
      drop_pending_r <= (drop_pending_r & ~drop_sent) | drop_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (drop_grant[s]) begin
        drop_tag_r[s] <= i_req[s].tag;
      end
    end
  end

  // Response ports
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      o_rsp_valid[s] = 1'b0;
      o_rsp[s] = '{
          tag: b_out_r.tag,
          write: 1'b1,
          beat: 1'b0,
          data: r_data_r,
          resp: b_out_r.entry.resp
      };
      if (r_hit_r[s]) begin
        o_rsp_valid[s] = 1'b1;
        o_rsp[s] = '{
            tag: r_tag_r,
            write: 1'b0,
            beat: r_last_r,
            data: r_data_r,
            resp: r_resp_r
        };
      end else if (b_out_hit_r[s]) begin
        o_rsp_valid[s] = 1'b1;
      end else if (drop_pending_r[s]) begin
        o_rsp_valid[s] = 1'b1;
        o_rsp[s].tag   = drop_tag_r[s];
        o_rsp[s].resp  = RESP_SLVERR;
      end
      drop_sent[s] = drop_pending_r[s] && !r_hit_r[s] && !b_out_hit_r[s] && !i_rsp_hold[s];
    end
  end

  // Statistics
  logic rd_line_error;
  logic wr_line_error;

  assign rd_line_error = rd_release && (r_error || rd_err_r[r_id_r]);
  assign wr_line_error = b_send && (b_out_r.entry.resp != RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_rd_line   <= 1'b0;
      o_stat_wr_line   <= 1'b0;
      o_stat_meta_rd   <= 1'b0;
      o_stat_meta_wr   <= 1'b0;
      o_stat_dn_errors <= '0;
    end else begin
      o_stat_rd_line   <= ar_pop;
      o_stat_wr_line   <= aw_pop;
      o_stat_meta_rd   <= (|rd_grant) && rd_pick_meta;
      o_stat_meta_wr   <= (|wr_grant) && wr_pick_meta;
      o_stat_dn_errors <= 2'(rd_line_error) + 2'(wr_line_error);
    end
  end

  // Anything queued, outstanding or waiting to answer
  assign o_busy = ar_valid || aw_valid || w_valid || w_beat_r || r_valid_r || b_valid_r ||
      b_head_valid || b_out_valid_r || (|drop_pending_r) ||
      (rd_free_count_r != RD_COUNT_W'(RD_IDS)) || (wr_free_count_r != WR_COUNT_W'(WR_IDS));

  // AXI handshakes hold until accepted
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arid
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awid
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=>
      o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ) && $stable(
      o_m_wlast
  ));

  // Responses name IDs in flight
  a_r_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid |-> (i_m_rid < M_ID_W'(RD_IDS)) && !rd_free_r[RD_ID_W'(i_m_rid)]);
  a_b_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid |-> (i_m_bid < M_ID_W'(WR_IDS)) && !wr_free_r[WR_ID_W'(i_m_bid)]);

  // Grants and credits
  a_one_rd_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant));
  a_one_wr_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_grant));
  a_rd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_free_count_r == RD_COUNT_W'($countones(
      rd_free_r
  )));
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_free_count_r == WR_COUNT_W'($countones(
      wr_free_r
  )));
  a_credits_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|rd_grant) && !rd_pick_meta |->
      rd_free_count_r > RD_COUNT_W'(meta_credits_r));
  a_b_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !b_full || b_pop);
  a_r_owner_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid |-> !(rd_owner_load_r && (RD_ID_W'(i_m_rid) == rd_owner_id_r)));
  a_b_owner_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid |-> !(wr_owner_load_r && (WR_ID_W'(i_m_bid) == wr_owner_id_r)));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_hold |=> r_valid_r && $stable(
      r_hit_r
  ) && $stable(
      r_tag_r
  ) && $stable(
      r_data_r
  ) && $stable(
      r_last_r
  ));
  a_r_hit_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      r_hit_r
  ) && (r_valid_r == (|r_hit_r)));
  a_b_out_hit_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (b_out_hit_r == (b_out_valid_r ? SOURCES'(1) << b_out_r.src : '0)));
  a_b_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_out_valid_r && !b_send |=> b_out_valid_r && $stable(
      b_out_r
  ));
  a_no_write_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_grant & drop_want) == '0);
  a_grant_while_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_ready & ~i_req_valid) == '0);

endmodule
