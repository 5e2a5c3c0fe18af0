// Downstream channel properties

module ume_dn_channels_props
  import ume_pkg::*;
  import tb_dn_channels_pkg::*;
#(
    parameter  int unsigned SOURCES    = DN_SOURCES,
    parameter  int unsigned RD_IDS     = 64,
    parameter  int unsigned WR_IDS     = 32,
    parameter  int unsigned IDLE_LIMIT = 16,
    parameter  int unsigned R_BOUND    = 2,
    parameter  int unsigned B_BOUND    = 400,
    parameter  int unsigned DUP_WINDOW = 64,
    localparam int unsigned TRK_SOURCE = int'(DN_SRC_TRACKER)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input cfg_t          i_cfg,
    input chan_setting_t i_chan,
    input logic          i_locked,
    input logic          i_watch,

    input logic    [CHANNELS-1:0] i_trk_req_valid,
    input logic    [CHANNELS-1:0] o_trk_req_ready,
    input dn_req_t [CHANNELS-1:0] i_trk_req,
    input logic    [ SOURCES-1:0] i_req_valid,
    input logic    [ SOURCES-1:0] o_req_ready,
    input dn_req_t [ SOURCES-1:0] i_req,
    input logic    [ SOURCES-1:0] o_rsp_valid,
    input dn_rsp_t [ SOURCES-1:0] o_rsp,
    input logic                   o_trk_rd_valid,
    input dn_rsp_t                o_trk_rd,

    input logic [CHANNELS-1:0]             o_m_awvalid,
    input logic [CHANNELS-1:0]             i_m_awready,
    input logic [CHANNELS-1:0][M_ID_W-1:0] o_m_awid,
    input logic [CHANNELS-1:0][ADDR_W-1:0] o_m_awaddr,
    input logic [CHANNELS-1:0]             o_m_wvalid,
    input logic [CHANNELS-1:0]             i_m_bvalid,
    input logic [CHANNELS-1:0]             o_m_bready,
    input logic [CHANNELS-1:0][M_ID_W-1:0] i_m_bid,
    input logic [CHANNELS-1:0][       1:0] i_m_bresp,
    input logic [CHANNELS-1:0]             o_m_arvalid,
    input logic [CHANNELS-1:0]             i_m_arready,
    input logic [CHANNELS-1:0][M_ID_W-1:0] o_m_arid,
    input logic [CHANNELS-1:0][ADDR_W-1:0] o_m_araddr,
    input logic [CHANNELS-1:0]             i_m_rvalid,
    input logic [CHANNELS-1:0]             o_m_rready,
    input logic [CHANNELS-1:0][M_ID_W-1:0] i_m_rid,
    input logic [CHANNELS-1:0][DATA_W-1:0] i_m_rdata,
    input logic [CHANNELS-1:0][       1:0] i_m_rresp,
    input logic [CHANNELS-1:0]             i_m_rlast,
    input logic                            o_ch1_clk_en,

    // Inside the unit
    input logic    [CHANNELS-1:0][SOURCES-1:0] arb_req_valid,
    input dn_req_t [CHANNELS-1:0][SOURCES-1:0] arb_req,
    input logic    [CHANNELS-1:0][SOURCES-1:0] arb_rsp_valid,
    input dn_rsp_t [CHANNELS-1:0][SOURCES-1:0] arb_rsp,
    input logic    [CHANNELS-1:0][SOURCES-1:0] arb_rsp_hold,
    input logic    [CHANNELS-1:0]              arb_busy
);

  localparam int unsigned AGE_W = $clog2(B_BOUND + DUP_WINDOW + 2);
  localparam int unsigned IDLE_W = $clog2(IDLE_LIMIT + 1);

  int unsigned failures = 0;
  int unsigned watched[3] = '{0, 0, 0};
  int unsigned requests_watched = 0;
  int unsigned watch_wait_max[3] = '{0, 0, 0};

  // Collisions and answers taken per master
  // A collision is of two read beats, of two write answers (write responses
  // or refusals), or of one of each. The tracker's pair of read beats for
  // read entries and different beats is no collision.
  logic [CHANNELS-1:0][SOURCES-1:0] read_offer;
  logic [CHANNELS-1:0][SOURCES-1:0] held;
  logic [SOURCES-1:0] collide;
  logic [SOURCES-1:0] pair;
  logic [SOURCES-1:0] read_collide;
  logic [SOURCES-1:0] write_collide;
  logic [SOURCES-1:0] mixed_collide;
  logic [CHANNELS-1:0][SOURCES-1:0] taken;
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
      pair[s] = (s == TRK_SOURCE) && read_offer[0][s] && read_offer[1][s] &&
          !arb_rsp[0][s].tag[TRK_TAG_W-1] && !arb_rsp[1][s].tag[TRK_TAG_W-1] &&
          (arb_rsp[0][s].beat != arb_rsp[1][s].beat);
      collide[s] = arb_rsp_valid[0][s] && arb_rsp_valid[1][s] && !pair[s];
      read_collide[s] = collide[s] && read_offer[0][s] && read_offer[1][s];
      write_collide[s] = collide[s] && !read_offer[0][s] && !read_offer[1][s];
      mixed_collide[s] = collide[s] && (read_offer[0][s] != read_offer[1][s]);
    end
  end

  // Channel 1 is wanted while a request waits for it or it holds anything
  logic ch1_want;
  logic [IDLE_W-1:0] ch1_idle_r;

  always_comb begin
    ch1_want = i_trk_req_valid[1] || arb_busy[1];
    for (int s = 0; s < SOURCES; s++) begin
      if (s != TRK_SOURCE) begin
        ch1_want |= i_req_valid[s] && line_channel_of(i_req[s].line_addr, i_chan);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ch1_want) begin
      ch1_idle_r <= '0;
    end else if (ch1_idle_r != IDLE_W'(IDLE_LIMIT)) begin
      ch1_idle_r <= ch1_idle_r + 1'b1;
    end
  end

  // Channel that won the last read and write collision of each master
  logic [SOURCES-1:0] read_seen_r;
  logic [SOURCES-1:0] read_won_r;
  logic [SOURCES-1:0] write_seen_r;
  logic [SOURCES-1:0] write_won_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_seen_r  <= '0;
      read_won_r   <= '0;
      write_seen_r <= '0;
      write_won_r  <= '0;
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
    end
  end

  // Requests leave on the port of their address's channel
  for (genvar c = 0; c < CHANNELS; c++) begin : g_port
    a_ar_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_m_arvalid[c] |-> channel_of(o_m_araddr[c], i_chan) == 1'(c))
    else begin
      failures++;
      $error("dn props: read address %h on port %0d", o_m_araddr[c], c);
    end

    a_aw_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_m_awvalid[c] |-> channel_of(o_m_awaddr[c], i_chan) == 1'(c))
    else begin
      failures++;
      $error("dn props: write address %h on port %0d", o_m_awaddr[c], c);
    end

    a_tracker_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arb_req_valid[c][TRK_SOURCE] |-> i_trk_req_valid[c] && arb_req[c][TRK_SOURCE] == i_trk_req[c])
    else begin
      failures++;
      $error("dn props: tracker port %0d request reached the wrong arbiter", c);
    end

    // RREADY drops exactly while a read beat of this port is held
    a_rready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_rready[c] == !r_held[c])
    else begin
      failures++;
      $error("dn props: RREADY of port %0d is %0d with a held beat %0d", c, o_m_rready[c],
             r_held[c]);
    end

    for (genvar s = 0; s < SOURCES; s++) begin : g_source
      if (s != TRK_SOURCE) begin : g_steered
        a_steer :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            arb_req_valid[c][s] |-> i_req_valid[s] && arb_req[c][s] == i_req[s] &&
            line_channel_of(i_req[s].line_addr, i_chan) == 1'(c))
        else begin
          failures++;
          $error("dn props: master %0d request steered to arbiter %0d", s, c);
        end
      end

      // A held read beat stays and goes in the next cycle
      // A held write answer stays in its arbiter, but that arbiter's own
      // read beat or write response can take its place on the merge.
      a_read_held_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          held[c][s] && read_offer[c][s] |=> taken[c][s] && read_offer[c][s] &&
          arb_rsp[c][s].tag == $past(
          arb_rsp[c][s].tag
      ) && arb_rsp[c][s].beat == $past(
          arb_rsp[c][s].beat
      ))
      else begin
        failures++;
        $error("dn props: held read beat of channel %0d for master %0d not kept or held twice", c,
               s);
      end

      // The master sees exactly the answer that is taken, and the tracker
      // channel 1's beat of a pair on its second read port
      a_taken_shown :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          taken[c][s] |-> ((c == 1) && pair[s]) ? (o_trk_rd_valid && o_trk_rd === arb_rsp[c][s]) :
          (o_rsp_valid[s] && o_rsp[s] === arb_rsp[c][s]))
      else begin
        failures++;
        $error("dn props: master %0d does not see the answer of channel %0d", s, c);
      end
    end
  end

  // Merge rules per master
  for (genvar s = 0; s < SOURCES; s++) begin : g_merge
    a_one_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pair[s] || !(taken[0][s] && taken[1][s])) &&
        (o_rsp_valid[s] == (taken[0][s] || taken[1][s])))
    else begin
      failures++;
      $error("dn props: master %0d got %0d answers", s, taken[0][s] + taken[1][s]);
    end

    // Exactly one answer waits on a collision, and none without one
    a_hold_on_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((held[0][s] || held[1][s]) == collide[s]) && !(held[0][s] && held[1][s]))
    else begin
      failures++;
      $error("dn props: master %0d answer held without a collision, or not held in one", s);
    end

    a_read_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mixed_collide[s] |-> (taken[0][s] == read_offer[0][s]) && (taken[1][s] == read_offer[1][s]))
    else begin
      failures++;
      $error("dn props: master %0d took a write answer before a read beat", s);
    end

    a_read_turns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_collide[s] && read_seen_r[s] |-> taken[1][s] != read_won_r[s])
    else begin
      failures++;
      $error("dn props: channel %0d won two read collisions of master %0d in a row",
             read_won_r[s], s);
    end

    a_write_turns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_collide[s] && write_seen_r[s] |-> taken[1][s] != write_won_r[s])
    else begin
      failures++;
      $error("dn props: channel %0d won two write collisions of master %0d in a row",
             write_won_r[s], s);
    end
  end

  // The tracker's second read port carries exactly the pairs, both taken
  a_pair_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_trk_rd_valid == pair[TRK_SOURCE]) &&
      (!pair[TRK_SOURCE] || (taken[0][TRK_SOURCE] && taken[1][TRK_SOURCE])))
  else begin
    failures++;
    $error("dn props: second read port valid %0d where the pair rule gives %0d", o_trk_rd_valid,
           pair[TRK_SOURCE]);
  end

  // Every gate opens in reset
  a_clk_en_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ch1_clk_en)
  else begin
    failures++;
    $error("dn props: channel 1 clock gated in reset");
  end

  // One channel leaves port 1 quiet and gated
  a_one_channel_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_chan.two |-> !o_m_arvalid[1] && !o_m_awvalid[1] && !o_m_wvalid[1] && !o_ch1_clk_en &&
      !i_trk_req_valid[1] && (arb_req_valid[1] == '0))
  else begin
    failures++;
    $error("dn props: port 1 active in one-channel mode");
  end

  // Channel 1 is clocked while wanted and gated after its idle limit
  a_clk_en_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chan.two && ch1_want |-> o_ch1_clk_en)
  else begin
    failures++;
    $error("dn props: channel 1 gated while wanted");
  end

  a_clk_en_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ch1_idle_r == IDLE_W'(IDLE_LIMIT) && !ch1_want |-> !o_ch1_clk_en)
  else begin
    failures++;
    $error("dn props: channel 1 clocked after %0d idle cycles", IDLE_LIMIT);
  end

  a_awake_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (arb_req_valid[1] != '0) |-> $past(o_ch1_clk_en))
  else begin
    failures++;
    $error("dn props: channel 1 offered a request on the first cycle of its clock");
  end

  // A closed gate leaves channel 1 with nothing to do
  a_gate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_ch1_clk_en |-> !arb_busy[1] && (arb_req_valid[1] == '0) && (arb_rsp_valid[1] == '0) &&
      !i_m_rvalid[1] && !i_m_bvalid[1])
  else begin
    failures++;
    $error("dn props: channel 1 gated with work in it");
  end

  // Watch one request at a time from its master: it goes down once, on the
  // port of its channel and never when the lock refuses it, and is answered
  // in beat order, once per beat or write, only after it went down
  logic req_arm;
  logic [SOURCE_W-1:0] req_arm_source;
  logic [JOB_W-1:0] req_arm_tag;
  logic req_arm_read;
  logic req_arm_drop;
  logic req_arm_channel;

  always_comb begin
    dn_req_t request;
    req_arm = 1'b0;
    request = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (!req_arm && i_trk_req_valid[c] && o_trk_req_ready[c]) begin
        req_arm = 1'b1;
        request = i_trk_req[c];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (!req_arm && s != TRK_SOURCE && i_req_valid[s] && o_req_ready[s]) begin
        req_arm = 1'b1;
        request = i_req[s];
      end
    end
    req_arm_source = SOURCE_W'(source_of(request.line_addr));
    req_arm_tag = request.tag;
    req_arm_read = (request.cls == DN_DATA_RD || request.cls == DN_META_RD);
    req_arm_drop = !req_arm_read && i_locked && guarded(request.line_addr, i_cfg);
    req_arm_channel = line_channel_of(request.line_addr, i_chan);
  end

  logic req_watch_r;
  logic [SOURCE_W-1:0] req_source_r;
  logic [JOB_W-1:0] req_tag_r;
  logic req_read_r;
  logic req_drop_r;
  logic req_channel_r;
  logic req_sent_r;
  logic [1:0] req_answers_r;
  logic [CHANNELS-1:0] req_on_port;
  logic req_answer;
  logic req_second;
  dn_rsp_t req_rsp;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      req_on_port[c] = req_watch_r &&
          ((o_m_arvalid[c] && i_m_arready[c] &&
            source_of(o_m_araddr[c][ADDR_W-1:LINE_OFS_W]) == int'(req_source_r) &&
            tag_of(o_m_araddr[c][ADDR_W-1:LINE_OFS_W]) == req_tag_r) ||
           (o_m_awvalid[c] && i_m_awready[c] &&
            source_of(o_m_awaddr[c][ADDR_W-1:LINE_OFS_W]) == int'(req_source_r) &&
            tag_of(o_m_awaddr[c][ADDR_W-1:LINE_OFS_W]) == req_tag_r));
    end
    req_second = req_watch_r && (int'(req_source_r) == TRK_SOURCE) && o_trk_rd_valid &&
        o_trk_rd.tag == req_tag_r;
    req_answer = req_watch_r && o_rsp_valid[req_source_r] && o_rsp[req_source_r].tag == req_tag_r;
    req_rsp = req_second ? o_trk_rd : o_rsp[req_source_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_watch_r <= 1'b0;
    end else if (!req_watch_r || req_answers_r == (req_read_r ? 2'd2 : 2'd1)) begin
      if (req_watch_r) requests_watched++;
      req_watch_r <= req_arm && i_watch;
      req_source_r <= req_arm_source;
      req_tag_r <= req_arm_tag;
      req_read_r <= req_arm_read;
      req_drop_r <= req_arm_drop;
      req_channel_r <= req_arm_channel;
      req_sent_r <= 1'b0;
      req_answers_r <= '0;
    end else begin
      if (req_on_port != '0) req_sent_r <= 1'b1;
      if (req_answer || req_second) req_answers_r <= req_answers_r + 1'b1;
    end
  end

  a_req_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_on_port != '0) |-> !req_sent_r && !req_drop_r &&
      req_on_port == (req_channel_r ? 2'b10 : 2'b01) &&
      (req_read_r ? (o_m_arvalid != '0) : (o_m_awvalid != '0)))
  else begin
    failures++;
    $error("dn props: master %0d tag %0d went down twice, on the wrong port or when refused",
           req_source_r, req_tag_r);
  end

  a_req_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_answer || req_second |-> !(req_answer && req_second) && req_rsp.write == !req_read_r &&
      (req_drop_r || req_sent_r) && (!req_read_r || req_rsp.beat == req_answers_r[0]) &&
      (!req_drop_r || req_rsp.resp == RESP_SLVERR))
  else begin
    failures++;
    $error("dn props: master %0d tag %0d answered out of turn", req_source_r, req_tag_r);
  end

  // Watch one answer at a time from its port, or a dropped write from its master
  // The watch decodes master and tag from the address fields that the
  // testbench sets, and looks for repeats for DUP_WINDOW cycles after delivery.
  // It stops early when the master takes a new request with the same tag,
  // because a busy master reuses a tag well inside that window.
  line_addr_t rd_line_r[CHANNELS][RD_IDS];
  line_addr_t wr_line_r[CHANNELS][WR_IDS];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (o_m_arvalid[c] && i_m_arready[c]) begin
        rd_line_r[c][o_m_arid[c]] <= o_m_araddr[c][ADDR_W-1:LINE_OFS_W];
      end
      if (o_m_awvalid[c] && i_m_awready[c]) begin
        wr_line_r[c][o_m_awid[c]] <= o_m_awaddr[c][ADDR_W-1:LINE_OFS_W];
      end
    end
  end

  // Find an event to watch, the rarest kinds first
  logic arm;
  logic [SOURCE_W-1:0] arm_source;
  logic [JOB_W-1:0] arm_tag;
  logic arm_write;
  logic arm_beat;
  logic arm_drop;
  logic [DATA_W-1:0] arm_data;
  logic [1:0] arm_resp;

  always_comb begin
    arm = 1'b0;
    arm_source = '0;
    arm_tag = '0;
    arm_write = 1'b0;
    arm_beat = 1'b0;
    arm_drop = 1'b0;
    arm_data = '0;
    arm_resp = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (!arm && i_trk_req_valid[c] && o_trk_req_ready[c] && i_locked &&
          (i_trk_req[c].cls == DN_DATA_WR || i_trk_req[c].cls == DN_META_WR) &&
          guarded(i_trk_req[c].line_addr, i_cfg)) begin
        arm = 1'b1;
        arm_source = SOURCE_W'(TRK_SOURCE);
        arm_tag = i_trk_req[c].tag;
        arm_write = 1'b1;
        arm_drop = 1'b1;
        arm_resp = RESP_SLVERR;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (!arm && s != TRK_SOURCE && i_req_valid[s] && o_req_ready[s] && i_locked &&
          (i_req[s].cls == DN_DATA_WR || i_req[s].cls == DN_META_WR) &&
          guarded(i_req[s].line_addr, i_cfg)) begin
        arm = 1'b1;
        arm_source = SOURCE_W'(s);
        arm_tag = i_req[s].tag;
        arm_write = 1'b1;
        arm_drop = 1'b1;
        arm_resp = RESP_SLVERR;
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (!arm && i_m_rvalid[c] && o_m_rready[c] && (i_m_rid[c] < M_ID_W'(RD_IDS))) begin
        arm = 1'b1;
        arm_source = SOURCE_W'(source_of(rd_line_r[c][i_m_rid[c]]));
        arm_tag = tag_of(rd_line_r[c][i_m_rid[c]]);
        arm_beat = i_m_rlast[c];
        arm_data = i_m_rdata[c];
        arm_resp = i_m_rresp[c];
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (!arm && i_m_bvalid[c] && o_m_bready[c] && (i_m_bid[c] < M_ID_W'(WR_IDS))) begin
        arm = 1'b1;
        arm_source = SOURCE_W'(source_of(wr_line_r[c][i_m_bid[c]]));
        arm_tag = tag_of(wr_line_r[c][i_m_bid[c]]);
        arm_write = 1'b1;
        arm_resp = i_m_bresp[c];
      end
    end
  end

  logic watch_r;
  logic [SOURCE_W-1:0] watch_source_r;
  logic [JOB_W-1:0] watch_tag_r;
  logic watch_write_r;
  logic watch_beat_r;
  logic watch_drop_r;
  logic [DATA_W-1:0] watch_data_r;
  logic [1:0] watch_resp_r;
  logic watch_done_r;
  logic [AGE_W-1:0] watch_age_r;
  logic watch_main;
  logic watch_second;
  logic watch_seen;
  dn_rsp_t watch_rsp;

  function automatic logic watch_match(input dn_rsp_t answer, input logic [JOB_W-1:0] tag,
                                       input logic write, input logic beat);
    return answer.tag == tag && answer.write == write && (write || answer.beat == beat);
  endfunction

  // Watched tag taken again by its master
  logic watch_reissue;

  always_comb begin
    watch_reissue = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      watch_reissue |= (int'(watch_source_r) == TRK_SOURCE) && i_trk_req_valid[c] &&
          o_trk_req_ready[c] && (i_trk_req[c].tag == watch_tag_r);
    end
    for (int s = 0; s < SOURCES; s++) begin
      watch_reissue |= (s != TRK_SOURCE) && (int'(watch_source_r) == s) && i_req_valid[s] &&
          o_req_ready[s] && (i_req[s].tag == watch_tag_r);
    end
  end

  always_comb begin
    watch_main = watch_r && o_rsp_valid[watch_source_r] &&
        watch_match(o_rsp[watch_source_r], watch_tag_r, watch_write_r, watch_beat_r);
    watch_second = watch_r && (int'(watch_source_r) == TRK_SOURCE) && o_trk_rd_valid &&
        watch_match(o_trk_rd, watch_tag_r, watch_write_r, watch_beat_r);
    watch_seen = watch_main || watch_second;
    watch_rsp = watch_second ? o_trk_rd : o_rsp[watch_source_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      watch_done_r <= 1'b0;
      watch_age_r <= '0;
    end else if (!watch_r) begin
      if (arm && i_watch) begin
        watch_r <= 1'b1;
        watch_source_r <= arm_source;
        watch_tag_r <= arm_tag;
        watch_write_r <= arm_write;
        watch_beat_r <= arm_beat;
        watch_drop_r <= arm_drop;
        watch_data_r <= arm_data;
        watch_resp_r <= arm_resp;
        watch_done_r <= 1'b0;
        watch_age_r <= '0;
      end
    end else begin
      watch_age_r <= watch_age_r + 1'b1;
      if (watch_seen && !watch_done_r) begin
        watch_done_r <= 1'b1;
        watch_age_r  <= '0;
        watch_count(watch_drop_r ? 2 : int'(watch_write_r), int'(watch_age_r));
      end
      if (watch_done_r && (watch_age_r == AGE_W'(DUP_WINDOW) || watch_reissue)) begin
        watch_r <= 1'b0;
      end
    end
  end

  // Count delivered watches by kind (read beat, write response, refusal)
  function automatic void watch_count(input int kind, input int age);
    watched[kind]++;
    if (age > int'(watch_wait_max[kind])) watch_wait_max[kind] = age;
  endfunction

  // The watched answer reaches its master once, in time and unchanged
  a_watch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch_main && watch_second) && !(watch_done_r && watch_seen))
  else begin
    failures++;
    $error("dn props: master %0d got tag %0d twice", watch_source_r, watch_tag_r);
  end

  a_watch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_r && !watch_done_r |->
      watch_age_r < AGE_W'((watch_write_r || watch_drop_r) ? B_BOUND : R_BOUND))
  else begin
    failures++;
    $error("dn props: master %0d waits too long for tag %0d", watch_source_r, watch_tag_r);
  end

  a_watch_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_seen && !watch_done_r |-> watch_rsp.resp == watch_resp_r &&
      (watch_write_r || watch_rsp.data == watch_data_r))
  else begin
    failures++;
    $error("dn props: master %0d got tag %0d with other content", watch_source_r, watch_tag_r);
  end

endmodule
