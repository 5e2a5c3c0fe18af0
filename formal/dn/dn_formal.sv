// Downstream channels proof harness

module dn_formal
  import ume_pkg::*;
  import dn_formal_pkg::*;
  import tb_dn_channels_pkg::*;
#(
    parameter logic [3:0]  CHECKS     = 4'b1111,
    parameter bit          FREE_RESET = 1'b0,
    parameter int unsigned MAX_TAGS   = 4,
    parameter int unsigned IDLE_LIMIT = 16,
    parameter int unsigned R_BOUND    = 2,
    parameter int unsigned B_BOUND    = 12
) (
    input logic                                  clk,
    input logic                                  any_rst_n,
    input logic                                  any_two,
    input logic          [                  1:0] any_granule,
    input cfg_t                                  any_cfg,
    input logic                                  any_lock,
    input logic          [              SOURCES:0] any_valid,
    input dn_class_e     [              SOURCES:0] any_cls,
    input line_addr_t    [              SOURCES:0] any_line,
    input logic          [         CHANNELS-1:0] any_arready,
    input logic          [         CHANNELS-1:0] any_awready,
    input logic          [         CHANNELS-1:0] any_wready,
    input logic          [         CHANNELS-1:0] any_rvalid,
    input logic          [CHANNELS-1:0][RD_ID_W-1:0] any_rid,
    input logic          [CHANNELS-1:0][      1:0] any_rresp,
    input logic          [CHANNELS-1:0][      7:0] any_rdata,
    input logic          [         CHANNELS-1:0] any_bvalid,
    input logic          [CHANNELS-1:0][WR_ID_W-1:0] any_bid,
    input logic          [CHANNELS-1:0][      1:0] any_bresp,
    input logic                                  any_watch_req
);

  localparam int unsigned PORTS = SOURCES + 1;
  localparam int unsigned TRK = int'(DN_SRC_TRACKER);
  localparam int unsigned COUNT_W = $clog2(MAX_TAGS + 1);
  localparam int unsigned AGE_W = 5;
  localparam int unsigned IDLE_W = $clog2(IDLE_LIMIT + 1);
  localparam int unsigned ENTRY_BIT = TRK_TAG_W - 1;
  localparam int unsigned MARK_BIT = TAG_W - 2;

  function automatic logic at_most_one(input logic [SOURCES-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Start in reset, and with FREE_RESET let the cold reset come and go
  logic started_r = 1'b0;
  logic rst_n;
  logic live_r = 1'b0;

  assign rst_n = started_r && (any_rst_n || !FREE_RESET);

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    live_r <= rst_n;
  end

  // Capture the straps, the settings and the lock as the top level does.
  // Weights and credits stay at 1, because they only choose which master
  // goes first, which the arbiter's own testbench covers, and free weights
  // put the merge task far over its time.
  chan_setting_t chan_r;
  cfg_t cfg_r;
  logic locked_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_r.two <= any_two;
      chan_r.granule <= (any_granule == 2'd3) ? 2'd1 : any_granule;
      cfg_r <= any_cfg;
      cfg_r.arb_data_weight <= 4'd1;
      cfg_r.arb_meta_weight <= 4'd1;
      cfg_r.arb_meta_credits <= 5'd1;
      locked_r <= 1'b0;
    end else if (any_lock) begin
      locked_r <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Masters: the tracker's port per channel, then masters 1 and up. A request
  // holds until taken, and names its master and a fresh tag in its address.
  // -------------------------------------------------------------------------

  logic [PORTS-1:0] port_valid;
  dn_req_t [PORTS-1:0] port_req;
  logic [PORTS-1:0] port_ready;
  logic [PORTS-1:0] port_hold_r;
  dn_req_t [PORTS-1:0] port_held_r;
  logic [PORTS-1:0][COUNT_W-1:0] port_count_r;
  logic [PORTS-1:0] port_mark;
  logic mark_used_r;

  // Tag fields: the tracker's write-entry bit, chosen freely, the mark, the
  // port and a count. One request of the run, chosen freely, carries the
  // mark, so its path can be followed without comparing tags.
  always_comb begin
    logic marking;
    marking = mark_used_r || !any_watch_req;
    for (int p = 0; p < PORTS; p++) begin
      port_mark[p] = !marking && !port_hold_r[p] && any_valid[p];
      marking |= port_mark[p];
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      dn_req_t request;
      line_addr_t line;
      int unsigned source;
      source = (p < CHANNELS) ? TRK : p - 1;
      line = '0;
      for (int k = 0; k < 3; k++) begin
        line[1+k] = any_line[p][1+k];
        line[9+k] = any_line[p][9+k];
        line[17+k] = any_line[p][17+k];
      end
      line[REGION_LSB+:REGION_W] = any_line[p][REGION_LSB+:REGION_W];
      line[SOURCE_LSB+:SOURCE_W] = SOURCE_W'(source);
      line[TAG_LSB+:TAG_W] = {any_line[p][TAG_LSB+ENTRY_BIT], port_mark[p], 1'(p == 1),
                              (TAG_W - 3)'(port_count_r[p])};
      if (p < CHANNELS && line_channel_of(line, chan_r) != 1'(p)) begin
        line[1+chan_r.granule] = !line[1+chan_r.granule];
      end
      request.cls = any_cls[p];
      request.tag = JOB_W'(line[TAG_LSB+:TAG_W]);
      request.line_addr = line;
      request.data = '0;
      request.strb = '0;
      port_req[p] = port_hold_r[p] ? port_held_r[p] : request;
      port_valid[p] = rst_n && (port_hold_r[p] || (any_valid[p] &&
          (port_count_r[p] != COUNT_W'(MAX_TAGS)) && (p != 1 || chan_r.two)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_used_r <= 1'b0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_valid[p] && port_req[p].tag[MARK_BIT]) mark_used_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        port_hold_r[p]  <= 1'b0;
        port_count_r[p] <= '0;
      end else begin
        port_hold_r[p] <= port_valid[p] && !port_ready[p];
        if (port_valid[p] && port_ready[p]) begin
          port_count_r[p] <= port_count_r[p] + 1'b1;
        end
      end
      port_held_r[p] <= port_req[p];
    end
  end

  logic [CHANNELS-1:0] trk_req_valid;
  logic [CHANNELS-1:0] trk_req_ready;
  dn_req_t [CHANNELS-1:0] trk_req;
  logic [SOURCES-1:0] req_valid;
  logic [SOURCES-1:0] req_ready;
  dn_req_t [SOURCES-1:0] req;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      trk_req_valid[c] = port_valid[c];
      trk_req[c] = port_req[c];
      port_ready[c] = trk_req_ready[c];
    end
    req_valid[TRK] = 1'b0;
    req[TRK] = '0;
    for (int s = 1; s < SOURCES; s++) begin
      req_valid[s] = port_valid[s+1];
      req[s] = port_req[s+1];
      port_ready[s+1] = req_ready[s];
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------

  logic [SOURCES-1:0] rsp_valid;
  dn_rsp_t [SOURCES-1:0] rsp;
  logic trk_rd_valid;
  dn_rsp_t trk_rd;
  logic [CHANNELS-1:0] awvalid;
  logic [CHANNELS-1:0] awready;
  logic [CHANNELS-1:0][M_ID_W-1:0] awid;
  logic [CHANNELS-1:0][ADDR_W-1:0] awaddr;
  logic [CHANNELS-1:0] wvalid;
  logic [CHANNELS-1:0] wready;
  logic [CHANNELS-1:0][DATA_W-1:0] wdata;
  logic [CHANNELS-1:0][STRB_W-1:0] wstrb;
  logic [CHANNELS-1:0] wlast;
  logic [CHANNELS-1:0] bvalid;
  logic [CHANNELS-1:0] bready;
  logic [CHANNELS-1:0][M_ID_W-1:0] bid;
  logic [CHANNELS-1:0][1:0] bresp;
  logic [CHANNELS-1:0] arvalid;
  logic [CHANNELS-1:0] arready;
  logic [CHANNELS-1:0][M_ID_W-1:0] arid;
  logic [CHANNELS-1:0][ADDR_W-1:0] araddr;
  logic [CHANNELS-1:0] rvalid;
  logic [CHANNELS-1:0] rready;
  logic [CHANNELS-1:0][M_ID_W-1:0] rid;
  logic [CHANNELS-1:0][DATA_W-1:0] rdata;
  logic [CHANNELS-1:0][1:0] rresp;
  logic [CHANNELS-1:0] rlast;
  logic ch1_clk_en;
  logic [CHANNELS-1:0][SOURCES-1:0] arb_req_valid;
  logic [CHANNELS-1:0][SOURCES-1:0] arb_req_ready;
  dn_req_t [CHANNELS-1:0][SOURCES-1:0] arb_req;
  logic [CHANNELS-1:0][SOURCES-1:0] arb_rsp_valid;
  dn_rsp_t [CHANNELS-1:0][SOURCES-1:0] arb_rsp;
  logic [CHANNELS-1:0][SOURCES-1:0] arb_rsp_hold;
  logic [CHANNELS-1:0] arb_busy;
  arb_probe_t [CHANNELS-1:0] probe;
  gate_state_t ch1_state;

  ume_dn_channels_small u_dn (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg_r),
      .i_chan         (chan_r),
      .i_locked       (locked_r),
      .i_trk_req_valid(trk_req_valid),
      .o_trk_req_ready(trk_req_ready),
      .i_trk_req      (trk_req),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .i_req          (req),
      .o_rsp_valid    (rsp_valid),
      .o_rsp          (rsp),
      .o_trk_rd_valid (trk_rd_valid),
      .o_trk_rd       (trk_rd),
      .o_m_awvalid    (awvalid),
      .i_m_awready    (awready),
      .o_m_awid       (awid),
      .o_m_awaddr     (awaddr),
      .o_m_wvalid     (wvalid),
      .i_m_wready     (wready),
      .o_m_wdata      (wdata),
      .o_m_wstrb      (wstrb),
      .o_m_wlast      (wlast),
      .i_m_bvalid     (bvalid),
      .o_m_bready     (bready),
      .i_m_bid        (bid),
      .i_m_bresp      (bresp),
      .o_m_arvalid    (arvalid),
      .i_m_arready    (arready),
      .o_m_arid       (arid),
      .o_m_araddr     (araddr),
      .i_m_rvalid     (rvalid),
      .o_m_rready     (rready),
      .i_m_rid        (rid),
      .i_m_rdata      (rdata),
      .i_m_rresp      (rresp),
      .i_m_rlast      (rlast),
      .o_ch1_clk_en   (ch1_clk_en),
      .o_arb_req_valid(arb_req_valid),
      .o_arb_req_ready(arb_req_ready),
      .o_arb_req      (arb_req),
      .o_arb_rsp_valid(arb_rsp_valid),
      .o_arb_rsp      (arb_rsp),
      .o_arb_rsp_hold (arb_rsp_hold),
      .o_arb_busy     (arb_busy),
      .o_arb_probe    (probe),
      .o_ch1_state    (ch1_state)
  );

  // -------------------------------------------------------------------------
  // Memory controllers: any ready, any order, answers only for transactions
  // in flight, and a beat or response holds until taken
  // -------------------------------------------------------------------------

  logic [CHANNELS-1:0][RD_IDS-1:0] rd_open_r;
  logic [CHANNELS-1:0][RD_IDS-1:0] rd_beat_r;
  logic [CHANNELS-1:0][WR_IDS-1:0] wr_done_r;
  logic [CHANNELS-1:0][WR_IDS-1:0][WR_ID_W-1:0] aw_queue_r;
  logic [CHANNELS-1:0][1:0] aw_queued_r;
  logic [CHANNELS-1:0][1:0] w_lines_r;
  logic [CHANNELS-1:0] r_wait_r;
  logic [CHANNELS-1:0] b_wait_r;
  logic [CHANNELS-1:0][RD_ID_W-1:0] r_id_r;
  logic [CHANNELS-1:0][7:0] r_data_r;
  logic [CHANNELS-1:0][1:0] r_resp_r;
  logic [CHANNELS-1:0] r_last_r;
  logic [CHANNELS-1:0][WR_ID_W-1:0] b_id_r;
  logic [CHANNELS-1:0][1:0] b_resp_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      arready[c] = any_arready[c];
      awready[c] = any_awready[c];
      wready[c]  = any_wready[c];
      rvalid[c]  = r_wait_r[c] || (rst_n && any_rvalid[c] && rd_open_r[c][any_rid[c]]);
      rid[c]     = M_ID_W'(r_wait_r[c] ? r_id_r[c] : any_rid[c]);
      rdata[c]   = DATA_W'(r_wait_r[c] ? r_data_r[c] : any_rdata[c]);
      rresp[c]   = r_wait_r[c] ? r_resp_r[c] : any_rresp[c];
      rlast[c]   = r_wait_r[c] ? r_last_r[c] : rd_beat_r[c][any_rid[c]];
      bvalid[c]  = b_wait_r[c] || (rst_n && any_bvalid[c] && wr_done_r[c][any_bid[c]]);
      bid[c]     = M_ID_W'(b_wait_r[c] ? b_id_r[c] : any_bid[c]);
      bresp[c]   = b_wait_r[c] ? b_resp_r[c] : any_bresp[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!rst_n) begin
        rd_open_r[c] <= '0;
        rd_beat_r[c] <= '0;
        wr_done_r[c] <= '0;
        aw_queued_r[c] <= '0;
        w_lines_r[c] <= '0;
        r_wait_r[c] <= 1'b0;
        b_wait_r[c] <= 1'b0;
      end else begin
        logic [1:0] queued;
        logic [1:0] lines;
        queued = aw_queued_r[c];
        lines  = w_lines_r[c];

        // Read beats, the last one closing its ID
        r_wait_r[c] <= rvalid[c] && !rready[c];
        if (rvalid[c] && rready[c]) begin
          if (rlast[c]) begin
            rd_open_r[c][RD_ID_W'(rid[c])] <= 1'b0;
            rd_beat_r[c][RD_ID_W'(rid[c])] <= 1'b0;
          end else begin
            rd_beat_r[c][RD_ID_W'(rid[c])] <= 1'b1;
          end
        end
        if (arvalid[c] && arready[c]) begin
          rd_open_r[c][RD_ID_W'(arid[c])] <= 1'b1;
          rd_beat_r[c][RD_ID_W'(arid[c])] <= 1'b0;
        end

        // A write is answered once its address and both beats are in
        b_wait_r[c] <= bvalid[c] && !bready[c];
        if (bvalid[c] && bready[c]) begin
          wr_done_r[c][WR_ID_W'(bid[c])] <= 1'b0;
        end
        if (queued != '0 && lines != '0) begin
          wr_done_r[c][aw_queue_r[c][0]] <= 1'b1;
          aw_queue_r[c][0] <= aw_queue_r[c][1];
          queued = queued - 1'b1;
          lines  = lines - 1'b1;
        end
        if (awvalid[c] && awready[c]) begin
          aw_queue_r[c][queued[0]] <= WR_ID_W'(awid[c]);
          queued = queued + 1'b1;
        end
        if (wvalid[c] && wready[c] && wlast[c]) begin
          lines = lines + 1'b1;
        end
        aw_queued_r[c] <= queued;
        w_lines_r[c] <= lines;
      end
      r_id_r[c] <= RD_ID_W'(rid[c]);
      r_data_r[c] <= rdata[c][7:0];
      r_resp_r[c] <= rresp[c];
      r_last_r[c] <= rlast[c];
      b_id_r[c] <= WR_ID_W'(bid[c]);
      b_resp_r[c] <= bresp[c];
    end
  end

  // Marked transactions on each port, from their address
  logic [CHANNELS-1:0][RD_IDS-1:0] rd_mark_r;
  logic [CHANNELS-1:0][WR_IDS-1:0] wr_mark_r;

  function automatic logic marked(input logic [ADDR_W-1:0] addr);
    return addr[LINE_OFS_W+TAG_LSB+MARK_BIT];
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (arvalid[c] && arready[c]) rd_mark_r[c][RD_ID_W'(arid[c])] <= marked(araddr[c]);
      if (awvalid[c] && awready[c]) wr_mark_r[c][WR_ID_W'(awid[c])] <= marked(awaddr[c]);
    end
  end

  // -------------------------------------------------------------------------
  // Marked request: steered once, to its channel, and every answer taken
  // from its port reaches its master once, in time and unchanged
  // -------------------------------------------------------------------------

  logic arm;
  logic [SRC_W-1:0] arm_source;
  logic arm_read;
  logic arm_drop;
  logic arm_channel;

  always_comb begin
    arm = 1'b0;
    arm_source = '0;
    arm_read = 1'b0;
    arm_drop = 1'b0;
    arm_channel = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_valid[p] && port_ready[p] && port_req[p].tag[MARK_BIT]) begin
        arm = 1'b1;
        arm_source = SRC_W'((p < CHANNELS) ? TRK : p - 1);
        arm_read = (port_req[p].cls == DN_DATA_RD || port_req[p].cls == DN_META_RD);
        arm_drop = !arm_read && locked_r && guarded(port_req[p].line_addr, cfg_r);
        arm_channel = line_channel_of(port_req[p].line_addr, chan_r);
      end
    end
  end

  logic watch_r;
  logic [SRC_W-1:0] watch_source_r;
  logic watch_read_r;
  logic watch_drop_r;
  logic watch_channel_r;
  logic watch_sent_r;

  // Answers of the marked request as they leave a port: two beats or one
  // write response, or the refusal as the request is taken
  logic [CHANNELS-1:0] on_port;
  logic [2:0] taken_now;
  logic [2:0][7:0] taken_data;
  logic [2:0][1:0] taken_resp;
  logic [2:0] cap_r;
  logic [2:0] got_r;
  logic [2:0][AGE_W-1:0] age_r;
  logic [2:0][7:0] data_r;
  logic [2:0][1:0] resp_r;

  always_comb begin
    taken_now = '0;
    taken_data = '0;
    taken_resp = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      on_port[c] = (arvalid[c] && arready[c] && marked(araddr[c])) ||
          (awvalid[c] && awready[c] && marked(awaddr[c]));
      if (rvalid[c] && rready[c] && rd_mark_r[c][RD_ID_W'(rid[c])]) begin
        taken_now[rlast[c]] = 1'b1;
        taken_data[rlast[c]] = rdata[c][7:0];
        taken_resp[rlast[c]] = rresp[c];
      end
      if (bvalid[c] && bready[c] && wr_mark_r[c][WR_ID_W'(bid[c])]) begin
        taken_now[2] = 1'b1;
        taken_resp[2] = bresp[c];
      end
    end
    if (arm && arm_drop) begin
      taken_now[2] = 1'b1;
      taken_resp[2] = RESP_SLVERR;
    end
  end

  // Answer of the marked request at its master this cycle, the tracker's
  // also on its second read port
  logic got_main;
  logic got_second;
  logic got;
  dn_rsp_t got_rsp;
  logic [1:0] got_kind;

  always_comb begin
    got_main = watch_r && rsp_valid[watch_source_r] && rsp[watch_source_r].tag[MARK_BIT];
    got_second = watch_r && (watch_source_r == SRC_W'(TRK)) && trk_rd_valid && trk_rd.tag[MARK_BIT];
    got = got_main || got_second;
    got_rsp = got_second ? trk_rd : rsp[watch_source_r];
    got_kind = got_rsp.write ? 2'd2 : {1'b0, got_rsp.beat};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_r <= 1'b0;
      cap_r <= '0;
      got_r <= '0;
    end else begin
      if (arm) begin
        watch_r <= 1'b1;
        watch_source_r <= arm_source;
        watch_read_r <= arm_read;
        watch_drop_r <= arm_drop;
        watch_channel_r <= arm_channel;
        watch_sent_r <= 1'b0;
      end
      if (on_port != '0) watch_sent_r <= 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (taken_now[k]) begin
          cap_r[k] <= 1'b1;
          age_r[k] <= '0;
          data_r[k] <= taken_data[k];
          resp_r[k] <= taken_resp[k];
        end else if (cap_r[k] && !got_r[k] && age_r[k] != '1) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
      end
      if (got) got_r[got_kind] <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Merge and gate state
  // -------------------------------------------------------------------------

  // A collision is of two read beats, of two write answers, or of one of
  // each. The tracker's pair of read beats, both for read entries and for
  // different beats, is no collision.
  logic [CHANNELS-1:0][SOURCES-1:0] read_offer;
  logic [CHANNELS-1:0][SOURCES-1:0] held;
  logic [CHANNELS-1:0][SOURCES-1:0] taken;
  logic [SOURCES-1:0] pair;
  logic [SOURCES-1:0] collide;
  logic [SOURCES-1:0] read_collide;
  logic [SOURCES-1:0] write_collide;
  logic [SOURCES-1:0] mixed_collide;
  logic [CHANNELS-1:0] r_held;

  always_comb begin
    r_held = '0;
    for (int s = 0; s < SOURCES; s++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        read_offer[c][s] = arb_rsp_valid[c][s] && !arb_rsp[c][s].write;
        held[c][s] = arb_rsp_valid[c][s] && arb_rsp_hold[c][s];
        taken[c][s] = arb_rsp_valid[c][s] && !arb_rsp_hold[c][s];
        r_held[c] |= held[c][s] && read_offer[c][s];
      end
      pair[s] = (s == TRK) && read_offer[0][s] && read_offer[1][s] &&
          !arb_rsp[0][s].tag[ENTRY_BIT] && !arb_rsp[1][s].tag[ENTRY_BIT] &&
          (arb_rsp[0][s].beat != arb_rsp[1][s].beat);
      collide[s] = arb_rsp_valid[0][s] && arb_rsp_valid[1][s] && !pair[s];
      read_collide[s] = collide[s] && read_offer[0][s] && read_offer[1][s];
      write_collide[s] = collide[s] && !read_offer[0][s] && !read_offer[1][s];
      mixed_collide[s] = collide[s] && (read_offer[0][s] != read_offer[1][s]);
    end
  end

  logic [SOURCES-1:0] read_seen_r;
  logic [SOURCES-1:0] read_won_r;
  logic [SOURCES-1:0] write_seen_r;
  logic [SOURCES-1:0] write_won_r;
  logic ch1_want;
  logic [IDLE_W-1:0] ch1_idle_r;

  always_comb begin
    ch1_want = trk_req_valid[1] || arb_busy[1];
    for (int s = 1; s < SOURCES; s++) begin
      ch1_want |= req_valid[s] && line_channel_of(req[s].line_addr, chan_r);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen_r  <= '0;
      read_won_r   <= '0;
      write_seen_r <= '0;
      write_won_r  <= '0;
      ch1_idle_r   <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (read_collide[s]) begin
          read_seen_r[s] <= 1'b1;
          read_won_r[s]  <= taken[1][s];
        end
        if (write_collide[s]) begin
          write_seen_r[s] <= 1'b1;
          write_won_r[s]  <= taken[1][s];
        end
      end
      if (ch1_want) ch1_idle_r <= '0;
      else if (ch1_idle_r != IDLE_W'(IDLE_LIMIT)) ch1_idle_r <= ch1_idle_r + 1'b1;
    end
  end

  // Last cycle's values for the assertions that look one cycle back
  logic past_en_r;
  logic [CHANNELS-1:0][SOURCES-1:0] past_r_held_r;
  dn_rsp_t [CHANNELS-1:0][SOURCES-1:0] past_rsp_r;
  gate_state_t past_state_r;
  logic [CHANNELS-1:0] past_ar_wait_r;
  logic [CHANNELS-1:0] past_aw_wait_r;
  logic [CHANNELS-1:0] past_w_wait_r;
  logic [CHANNELS-1:0][M_ID_W+ADDR_W-1:0] past_ar_r;
  logic [CHANNELS-1:0][M_ID_W+ADDR_W-1:0] past_aw_r;
  logic [CHANNELS-1:0][DATA_W+STRB_W:0] past_w_r;
  logic [CHANNELS-1:0] past_r_hold_r;
  logic [CHANNELS-1:0] past_b_out_wait_r;
  arb_probe_t [CHANNELS-1:0] past_probe_r;

  always_ff @(posedge clk) begin
    past_en_r <= ch1_clk_en;
    past_r_held_r <= held & read_offer;
    past_rsp_r <= arb_rsp;
    past_state_r <= ch1_state;
    past_probe_r <= probe;
    for (int c = 0; c < CHANNELS; c++) begin
      past_ar_wait_r[c] <= arvalid[c] && !arready[c];
      past_aw_wait_r[c] <= awvalid[c] && !awready[c];
      past_w_wait_r[c] <= wvalid[c] && !wready[c];
      past_ar_r[c] <= {arid[c], araddr[c]};
      past_aw_r[c] <= {awid[c], awaddr[c]};
      past_w_r[c] <= {wdata[c], wstrb[c], wlast[c]};
      past_r_hold_r[c] <= probe[c].r_hold;
      past_b_out_wait_r[c] <= probe[c].b_out_valid && !probe[c].b_send;
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  // Steering: every request on the port of its channel, once
  always_ff @(posedge clk) begin
    if (CHECKS[0] && rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (arvalid[c]) begin
          assert (channel_of(araddr[c], chan_r) == 1'(c));
        end
        if (awvalid[c]) begin
          assert (channel_of(awaddr[c], chan_r) == 1'(c));
        end
        if (arb_req_valid[c][TRK]) begin
          assert (trk_req_valid[c] && arb_req[c][TRK] == trk_req[c]);
        end
        for (int s = 1; s < SOURCES; s++) begin
          if (arb_req_valid[c][s]) begin
            assert (req_valid[s] && arb_req[c][s] == req[s] &&
                    line_channel_of(req[s].line_addr, chan_r) == 1'(c));
          end
        end
      end

      // One channel leaves port 1 quiet
      if (!chan_r.two) begin
        a_one_channel_quiet : assert (!arvalid[1] && !awvalid[1] && !wvalid[1] && !ch1_clk_en &&
                                      !trk_req_valid[1] && arb_req_valid[1] == '0);
      end

      // The marked request goes down once, on the port of its channel, and
      // never when the lock refuses it
      if (on_port != '0) begin
        a_req_port : assert (watch_r && !watch_sent_r && !watch_drop_r &&
                             on_port == (watch_channel_r ? 2'b10 : 2'b01) &&
                             (watch_read_r ? (arvalid != '0) : (awvalid != '0)));
      end

      // The unit's own assertions, with the tracker's two ports allowed to
      // be taken together
      a_tracker_channel : assert (!trk_req_valid[0] || !line_channel_of(trk_req[0].line_addr, chan_r));
      a_tracker_channel_1 : assert (!trk_req_valid[1] || line_channel_of(trk_req[1].line_addr, chan_r));
      a_ready_one_channel : assert ((arb_req_ready[0] & arb_req_ready[1] &
                                     ~(SOURCES'(1) << TRK)) == '0);
    end
  end

  // Merge: one answer per master and cycle but the tracker's pair, read
  // beats first, turns, and nothing lost
  always_ff @(posedge clk) begin
    if (CHECKS[1] && rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        // RREADY drops exactly while a read beat of this port is held
        assert (rready[c] == !r_held[c]);

        for (int s = 0; s < SOURCES; s++) begin
          // The master sees exactly the answer that is taken, and channel 1's
          // beat of a tracker pair arrives on the second read port
          if (taken[c][s]) begin
            if (c == 1 && pair[s]) begin
              assert (trk_rd_valid && trk_rd == arb_rsp[c][s]);
            end else begin
              assert (rsp_valid[s] && rsp[s] == arb_rsp[c][s]);
            end
          end

          // A held read beat stays and goes in the next cycle
          if (live_r && past_r_held_r[c][s]) begin
            assert (taken[c][s] && read_offer[c][s] && arb_rsp[c][s].tag == past_rsp_r[c][s].tag &&
                    arb_rsp[c][s].beat == past_rsp_r[c][s].beat);
          end
        end
      end

      for (int s = 0; s < SOURCES; s++) begin
        // One answer a master, and exactly one held on every collision
        assert ((pair[s] || !(taken[0][s] && taken[1][s])) &&
                rsp_valid[s] == (taken[0][s] || taken[1][s]));
        assert (((held[0][s] || held[1][s]) == collide[s]) && !(held[0][s] && held[1][s]));

        // Read beats go first, and the channels take turns per kind
        if (mixed_collide[s]) begin
          assert (taken[0][s] == read_offer[0][s] && taken[1][s] == read_offer[1][s]);
        end
        if (read_collide[s] && read_seen_r[s]) begin
          assert (taken[1][s] != read_won_r[s]);
        end
        if (write_collide[s] && write_seen_r[s]) begin
          assert (taken[1][s] != write_won_r[s]);
        end
      end

      // The second read port carries exactly the tracker's pairs
      a_pair_rule : assert (trk_rd_valid == pair[TRK] &&
                            (!pair[TRK] || (taken[0][TRK] && taken[1][TRK])));

      // Every answer of the marked request reaches its master once, after it
      // left its port, in time, in beat order and unchanged
      if (got) begin
        a_answer_single : assert (!(got_main && got_second));
        a_answer_kind : assert (watch_read_r ? got_kind != 2'd2 : got_kind == 2'd2);
        a_answer_once : assert (!got_r[got_kind] && cap_r[got_kind]);
        a_answer_order : assert (got_kind != 2'd1 || got_r[0]);
        a_answer_content : assert (got_rsp.resp == resp_r[got_kind] &&
                                   (got_kind == 2'd2 || got_rsp.data[7:0] == data_r[got_kind]));
      end

      // Read beats and write responses reach their master in time
      for (int k = 0; k < 3; k++) begin
        if (cap_r[k] && !got_r[k] && !(k == 2 && watch_drop_r)) begin
          assert (age_r[k] < AGE_W'((k == 2) ? B_BOUND : R_BOUND));
        end
      end

      // A refusal is timed by what it waits for. It waits only while its
      // master takes other answers, and from its second cycle its channel
      // grants that master no new read, so in its own channel it waits only
      // for answers already on their way.
      if (watch_drop_r && cap_r[2] && !got_r[2]) begin
        if (!got) begin
          a_drop_busy : assert (rsp_valid[watch_source_r]);
        end
        if (age_r[2] != '0) begin
          a_drop_holds_reads : assert (!probe[watch_channel_r].rd_grant[watch_source_r]);
        end
      end
    end
  end

  // Gate of channel 1
  always_ff @(posedge clk) begin
    // Every gate opens in reset
    if (CHECKS[2] && started_r && !rst_n) begin
      a_clk_en_reset : assert (ch1_clk_en);
    end

    if (CHECKS[2] && rst_n) begin
      // Low in one-channel mode, high while wanted, low after the idle
      // limit, and high for a cycle before channel 1 takes a request
      if (!chan_r.two) begin
        a_clk_en_one_channel : assert (!ch1_clk_en);
      end
      if (chan_r.two && ch1_want) begin
        a_clk_en_wanted : assert (ch1_clk_en);
      end
      if (ch1_idle_r == IDLE_W'(IDLE_LIMIT) && !ch1_want) begin
        a_clk_en_idle : assert (!ch1_clk_en);
      end
      if (arb_req_valid[1] != '0) begin
        a_awake_before_request : assert (past_en_r);
      end

      // A gated edge would change nothing, so the gate model that passes
      // every edge proves the gated unit too
      if (live_r && chan_r.two && !past_en_r) begin
        a_gate_quiet : assert (ch1_state == past_state_r);
      end
      if (!ch1_clk_en) begin
        a_gate_idle : assert (!arb_busy[1] && arb_req_valid[1] == '0 && arb_rsp_valid[1] == '0 &&
                              !rvalid[1] && !bvalid[1]);
      end
    end
  end

  // The arbiter's own assertions for both channels, a_ar_hold to
  // a_grant_while_valid in their order, then its queues' own
  always_ff @(posedge clk) begin
    if (CHECKS[3] && rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (live_r && past_ar_wait_r[c]) begin
          assert (arvalid[c] && {arid[c], araddr[c]} == past_ar_r[c]);
        end
        if (live_r && past_aw_wait_r[c]) begin
          assert (awvalid[c] && {awid[c], awaddr[c]} == past_aw_r[c]);
        end
        if (live_r && past_w_wait_r[c]) begin
          assert (wvalid[c] && {wdata[c], wstrb[c], wlast[c]} == past_w_r[c]);
        end
        if (rvalid[c]) begin
          assert (rid[c] < M_ID_W'(RD_IDS) && !probe[c].rd_free[RD_ID_W'(rid[c])]);
        end
        if (bvalid[c]) begin
          assert (bid[c] < M_ID_W'(WR_IDS) && !probe[c].wr_free[WR_ID_W'(bid[c])]);
        end
        assert (at_most_one(probe[c].rd_grant));
        assert (at_most_one(probe[c].wr_grant));
        assert (probe[c].rd_free_count == RD_COUNT_W'($countones(probe[c].rd_free)));
        assert (probe[c].wr_free_count == WR_COUNT_W'($countones(probe[c].wr_free)));
        if (probe[c].rd_grant != '0 && !probe[c].rd_pick_meta) begin
          assert (probe[c].rd_free_count > RD_COUNT_W'(probe[c].meta_credits));
        end
        if (probe[c].b_valid) begin
          assert (!probe[c].b_full || probe[c].b_pop);
        end
        if (rvalid[c]) begin
          assert (!(probe[c].rd_owner_load && RD_ID_W'(rid[c]) == probe[c].rd_owner_id));
        end
        if (bvalid[c]) begin
          assert (!(probe[c].wr_owner_load && WR_ID_W'(bid[c]) == probe[c].wr_owner_id));
        end
        if (live_r && past_r_hold_r[c]) begin
          assert (probe[c].r_valid && probe[c].r_hit == past_probe_r[c].r_hit &&
                             probe[c].r_tag == past_probe_r[c].r_tag &&
                             probe[c].r_data == past_probe_r[c].r_data &&
                             probe[c].r_last == past_probe_r[c].r_last);
        end
        assert (at_most_one(probe[c].r_hit) && probe[c].r_valid == (probe[c].r_hit != '0));
        assert (probe[c].b_out_hit ==
                                     (probe[c].b_out_valid ? SOURCES'(1) << probe[c].b_out_src : '0));
        if (live_r && past_b_out_wait_r[c]) begin
          assert (probe[c].b_out_valid && probe[c].b_out == past_probe_r[c].b_out);
        end
        assert ((probe[c].wr_grant & probe[c].drop_want) == '0);
        assert ((arb_req_ready[c] & ~arb_req_valid[c]) == '0);

        // The arbiter's queues never overflow or underflow
        if (probe[c].ar_push) begin
          assert (!probe[c].ar_full || probe[c].ar_pop);
        end
        if (probe[c].ar_pop) begin
          assert (probe[c].ar_valid);
        end
        if (probe[c].aw_push) begin
          assert (!probe[c].aw_full || probe[c].aw_pop);
          assert (!probe[c].w_full || probe[c].w_pop);
          assert (probe[c].w_load);
        end
        if (probe[c].aw_pop) begin
          assert (probe[c].aw_valid);
        end
        if (probe[c].w_pop) begin
          assert (probe[c].w_valid);
        end
        if (probe[c].b_pop) begin
          assert (probe[c].b_head_valid);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reachable cases, for the cover task
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_collide_tracker : cover (collide[TRK]);
      c_tracker_pair : cover (trk_rd_valid);
      c_tracker_same_beat : cover (read_collide[TRK] && !arb_rsp[0][TRK].tag[ENTRY_BIT] &&
                                   !arb_rsp[1][TRK].tag[ENTRY_BIT]);
      c_tracker_write_entry : cover (read_collide[TRK] && arb_rsp[1][TRK].tag[ENTRY_BIT]);
      c_read_first : cover (mixed_collide[1]);
      c_write_turns : cover (write_collide[1] && write_seen_r[1]);
      c_watch_pair : cover (got_second);
      c_read_held : cover (r_held != '0);
      c_write_held : cover (((arb_rsp_hold[0] & arb_rsp_valid[0]) != '0) && arb_rsp[0][1].write &&
                            arb_rsp_hold[0][1]);
      c_two_tracker_grants : cover (arb_req_ready[0][TRK] && arb_req_ready[1][TRK]);
      c_turns : cover (read_collide[1] && read_seen_r[1]);
      c_gated_wake : cover (chan_r.two && !past_en_r && ch1_clk_en && ch1_want);
      c_watch_write : cover (got && got_kind == 2'd2 && !watch_drop_r && age_r[2] > 3);
      c_watch_drop : cover (got && watch_drop_r);
      c_drop_waits : cover (got && watch_drop_r && age_r[2] > 2);
      c_watch_read_late : cover (got && got_kind == 2'd0 && age_r[0] == 1);
      c_read_done : cover (got_r[1]);
    end
  end

endmodule
